// =============================================================================
// nsk_top_regs_meet.svh : APB and in-band access meeting on one register
// =============================================================================

class nsk_top_regs_meet extends nsk_top_base;

  // TQ_FIRE_LO holds 32 bits and does nothing until TQ_CMD is written
  localparam logic [11:0] MEET_REG  = TOP_TQ_FIRE_LO;
  localparam int          HUB_ROUTE = 63;
  localparam int          FIRST_LAG = -5;
  localparam int          LAST_LAG  = 4;

  typedef enum int {
    APB_WRITE_INBAND_WRITE = 0,
    APB_WRITE_INBAND_READ  = 1,
    APB_READ_INBAND_WRITE  = 2,
    APB_READ_INBAND_READ   = 3
  } pairing_e;

  // Cycles from a parent frame edge to the execution of an in-band access
  // sent in the next frame, on a hub without APB traffic
  longint inband_cycles;

  function new(nsk_tb_env environment);
    super.new(environment, "top_regs_meet");
  endfunction

  // A request queued just after the parent builds a frame leaves in the
  // next one, so its path through the hub starts on a fixed cycle
  task frame_edge(output longint start);
    longint count;
    count = env.parent.frame_count;
    while (env.parent.frame_count == count) env.wait_cycles(1);
    start = core_cycle;
  endtask

  task wait_request(int id, output bit done);
    longint waited;
    waited = 0;
    while (!env.parent.requests[id].done && waited < 20000) begin
      env.wait_cycles(4);
      waited += 4;
    end
    done = env.parent.requests[id].done;
  endtask

  // ===========================================================================
  // In-band execution cycle from the irq pin
  // ===========================================================================

  // irq rises in the second cycle after the write of IRQ_ENABLE executes
  // while TQ_REJECT is already set
  task measure_inband(output bit ok);
    bit          accepted;
    bit          done;
    int          id;
    longint      start;
    longint      rise;
    logic [31:0] status;
    ok = 0;
    write_reg(REG_IRQ_ENABLE, 32'h0);
    timed_insert(bench.hub.count - 40, 8'hE0, 8'h01, accepted);
    void'(check(!accepted, "insert in the past rejected by the model"));
    env.wait_cycles(8);
    read_irq(status);
    if (!check(status[2], "TQ_REJECT set by the insert in the past")) return;

    frame_edge(start);
    id = sc_request(HUB_ROUTE, HUB_ROUTE, 0, OP_WRITE, 32'(REG_IRQ_ENABLE), 32'h4);
    if (!check(id >= 0, "in-band write of IRQ_ENABLE sent")) return;
    rise = -1;
    while (rise < 0 && core_cycle - start < 4000) begin
      @(negedge env.bus.clk_core);
      if (env.bus.irq === 1'b1) rise = core_cycle;
    end
    if (!check(rise >= 0, "irq raised by the in-band write of IRQ_ENABLE")) return;
    inband_cycles = rise - 2 - start;
    note($sformatf("%s: in-band access executes %0d cycles after the frame edge", name, inband_cycles));
    wait_request(id, done);
    void'(check(done, "in-band write of IRQ_ENABLE answered"));
    write_reg(REG_IRQ_ENABLE, 32'h0);
    write_reg(TOP_IRQ_STATUS, 32'hFFFF_FFFF);
    ok = 1;
  endtask

  // ===========================================================================
  // One meeting
  // ===========================================================================

  // Runs one pair with the APB access executed lag cycles after the in-band
  // access would execute alone. Returns 1 when the data show the APB access
  // first, 0 when they show it second and -1 when reads cannot tell.
  task meet(pairing_e pairing, int lag, output int apb_first, output int apb_lag);
    logic [31:0] old_value;
    logic [31:0] apb_value;
    logic [31:0] inband_value;
    logic [31:0] apb_data;
    logic [31:0] inband_data;
    logic [31:0] after;
    longint      start;
    int          id;
    int          delay;
    bit          apb_write;
    bit          inband_write;
    bit          ok;
    bit          done;
    apb_write    = pairing == APB_WRITE_INBAND_WRITE || pairing == APB_WRITE_INBAND_READ;
    inband_write = pairing == APB_WRITE_INBAND_WRITE || pairing == APB_READ_INBAND_WRITE;
    old_value    = {8'h11, 24'($urandom)};
    apb_value    = {8'hA0, 24'($urandom)};
    inband_value = {8'hB0, 24'($urandom)};
    apb_first    = -1;
    write_reg(MEET_REG, old_value);
    env.wait_cycles(4);

    // The APB driver executes three cycles after the call
    frame_edge(start);
    id = sc_request(HUB_ROUTE, HUB_ROUTE, 0, inband_write ? OP_WRITE : OP_READ, 32'(MEET_REG),
                    inband_value);
    if (!check(id >= 0, "in-band request sent")) return;
    delay = int'(inband_cycles) + lag - 3;
    if (delay > 0) env.wait_cycles(delay);
    if (apb_write) env.apb.write(MEET_REG, apb_value, ok);
    else env.apb.read(MEET_REG, apb_data, ok);
    apb_lag = int'(env.apb.sample_cycle - start - inband_cycles);
    void'(check(ok, $sformatf("APB %s at lag %0d", apb_write ? "write" : "read", apb_lag)));
    wait_request(id, done);
    if (!check(done && env.parent.requests[id].reply.status == 4'(ST_OK),
               $sformatf("in-band %s at lag %0d answered OK", inband_write ? "write" : "read", apb_lag)))
      return;
    inband_data = env.parent.requests[id].reply.data;
    read_reg(MEET_REG, after);

    case (pairing)
      APB_WRITE_INBAND_WRITE: begin
        void'(check(after == apb_value || after == inband_value,
                    $sformatf("write against write at lag %0d left %08h", apb_lag, after)));
        apb_first = after == inband_value;
      end
      APB_WRITE_INBAND_READ: begin
        void'(check(inband_data == old_value || inband_data == apb_value,
                    $sformatf("in-band read at lag %0d returned %08h", apb_lag, inband_data)));
        void'(check(after == apb_value, $sformatf("APB write at lag %0d left %08h", apb_lag, after)));
        apb_first = inband_data == apb_value;
      end
      APB_READ_INBAND_WRITE: begin
        void'(check(apb_data == old_value || apb_data == inband_value,
                    $sformatf("APB read at lag %0d returned %08h", apb_lag, apb_data)));
        void'(check(after == inband_value, $sformatf("in-band write at lag %0d left %08h", apb_lag, after)));
        apb_first = apb_data == old_value;
      end
      default: begin
        void'(check(apb_data == old_value && inband_data == old_value && after == old_value,
                    $sformatf("reads at lag %0d returned %08h and %08h", apb_lag, apb_data, inband_data)));
      end
    endcase
  endtask

  virtual task run();
    bit       ok;
    int       apb_first;
    int       apb_lag;
    int       decided;
    pairing_e pairing;
    bring_up(ok);
    if (!ok) return;
    bench.check_endpoint_time = 0;
    bench.expect_commands     = 0;

    // A time message would delay a request by one frame and so its lag
    env.parent.time_messages = 0;
    measure_inband(ok);
    if (!ok) return;

    // The APB access executes first up to the cycle in which the in-band
    // access would execute alone, and the in-band access then waits a cycle
    decided = 0;
    for (int index = 0; index < 4; index++) begin
      pairing = pairing_e'(index);
      for (int lag = FIRST_LAG; lag <= LAST_LAG; lag++) begin
        meet(pairing, lag, apb_first, apb_lag);
        if (apb_first < 0) continue;
        decided++;
        void'(check(apb_first == (apb_lag <= 0),
                    $sformatf("%s at lag %0d: APB access %s", pairing.name(), apb_lag,
                              apb_first ? "first" : "second")));
      end
    end
    void'(check(decided == 3 * (LAST_LAG - FIRST_LAG + 1), $sformatf("%0d meetings decided", decided)));
    env.parent.time_messages = 1;
    finish_checks();
  endtask

endclass
