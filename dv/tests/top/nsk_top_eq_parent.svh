// =============================================================================
// nsk_top_eq_parent.svh : the hub as a child hub under its parent's series
// =============================================================================

class nsk_top_eq_parent extends nsk_top_eq_series;

  localparam int STEP_CODES   = 3;
  localparam int STEP_SPACING = 128;
  localparam int SERIES_STEPS = 85;

  // The board PLL lags a ramp of 3 codes per 128 frames by 1.5 codes and a
  // step by up to 1.16 times its size
  localparam real MARKER_LIMIT_PS = 5.0 * T_STEP;

  function new(nsk_tb_env environment);
    super.new(environment, "top_eq_parent");
  endfunction

  task parent_series(int size, string what);
    longint waited;
    env.parent.step_series(size, STEP_SPACING, SERIES_STEPS);
    waited = 0;
    while (!env.parent.series_done() && waited < 2 * STEP_SPACING * (SERIES_STEPS + 2)) begin
      env.wait_cycles(200);
      waited += 200;
    end
    void'(check(env.parent.series_done(), $sformatf("parent series %s ended", what)));

    // Settling of the board PLL, 16 time constants
    env.wait_cycles(2 * 1024);
    note($sformatf("%s: parent fine code %0d, core offset %0.1f ps, reference %0.1f ps", what, env.parent.fine,
                   nsk_tb_board_pll::core_offset, nsk_tb_board_pll::reference_phase));
  endtask

  // A child hub's endpoints follow the parent's phase, so each frame marker
  // keeps its delay after the parent's launch of it, not a fixed time
  function void check_markers();
    real    first[];
    bit     has_first[];
    real    delay;
    real    worst;
    int     samples;
    longint count;
    first     = new[env.num_ports];
    has_first = new[env.num_ports];
    worst     = 0.0;
    samples   = 0;
    foreach (env.endpoints[p]) begin
      foreach (env.endpoints[p].time_messages[i]) begin
        count = env.endpoints[p].time_messages[i];
        if (i >= env.endpoints[p].time_arrivals.size() || !env.parent.marker_launch.exists(count)) continue;
        delay = env.endpoints[p].time_arrivals[i] - env.parent.marker_launch[count];
        if (!has_first[p]) begin
          has_first[p] = 1;
          first[p]     = delay;
        end
        if (delay - first[p] > worst) worst = delay - first[p];
        if (first[p] - delay > worst) worst = first[p] - delay;
        samples++;
      end
    end
    void'(check(samples > env.num_ports && worst <= MARKER_LIMIT_PS,
                $sformatf("%0d frame markers within %0.1f ps of their delay after the parent's launch, limit %0.1f ps",
                          samples, worst, MARKER_LIMIT_PS)));
  endfunction

  virtual task run();
    bit ok;
    if (!check(nsk_tb_board_pll::enabled, "+board_pll=1 given")) return;
    series_bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;
    expect_steps      = 0;
    bench.pin_time_on = 0;
    start_traffic(env.all_ports());

    parent_series(STEP_CODES, "up");
    parent_series(-STEP_CODES, "down");

    stop_traffic();
    bench.read_paths();
    void'(check(bench.all_lanes_up(), $sformatf("every lane up after the series:%s", bench.lane_summary())));
    void'(check(bench.up_missing == 0, $sformatf("%0d upstream frames missing at the hub", bench.up_missing)));
    check_markers();
    void'(check(bench.sb.upstream_checked > 0,
                $sformatf("%0d upstream frames checked for almost-full and error", bench.sb.upstream_checked)));
    finish_series();
    void'(check(bench.latency.count() > 0 && bench.latency.minimum() == 16.0 && bench.latency.maximum() == 16.0,
                $sformatf("hub latency 16 on %0d frames through the series", bench.latency.count())));
  endtask

endclass
