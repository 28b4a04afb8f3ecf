// =============================================================================
// nsk_top_lane_wrap.svh : falling-edge lanes drifting through the phase wrap
// =============================================================================

class nsk_top_lane_wrap extends nsk_top_base;

  localparam int  PORT_CRC_ERRS   = 'h20;
  localparam int  PORT_HDR_ERRS   = 'h24;
  localparam int  PORT_RELOCKS    = 'h28;
  localparam int  PORT_LOSTS      = 'h2C;
  localparam int  STATUS_CAP_LATE = 5;
  localparam int  IRQ_LANE_LOST   = 4;
  localparam int  IRQ_CAP_SWITCH  = 11;
  localparam int  DRAIN_TIMEOUT   = 20000;

  // Each lane locks 30 ps ahead of a core edge (+start_ps), then drifts
  // later by 60 ps
  localparam real STEP_PS         = 1.0;
  localparam int  STEP_EVERY      = 400;
  localparam int  STEPS           = 60;
  localparam int  SETTLE_CYCLES   = 8000;

  int             port;
  real            start_ps;
  int             lanes[2];
  real            start_phase[2];
  real            start_average[2];
  logic [31:0]    last_status[2];
  int             reads;
  int             reads_not_up[2];
  int             late_changes[2];
  int             path_changes[2];

  function new(nsk_tb_env environment);
    super.new(environment, "top_lane_wrap");
  endfunction

  function string lane_name(int lane);
    return lane == env.up_lane ? "upstream lane" : $sformatf("port %0d", lane);
  endfunction

  function realtime wrap_time(realtime t);
    realtime result;
    result = t - T_CORE * $floor(t / T_CORE);
    if (result >= T_CORE) result -= T_CORE;
    return result;
  endfunction

  task lane_status(int lane, output logic [31:0] status);
    bit ok;
    env.apb.read(lane_reg(lane, env.num_ports, PORT_STATUS), status, ok);
    void'(check(ok, $sformatf("%s PORT_STATUS readable", lane_name(lane))));
  endtask

  task lane_counter(int lane, int offset, output int value);
    logic [31:0] data;
    read_reg(lane_reg(lane, env.num_ports, offset), data);
    value = int'(data[7:0]);
  endtask

  // Delay from the lane's last rx_clk edge to the next core edge at the pins
  task pin_phase(int lane, output real phase_ps);
    realtime edge_time;
    edge_time = serdes[lane].last_edge;
    env.wait_cycles(2);
    phase_ps = rise_after(edge_time) - edge_time;
  endtask

  task averaged_phase(int lane, output real phase_ps, output bit valid);
    logic [31:0] phase;
    read_reg(lane_reg(lane, env.num_ports, PORT_PHASE), phase);
    phase_ps = real'(phase[15:0]) / 256.0 * T_CORE / 239.0;
    valid    = phase[PHASE_VALID];
  endtask

  // ===========================================================================
  // Placement before reset release
  // ===========================================================================

  // A port's words come back on its endpoint's recovered clock, so its phase
  // is fixed by the delays of the loop. The parent launches on its own grid.
  function real lane_phase(int lane);
    if (lane == env.up_lane)
      return wrap_time(rise_time[core_cycle % RING] - (env.parent.phase + rx_fiber[lane].delay + D_DES));
    return wrap_time(-(2.0 * D_SER + 2.0 * D_DES + env.endpoints[lane].tx_phase + tx_fiber[lane].delay +
                       rx_fiber[lane].delay));
  endfunction

  // The words of each lane are delayed so that it first locks start_ps ahead
  // of a core edge, where the falling-edge path takes them late
  task place();
    real move_ps;
    env.wait_cycles(2);
    foreach (lanes[i]) begin
      move_ps = lane_phase(lanes[i]) - start_ps;
      while (move_ps < 0.0) move_ps += T_CORE;
      rx_fiber[lanes[i]].set_length(rx_fiber[lanes[i]].meters, rx_fiber[lanes[i]].skew + move_ps);
    end
  endtask

  task check_placement(int index, output bit ok);
    logic [31:0] status;
    bit          valid;
    pin_phase(lanes[index], start_phase[index]);
    averaged_phase(lanes[index], start_average[index], valid);
    lane_status(lanes[index], status);
    note($sformatf("%s: %s at phase %0.1f ps, averaged %0.1f ps, PORT_STATUS %08h", name, lane_name(lanes[index]),
                   start_phase[index], start_average[index], status));
    ok = check(valid && status[2:0] == 3'(LANE_UP_STATE) && status[STATUS_CAP_FALL] && status[STATUS_CAP_LATE],
               $sformatf("%s up on the falling-edge path with CAP_LATE set, PORT_STATUS %08h", lane_name(lanes[index]),
                         status));
    last_status[index] = status;
  endtask

  // ===========================================================================
  // Drift, with the lane states read back to back
  // ===========================================================================

  task poll_lanes();
    logic [31:0] status;
    foreach (lanes[i]) begin
      lane_status(lanes[i], status);
      reads++;
      if (status[2:0] != 3'(LANE_UP_STATE)) begin
        reads_not_up[i]++;
        if (reads_not_up[i] <= 3)
          void'(check(0, $sformatf("%s out of UP at cycle %0d, PORT_STATUS %08h", lane_name(lanes[i]), core_cycle,
                                   status)));
      end
      if (status[STATUS_CAP_LATE] != last_status[i][STATUS_CAP_LATE])
        note($sformatf("%s: %s CAP_LATE %0d at cycle %0d", name, lane_name(lanes[i]), status[STATUS_CAP_LATE],
                       core_cycle));
      if (status[STATUS_CAP_LATE] != last_status[i][STATUS_CAP_LATE]) late_changes[i]++;
      if (status[STATUS_CAP_FALL] != last_status[i][STATUS_CAP_FALL]) path_changes[i]++;
      last_status[i] = status;
    end
  endtask

  task poll_for(longint cycles);
    longint stop_at;
    stop_at = core_cycle + cycles;
    while (core_cycle < stop_at) poll_lanes();
  endtask

  task drift();
    for (int n = 0; n < STEPS; n++) begin
      foreach (lanes[i])
        rx_fiber[lanes[i]].set_length(rx_fiber[lanes[i]].meters, rx_fiber[lanes[i]].skew + STEP_PS);
      poll_for(STEP_EVERY);
    end
    poll_for(SETTLE_CYCLES);
  endtask

  // Block reads of the port beside the reads of sc_load
  task block_reads();
    while (stimulus_on) begin
      env.wait_cycles(60);
      void'(sc_request(port, 63, port % env.num_domains, OP_READ_BLOCK, 32'($urandom) & 32'h00FF_FFC0,
                       32'($urandom_range(15, 0))));
    end
  endtask

  task drain_requests();
    longint waited;
    int     open;
    waited = 0;
    do begin
      open = 0;
      for (int d = 0; d < env.num_domains; d++) open += sc_outstanding(d);
      if (open > 0) begin
        env.wait_cycles(100);
        waited += 100;
      end
    end while (open > 0 && waited < DRAIN_TIMEOUT);
    void'(check(open == 0, $sformatf("every slow-control request answered, %0d still open", open)));
  endtask

  // ===========================================================================
  // Checks after the drift
  // ===========================================================================

  task check_lane(int index);
    int          lane;
    real         end_phase;
    real         end_average;
    bit          valid;
    logic [31:0] status;
    int          crc;
    int          header;
    int          relocks;
    int          losts;
    lane = lanes[index];
    pin_phase(lane, end_phase);
    averaged_phase(lane, end_average, valid);
    lane_status(lane, status);
    lane_counter(lane, PORT_CRC_ERRS, crc);
    lane_counter(lane, PORT_HDR_ERRS, header);
    lane_counter(lane, PORT_RELOCKS, relocks);
    lane_counter(lane, PORT_LOSTS, losts);
    note($sformatf("%s: %s phase %0.1f to %0.1f ps at the pins, averaged %0.1f to %0.1f ps, %0d CAP_LATE changes",
                   name, lane_name(lane), start_phase[index], end_phase, start_average[index], end_average,
                   late_changes[index]));
    void'(check(start_phase[index] < T_CORE / 4.0 && end_phase > 3.0 * T_CORE / 4.0,
                $sformatf("%s crossed the wrap at the pins, %0.1f to %0.1f ps", lane_name(lane), start_phase[index],
                          end_phase)));
    void'(check(valid && start_average[index] < T_CORE / 4.0 && end_average > 3.0 * T_CORE / 4.0,
                $sformatf("%s averaged phase crossed the wrap, %0.1f to %0.1f ps", lane_name(lane),
                          start_average[index], end_average)));
    void'(check(reads_not_up[index] == 0 && status[2:0] == 3'(LANE_UP_STATE),
                $sformatf("%s UP at every read, %0d of %0d not", lane_name(lane), reads_not_up[index], reads / 2)));
    void'(check(path_changes[index] == 0 && status[STATUS_CAP_FALL],
                $sformatf("%s kept the falling-edge path, PORT_STATUS %08h", lane_name(lane), status)));
    void'(check(losts == 0 && relocks == 0, $sformatf("%s PORT_LOSTS %0d, PORT_RELOCKS %0d", lane_name(lane), losts,
                                                      relocks)));
    void'(check(crc == 0 && header == 0, $sformatf("%s PORT_CRC_ERRS %0d, PORT_HDR_ERRS %0d", lane_name(lane), crc,
                                                   header)));
  endtask

  virtual task run();
    bit          ok;
    bit          placed;
    logic [31:0] irq;
    port     = plusarg_int("port", 3);
    start_ps = real'(plusarg_int("start_ps", 30));
    lanes[0] = port;
    lanes[1] = env.up_lane;
    reads    = 0;
    foreach (lanes[i]) begin
      reads_not_up[i] = 0;
      late_changes[i] = 0;
      path_changes[i] = 0;
    end
    place();
    bring_up(ok);
    if (!ok) return;

    placed = 1;
    foreach (lanes[i]) begin
      check_placement(i, ok);
      placed &= ok;
    end
    if (!placed) return;
    foreach (lanes[i]) begin
      write_reg(lane_reg(lanes[i], env.num_ports, PORT_CRC_ERRS), 32'h0);
      write_reg(lane_reg(lanes[i], env.num_ports, PORT_HDR_ERRS), 32'h0);
      write_reg(lane_reg(lanes[i], env.num_ports, PORT_RELOCKS), 32'h0);
      write_reg(lane_reg(lanes[i], env.num_ports, PORT_LOSTS), 32'h0);
    end
    write_reg(TOP_IRQ_STATUS, 32'hFFFF_FFFF);

    // Commands and slow control all through the drift
    stimulus_on = 1;
    fork
      random_traffic((STEPS * STEP_EVERY + SETTLE_CYCLES) / 2);
      sc_load(64'(1) << port);
      block_reads();
    join_none
    drift();
    stimulus_on = 0;
    drain_requests();

    read_irq(irq);
    foreach (lanes[i]) check_lane(i);
    void'(check(!irq[IRQ_LANE_LOST] && !irq[IRQ_CAP_SWITCH],
                $sformatf("neither LANE_LOST nor CAP_SWITCH raised, IRQ_STATUS %08h", irq)));
    finish_checks();
  endtask

endclass
