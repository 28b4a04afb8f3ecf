// =============================================================================
// nsk_cal_reset.svh : helper reset and one lane's lock under checked traffic
// =============================================================================

localparam int RESET_PORT_RELOCKS = 'h28;
localparam int RESET_PORT_LOSTS   = 'h2C;
localparam int RESET_IRQ_LANE     = 4;

class nsk_cal_reset extends nsk_top_base;

  bit traffic_on;

  function new(nsk_tb_env environment);
    super.new(environment, "top_reset_model");
    traffic_on = 0;
  endfunction

  task commands();
    while (traffic_on) random_traffic(16);
  endtask

  task lane_reg_read(int lane, int offset, output logic [31:0] data);
    read_reg(lane_reg(lane, env.num_ports, offset), data);
  endtask

  // ===========================================================================
  // rst_helper_n alone
  // ===========================================================================

  // Every averaged phase is kept through the reset and after it, as the
  // links have no jitter and new samples give the same values
  task helper_alone();
    logic [31:0] before_reset[];
    logic [31:0] value;
    logic [31:0] rdata;
    bit          slave_error;
    bit          timed_out;
    before_reset = new[env.num_ports + 1];
    for (int lane = 0; lane <= env.num_ports; lane++) lane_reg_read(lane, PORT_PHASE, before_reset[lane]);

    // A lane still in its lock sequence may slip to a new phase, so only
    // lanes that are up are compared
    bench.read_paths();

    // Access whose setup phase is the first core cycle after the release
    env.apb.helper_reset($urandom_range(60, 4));
    env.apb.transfer(0, lane_reg(env.up_lane, env.num_ports, PORT_PHASE), '0, 4'h0, rdata,
                     slave_error, timed_out);
    void'(check(!slave_error && !timed_out && rdata == before_reset[env.up_lane],
                $sformatf("upstream phase %08h in the first cycle after rst_helper_n, %08h before",
                          rdata, before_reset[env.up_lane])));
    for (int lane = 0; lane <= env.num_ports; lane++) begin
      lane_reg_read(lane, PORT_PHASE, value);
      if (bench.lane_state[lane] != LANE_UP_STATE) continue;
      void'(check(value == before_reset[lane],
                  $sformatf("lane %0d phase %08h after rst_helper_n, %08h before", lane, value,
                            before_reset[lane])));
    end

    // Two new averages, 16 beat periods of 3 us each
    env.wait_cycles(8500);
    for (int lane = 0; lane <= env.num_ports; lane++) begin
      lane_reg_read(lane, PORT_PHASE, value);
      if (bench.lane_state[lane] != LANE_UP_STATE) continue;
      void'(check(value == before_reset[lane],
                  $sformatf("lane %0d phase %08h with new samples, %08h before the reset", lane,
                            value, before_reset[lane])));
    end
    note("rst_helper_n alone done");
  endtask

  // ===========================================================================
  // One downstream lane's lock alone
  // ===========================================================================

  // The lane drops out of aggregation while down, and its transmit side and
  // the other ports carry every command on time
  task lane_alone(int port);
    logic [31:0] relocks_before;
    logic [31:0] losts_before;
    logic [31:0] value;
    logic [31:0] rdata;
    bit          slave_error;
    bit          timed_out;
    bit          ok;
    int          down_cycles;
    lane_reg_read(port, RESET_PORT_RELOCKS, relocks_before);
    lane_reg_read(port, RESET_PORT_LOSTS, losts_before);
    write_reg(CAL_REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // Errors from the far end of a lane held in reset must not reach upstream
    serdes[port].drop_lock();
    env.wait_cycles(4);
    bench.lane_state[port] = 0;
    env.endpoints[port].force_error = 8'hFF;
    down_cycles = $urandom_range(400, 40);
    env.wait_cycles(down_cycles);
    lane_reg_read(port, PORT_STATUS, value);
    void'(check(value[2:0] == 3'd0, $sformatf("port %0d state %0d while its lock is low", port, value[2:0])));
    env.endpoints[port].force_error = 8'h00;
    env.wait_cycles(4);
    serdes[port].restore_lock();

    // Access in the first core cycle after the lock rises
    while (!serdes[port].locked) @(negedge env.bus.clk_core);
    env.apb.transfer(0, lane_reg(port, env.num_ports, PORT_STATUS), '0, 4'h0, rdata, slave_error,
                     timed_out, 1);
    void'(check(!slave_error && !timed_out && rdata[2:0] <= 3'd1,
                $sformatf("port %0d status %08h in the first cycle after its lock", port, rdata)));

    // Back up through the lock sequence
    ok = 0;
    for (int waited = 0; waited < 40000 && !ok; waited += 500) begin
      env.wait_cycles(500);
      lane_reg_read(port, PORT_STATUS, value);
      ok = value[2:0] == 3'(LANE_UP_STATE);
    end
    void'(check(ok, $sformatf("port %0d up again after its lock", port)));
    bench.lane_state[port] = LANE_UP_STATE;
    lane_reg_read(port, RESET_PORT_RELOCKS, value);
    void'(check(value[15:0] == relocks_before[15:0] + 16'd1,
                $sformatf("port %0d PORT_RELOCKS %0d, %0d before", port, value[15:0], relocks_before[15:0])));
    lane_reg_read(port, RESET_PORT_LOSTS, value);
    void'(check(value[15:0] == losts_before[15:0] + 16'd1,
                $sformatf("port %0d PORT_LOSTS %0d, %0d before", port, value[15:0], losts_before[15:0])));
    read_reg(CAL_REG_IRQ_STATUS, value);
    void'(check(value[RESET_IRQ_LANE], $sformatf("LANE_LOST raised, IRQ_STATUS %08h", value)));
    note($sformatf("lock of port %0d alone (%0d cycles low) done", port, down_cycles));
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  virtual task run();
    bit ok;
    bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;

    // Endpoint time is compared from here on, after the parent's count jump
    foreach (env.endpoints[p]) begin
      env.endpoints[p].time_messages.delete();
      env.endpoints[p].time_arrivals.delete();
    end
    traffic_on = 1;
    fork
      commands();
    join_none
    env.wait_cycles(500);
    helper_alone();
    env.wait_cycles(500);
    lane_alone($urandom_range(env.num_ports - 1, 0));
    env.wait_cycles(500);
    traffic_on = 0;
    env.wait_cycles(100);
    finish_checks();
  endtask

endclass
