// =============================================================================
// nsk_top_lane_drift.svh : receive phase drift into both low-margin zones
// =============================================================================

class nsk_top_lane_drift extends nsk_top_base;

  localparam int  LOCK_TIMEOUT   = 60000;
  localparam int  IRQ_CAP_SWITCH = 11;

  // Drift rates. The slow one crosses T/8 in about 3.5 averaged phases (16
  // beat periods of about 3 us each), so that the direct path switches
  // before its phase wraps through zero and moves the capture edge.
  localparam real FAST_STEP_PS   = 100.0;
  localparam int  FAST_EVERY     = 4;
  localparam real SLOW_STEP_PS   = 12.0;
  localparam int  SLOW_EVERY     = 100;
  localparam real ZONE_MARGIN_PS = 600.0;
  localparam real SLOW_BUDGET_PS = 3000.0;

  int port;

  function new(nsk_tb_env environment);
    super.new(environment, "top_lane_drift");
  endfunction

  task lane_status(output logic [31:0] status);
    bit ok;
    env.apb.read(lane_reg(port, env.num_ports, PORT_STATUS), status, ok);
    void'(check(ok, $sformatf("port %0d PORT_STATUS readable", port)));
  endtask

  // Delay from the lane's last rx_clk edge to the next core edge at the pins
  task pin_phase(output real phase_ps);
    realtime edge_time;
    edge_time = serdes[port].last_edge;
    env.wait_cycles(2);
    phase_ps = rise_after(edge_time) - edge_time;
  endtask

  // Words of the port arrive later by total_ps, so its phase falls by as much
  task delay_words(real total_ps, real step_ps, int every);
    int steps;
    steps = int'(total_ps / step_ps);
    for (int n = 0; n < steps; n++) begin
      rx_fiber[port].set_length(rx_fiber[port].meters, rx_fiber[port].skew + step_ps);
      env.wait_cycles(every);
    end
  endtask

  // Moves the phase fast to just above the zone that ends below the given
  // phase, then slowly into it until the lane changes path
  task drift_to(real zone_top_ps, bit fall_wanted);
    real         phase_ps;
    real         move_ps;
    real         moved_ps;
    logic [31:0] status;
    logic [31:0] irq_status;
    longint      start;
    bit          switched;
    pin_phase(phase_ps);
    move_ps = phase_ps - (zone_top_ps + ZONE_MARGIN_PS);
    while (move_ps < 0.0) move_ps += T_CORE;
    note($sformatf("%s: port %0d at phase %0.0f ps, moved %0.0f ps towards %0.0f ps", name, port, phase_ps,
                   move_ps, zone_top_ps));
    write_reg(TOP_IRQ_STATUS, 32'(1) << IRQ_CAP_SWITCH);
    delay_words(move_ps, FAST_STEP_PS, FAST_EVERY);

    switched = 0;
    moved_ps = 0.0;
    while (!switched && moved_ps < SLOW_BUDGET_PS) begin
      delay_words(SLOW_STEP_PS, SLOW_STEP_PS, SLOW_EVERY);
      moved_ps += SLOW_STEP_PS;
      lane_status(status);
      switched = status[STATUS_CAP_FALL] == fall_wanted;
    end
    pin_phase(phase_ps);
    if (!check(switched, $sformatf("port %0d took the %s path at phase %0.0f ps", port,
                                   fall_wanted ? "falling-edge" : "direct", phase_ps)))
      return;
    read_irq(irq_status);
    void'(check(irq_status[IRQ_CAP_SWITCH], "CAP_SWITCH interrupt after the path switch"));

    // The lane realigns on the new path
    start = core_cycle;
    do begin
      lane_status(status);
    end while (status[2:0] != 3'(LANE_UP_STATE) && core_cycle - start < LOCK_TIMEOUT);
    void'(check(status[2:0] == 3'(LANE_UP_STATE), $sformatf("port %0d up after the switch", port)));
    bench.read_paths();
    void'(check(bench.capture_path[port] == (fall_wanted ? PATH_FALL : PATH_DIRECT),
                $sformatf("port %0d path kept after the realignment", port)));
  endtask

  virtual task run();
    bit          ok;
    logic [31:0] status;
    bring_up(ok);
    if (!ok) return;
    bench.expect_commands = 0;
    port = 3;

    // Direct path loses margin below T/8, the falling-edge path between
    // 3T/8 and 5T/8. The drift only ever delays the words.
    lane_status(status);
    if (status[STATUS_CAP_FALL]) begin
      drift_to(5.0 * T_CORE / 8.0, 0);
      drift_to(T_CORE / 8.0, 1);
    end else begin
      drift_to(T_CORE / 8.0, 1);
      drift_to(5.0 * T_CORE / 8.0, 0);
    end
    finish_checks();
  endtask

endclass
