// =============================================================================
// nsk_top_eq_parent.svh : the hub as a child hub under its parent's series
// =============================================================================

class nsk_top_eq_parent extends nsk_top_eq_series;

  localparam int STEP_CODES   = 3;
  localparam int STEP_SPACING = 128;
  localparam int SERIES_STEPS = 85;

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

  virtual task run();
    bit ok;
    if (!check(nsk_tb_board_pll::enabled, "+board_pll=1 given")) return;
    series_bring_up(ok);
    if (!ok) return;
    expect_steps = 0;
    start_traffic(env.all_ports());

    parent_series(STEP_CODES, "up");
    parent_series(-STEP_CODES, "down");

    stop_traffic();
    bench.read_paths();
    void'(check(bench.all_lanes_up(), $sformatf("every lane up after the series:%s", bench.lane_summary())));
    void'(check(bench.up_missing == 0, $sformatf("%0d upstream frames missing at the hub", bench.up_missing)));
    finish_series();
    void'(check(bench.latency.count() > 0 && bench.latency.minimum() == 16.0 && bench.latency.maximum() == 16.0,
                $sformatf("hub latency 16 on %0d frames through the series", bench.latency.count())));
  endtask

endclass
