// =============================================================================
// nsk_top_cal.svh : calibration and arrival spread at the endpoints
// =============================================================================

class nsk_top_cal extends nsk_top_base;

  nsk_ref_pkg::nsk_ref_figure spread_figure;
  logic [63:0]                calibrated;

  function new(nsk_tb_env environment);
    super.new(environment, "top_cal");
    spread_figure = new("arrival_spread", "ps");
  endfunction

  // Delays the reply of every second endpoint so that its frames reach the
  // hub on a core edge, where the DDMTD samples straddle the 0/239 wrap
  task move_to_wrap();
    realtime phi;
    int      waited;
    for (int p = 0; p < env.num_ports; p += 2) begin
      phi = rise_after(bench.last_word1[p]) - bench.last_word1[p];
      env.endpoints[p].tx_phase += phi - 2.0;
    end

    // The lanes go through their phase wait again, up to about 100 us
    waited = 0;
    do begin
      env.wait_cycles(1000);
      waited += 1000;
      bench.read_paths();
    end while (!bench.all_lanes_up() && waited < 40000);
    void'(check(bench.all_lanes_up(), $sformatf("lanes up %0d cycles after the move to the wrap:%s", waited,
                                                bench.lane_summary())));
  endtask

  task calibrate(output bit ok);
    logic [31:0] status;
    logic [31:0] irq_status;
    longint      waited;
    longint      limit;
    write_reg(TOP_IRQ_STATUS, 32'hFFFF_FFFF);
    write_reg(TOP_CAL_CTRL, 32'h1);

    // Calibration time of interface Section 9.6 at reset values, with the
    // longer walk and the earlier first move added, in core cycles
    limit  = 2 * (16 * (104 + 5760 + 128 * longint'(env.num_ports)) + 104 + 127 * 1024 + 128 * 1024 + 7 * 1024);
    waited = 0;
    status = 32'h1;
    while (status[0] && waited < limit) begin
      env.wait_cycles(500);
      waited += 500;
      read_reg(TOP_CAL_STATUS, status);
    end
    ok = check(!status[0], $sformatf("calibration finished within %0d cycles", waited));
    read_irq(irq_status);
    void'(check(irq_status[TOP_IRQ_CAL_DONE], "CAL_DONE interrupt"));
    void'(check(!irq_status[TOP_IRQ_CAL_ERROR], "no CAL_ERROR interrupt"));
  endtask

  // Settings found by calibration, taken into the model and printed
  task report_ports();
    logic [31:0] eq;
    logic [31:0] rtt;
    logic [31:0] oneway;
    calibrated = '0;
    for (int p = 0; p < env.num_ports; p++) begin
      read_reg(port_addr(p, TOP_PORT_EQ), eq);
      read_reg(port_addr(p, 'h18), rtt);
      read_reg(port_addr(p, 'h1C), oneway);
      bench.hub.force_eq(p, '{depth: int'(eq[5:0]), parity: int'(eq[8]), fine: int'(eq[23:16])});
      calibrated[p] = rtt[23:0] != '0;
      note($sformatf("port %2d: fiber %6.2f m, RTT %0d, one-way %0d, depth %0d parity %0d fine %0d",
                     p, tx_fiber[p].meters, rtt[23:0], oneway[23:0], eq[5:0], eq[8], eq[23:16]));
    end
  endtask

  // Spread over the ports that report a round trip, for diagnosis only
  function void calibrated_spread(nsk_ref_pkg::nsk_ref_time arrival);
    real low;
    real high;
    bit  first;
    first = 1;
    low   = 0.0;
    high  = 0.0;
    for (int p = 0; p < env.num_ports; p++) begin
      if (!calibrated[p] || arrival.samples[p] == 0) continue;
      if (first || arrival.offset(p) < low) low = arrival.offset(p);
      if (first || arrival.offset(p) > high) high = arrival.offset(p);
      first = 0;
    end
    note($sformatf("%s: spread over the %0d ports with a round trip %0.1f ps", name, $countones(calibrated),
                   high - low));
  endfunction

  // Tagged frames to every endpoint, arrival of word 0 against frame index
  task measure();
    nsk_ref_pkg::nsk_ref_time arrival;
    realtime                  first_seen[int];
    realtime                  last_seen[int];
    real                      spread;
    int                       low;
    int                       high;
    int                       index;
    arrival = new(env.num_ports, 30.0, "arrival");
    foreach (env.endpoints[p]) env.endpoints[p].commands.delete();
    env.parent.tag       = 0;
    env.parent.tag_mask  = 8'hFF;
    env.parent.tag_frames = 1;
    env.wait_cycles(400);
    env.parent.tag_frames = 0;
    env.wait_cycles(200);

    foreach (env.endpoints[p]) begin
      foreach (env.endpoints[p].commands[i]) begin
        if (env.endpoints[p].commands[i].position != 0) continue;
        if (env.endpoints[p].commands[i].command.code < CMD_GENERIC) continue;
        index = int'(env.endpoints[p].commands[i].command.code - CMD_GENERIC);
        arrival.sample(p, env.endpoints[p].commands[i].t_word0, longint'(index));
        if (!first_seen.exists(index) || env.endpoints[p].commands[i].t_word0 < first_seen[index])
          first_seen[index] = env.endpoints[p].commands[i].t_word0;
        if (!last_seen.exists(index) || env.endpoints[p].commands[i].t_word0 > last_seen[index])
          last_seen[index] = env.endpoints[p].commands[i].t_word0;
      end
    end
    foreach (first_seen[index]) spread_figure.add(last_seen[index] - first_seen[index]);

    for (int p = 0; p < env.num_ports; p++) begin
      note($sformatf("port %2d: arrival offset %0.1f ps", p, arrival.offset(p)));
    end
    spread = arrival.spread(low, high);
    calibrated_spread(arrival);
    void'(check(arrival.errors == 0, $sformatf("%0d endpoint arrivals off their constant", arrival.errors)));
    void'(check(spread_figure.count() > 0, "tagged frames reached the endpoints"));
    void'(check(spread <= 100.0, $sformatf("arrival spread %0.1f ps between ports %0d and %0d, limit 100 ps",
                                            spread, low, high)));
    spread_figure.report();
    arrival.deviation.report();
  endtask

  virtual task run();
    bit ok;
    bring_up(ok);
    if (!ok) return;
    bench.check_endpoint_time = 0;
    bench.sb.check_time = 0;
    if (plusarg_int("wrap", 1) != 0) move_to_wrap();
    bench.read_paths();
    note($sformatf("%s: before calibration, lane state/path/valid%s", name, bench.lane_summary()));

    // The model learns the new settings only when calibration is over
    bench.pin_time_on = 0;
    calibrate(ok);
    if (!ok) return;
    env.wait_cycles(2000);
    report_ports();
    bench.pin_time.clear();
    bench.pin_time_on = 1;
    measure();
    finish_checks();
  endtask

endclass
