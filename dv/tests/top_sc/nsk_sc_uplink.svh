// =============================================================================
// nsk_sc_uplink.svh : flooding domain over uplinks of 1 m to 100 m
// =============================================================================

// DR-6: a domain flooding replies raises another domain's 99th-percentile
// reply latency by at most 8 frames, with REPLY_PACE set from the uplink's
// credit loop. The uplink length comes from the test or from +uplink_m.
class nsk_sc_uplink extends nsk_top_fair;

  localparam real RISE_LIMIT = 8.0;

  real meters;

  function new(nsk_tb_env environment, string test_name, real uplink_meters);
    real from_plusarg;
    super.new(environment);
    name   = test_name;
    meters = uplink_meters;
    if ($value$plusargs("uplink_m=%f", from_plusarg)) meters = from_plusarg;
  endfunction

  // Domain 1 alone, then beside domain 0 flooding. The rise goes out on one
  // line for make flood_sweep.
  task flood_rise(int frames);
    real alone;
    real flooded;
    nsk_ref_pkg::nsk_ref_figure figure;
    figure = bench.sc.latency[1];

    figure.values.delete();
    stimulus_on = 1;
    fork
      trickle(1, 16);
    join_none
    env.wait_cycles(2 * frames);
    stimulus_on = 0;
    env.wait_cycles(2000);
    alone = figure.percentile(99.0);
    void'(check(figure.count() > 10, "domain 1 replies alone"));
    figure.report();

    figure.values.delete();
    stimulus_on = 1;
    fork
      trickle(1, 16);
      backlog(8'h01, 12);
    join_none
    env.wait_cycles(2 * frames);
    stimulus_on = 0;
    env.wait_cycles(4000);
    flooded = figure.percentile(99.0);
    void'(check(figure.count() > 10, "domain 1 replies beside the flood"));
    figure.report();

    $display("FLOOD_RISE uplink_m=%0.1f seed=%0d alone=%0.1f flooded=%0.1f rise=%0.1f", meters,
             plusarg_int("seed", 1), alone, flooded, flooded - alone);
    void'(check(flooded - alone <= RISE_LIMIT,
                $sformatf("flood raises domain 1 p99 reply latency by %0.1f frames on a %0.1f m uplink, limit %0.0f",
                          flooded - alone, meters, RISE_LIMIT)));
  endtask

  // Credit loop of the uplink: both fiber passes, the serializer and
  // deserializer delays of both ends, the parent's staging and the hub's own
  // pipelines, which slow control 8.3 takes as 3 frames
  function int pace_frames();
    localparam real HUB_PIPELINE_FRAMES = 3.0;
    realtime loop;
    int      loop_frames;
    loop        = 2.0 * (meters * PS_PER_METER + D_SER + 40.0 * T_UI + D_DES + T_CORE) +
                  real'(env.parent.free_delay + 2) * 2.0 * T_CORE;
    loop_frames = int'($ceil(loop / (2.0 * T_CORE) + HUB_PIPELINE_FRAMES));
    return (loop_frames + 7) / 8;
  endfunction

  // Upstream lane state and SerDes history, when forwarding never starts
  task note_upstream();
    int  path;
    int  state;
    real phase_ps;
    bit  valid;
    env.read_lane(env.up_lane, path, state, phase_ps, valid);
    note($sformatf("%s: upstream lane state %0d, phase %0.1f ps (valid %0d), %0d locks, %0d slips, %0d since lock",
                   name, state, phase_ps, valid, serdes[env.up_lane].relocks, serdes[env.up_lane].slips,
                   serdes[env.up_lane].slips_since_lock));
  endtask

  virtual task run();
    bit ok;
    int pace;
    rx_fiber[env.up_lane].set_length(meters, 0.0);
    tx_fiber[env.up_lane].set_length(meters, 0.0);
    bring_up(ok);
    if (!ok) begin
      note_upstream();
      return;
    end
    bench.expect_commands = 0;
    bench.read_paths();
    pace = pace_frames();
    note($sformatf("%s: %0.1f m uplink, REPLY_PACE %0d", name, meters, pace));
    write_reg(12'h090, 32'(pace));
    for (int d = 0; d < env.num_domains; d++) begin
      weight[d]    = d + 1;
      next_port[d] = 0;
      write_reg(domain_addr(d, 'h00), {6'b0, 10'd16, 8'h00, 4'(weight[d]), 3'b0, 1'b1});
    end
    flood_rise(plusarg_int("flood_frames", 3000));
    finish_checks();
  endtask

endclass
