// =============================================================================
// nsk_top_time_status.svh : time lock states and the mismatch interrupt
// =============================================================================

class nsk_top_time_status extends nsk_top_base;

  localparam logic [11:0] TIME_STATUS_ADDR     = 12'h024;
  localparam logic [11:0] TIME_MISMATCHES_ADDR = 12'h030;
  localparam logic [11:0] IRQ_ENABLE_ADDR      = 12'h00C;
  localparam int          IRQ_TIME_MISMATCH    = 0;

  localparam int STATE_IDLE     = 0;
  localparam int STATE_ARMED    = 1;
  localparam int STATE_LOCKED   = 2;
  localparam int STATE_MISMATCH = 3;

  function new(nsk_tb_env environment);
    super.new(environment, "top_time_status");
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task expect_state(int state, string what);
    logic [31:0] status;
    read_reg(TIME_STATUS_ADDR, status);
    void'(check(status == 32'(state), $sformatf("%s: TIME_STATUS %08h, expected %0d", what, status, state)));
  endtask

  task expect_mismatches(string what);
    logic [31:0] count;
    read_reg(TIME_MISMATCHES_ADDR, count);
    void'(check(count[15:0] == 16'(bench.hub.time_mismatches),
                $sformatf("%s: TIME_MISMATCHES %0d, model %0d", what, count[15:0], bench.hub.time_mismatches)));
  endtask

  // Interrupt status bit and pin
  task expect_irq(bit status_bit, bit pin, string what);
    logic [31:0] status;
    read_irq(status);
    env.wait_cycles(2);
    void'(check(status[IRQ_TIME_MISMATCH] == status_bit && env.bus.irq === pin,
                $sformatf("%s: TIME_MISMATCH status %0d and irq %b, expected %0d and %0d", what,
                          status[IRQ_TIME_MISMATCH], env.bus.irq, status_bit, pin)));
  endtask

  // Keeps the parent away from its own message frame while software acts
  task avoid_parent_message();
    while (env.parent.frame_count[12:0] > 13'd8044 || env.parent.frame_count[12:0] < 13'd64) begin
      env.wait_cycles(2);
    end
  endtask

  // Waits until the parent has sent its next message and the hub has had
  // time to act on it
  task wait_parent_message();
    longint next;
    next = ((env.parent.frame_count >> TIME_LOW_BITS) + 1) << TIME_LOW_BITS;
    while (env.parent.frame_count < next + 40) env.wait_cycles(2);
  endtask

  // The parent moves its count by more than 16,384 frames before its next
  // message
  task move_parent();
    longint jump;
    avoid_parent_message();
    jump = (((env.parent.frame_count + 16384) >> TIME_LOW_BITS) + 1) << TIME_LOW_BITS;
    env.parent.frame_count = jump - 24;
    wait_parent_message();
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  virtual task run();
    bit ok;
    int mismatches;
    equal_fibers(20.0);
    bring_up(ok, 0);
    if (!ok) return;
    bench.check_upstream = 1;
    write_reg(TOP_IRQ_STATUS, 32'hFFFF_FFFF);

    // AUTO_SYNC cleared from reset: messages neither load nor compare
    expect_state(STATE_IDLE, "AUTO_SYNC cleared");
    wait_parent_message();
    wait_parent_message();
    void'(check(!bench.hub.count_valid && bench.sb.times_checked == 0,
                $sformatf("no load without a sync (model loaded %0d, %0d time messages at the pins)",
                          bench.hub.loads, bench.sb.times_checked)));
    expect_state(STATE_IDLE, "two messages without a sync");
    expect_mismatches("two messages without a sync");
    expect_irq(0, 0, "two messages without a sync");
    random_traffic(200);

    // A register sync arms, and the next message loads
    avoid_parent_message();
    write_reg(TOP_TIME_CTRL, 32'h1);
    bench.hub.arm_sync();
    expect_state(STATE_ARMED, "after SYNC");
    wait_parent_message();
    void'(check(bench.hub.loads == 1, $sformatf("model loaded %0d times after the sync", bench.hub.loads)));
    expect_state(STATE_LOCKED, "after the loading message");
    wait_parent_message();
    void'(check(bench.sb.times_checked > 0, $sformatf("%0d time messages at the pins after the load",
                                                      bench.sb.times_checked)));
    expect_state(STATE_LOCKED, "after a matching message");
    expect_mismatches("after a matching message");

    // A moved parent count is a mismatch and raises the interrupt
    write_reg(IRQ_ENABLE_ADDR, 32'(1) << IRQ_TIME_MISMATCH);
    expect_irq(0, 0, "interrupt enabled before a mismatch");
    mismatches = bench.hub.time_mismatches;
    move_parent();
    void'(check(bench.hub.time_mismatches == mismatches + 1,
                $sformatf("model counted %0d mismatches at the moved message", bench.hub.time_mismatches - mismatches)));
    expect_state(STATE_MISMATCH, "after a moved message");
    expect_mismatches("after a moved message");
    expect_irq(1, 1, "after a moved message");

    // W1C clears the bit and the pin, and the next message sets them again
    avoid_parent_message();
    write_reg(TOP_IRQ_STATUS, 32'(1) << IRQ_TIME_MISMATCH);
    expect_irq(0, 0, "after the clear");
    random_traffic(200);
    wait_parent_message();
    expect_mismatches("second moved message");
    expect_irq(1, 1, "second moved message");
    write_reg(IRQ_ENABLE_ADDR, 32'h0);
    expect_irq(1, 0, "interrupt disabled");
    write_reg(TOP_IRQ_STATUS, 32'(1) << IRQ_TIME_MISMATCH);

    finish_checks();
  endtask

endclass
