// =============================================================================
// nsk_top_reaction.svh : one-frame and four-frame reaction on every port
// =============================================================================

class nsk_top_reaction extends nsk_top_base;

  nsk_ref_pkg::nsk_ref_figure upstream_figure;
  nsk_ref_pkg::nsk_ref_figure ports_figure;

  function new(nsk_tb_env environment);
    super.new(environment, "top_reaction");
    upstream_figure = new("reaction_upstream", "cycles after c");
    ports_figure    = new("reaction_ports", "cycles after c");
  endfunction

  // Almost-full on one port, then the upstream flag and the throttle-on at
  // every port of its domain, measured from the capture cycle c
  task probe(int port);
    longint c;
    longint seen;
    int     domain;
    int     waited;
    domain = port % env.num_domains;
    bench.read_paths();
    bench.arm_reaction();
    env.endpoints[port].force_almost_full = 8'hFF;
    waited = 0;
    while (bench.first_almost_full[port] < 0 && waited < 400) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!check(bench.first_almost_full[port] >= 0, $sformatf("port %0d almost-full captured", port))) begin
      env.endpoints[port].force_almost_full = 8'h00;
      return;
    end
    c = bench.first_almost_full[port];
    if (bench.lane_state[port] != LANE_UP_STATE) note($sformatf("port %0d lane state %0d", port, bench.lane_state[port]));
    env.wait_cycles(40);

    seen = bench.first_upstream_flag[domain];
    void'(check(seen >= 0 && seen <= c + 2,
                $sformatf("port %0d: almost-full left upstream at c+%0d, limit c+2", port, seen - c)));
    if (seen >= 0) upstream_figure.add(real'(seen - c));

    for (int q = 0; q < env.num_ports; q++) begin
      if (!bench.hub.is_member(q, domain)) continue;
      seen = bench.first_throttle_on[q] - longint'(nsk_ref_pkg::eq_cycles(bench.hub.eq[q]));
      void'(check(bench.first_throttle_on[q] >= 0 && seen <= c + 8,
                  $sformatf("port %0d: throttle-on at port %0d at c+%0d, limit c+8", port, q, seen - c)));
      if (bench.first_throttle_on[q] >= 0) ports_figure.add(real'(seen - c));
    end

    env.endpoints[port].force_almost_full = 8'h00;
    env.wait_cycles(60);
  endtask

  virtual task run();
    bit  ok;
    real shift;

    // One word more round trip on every port moves the endpoint frames to the
    // other core-cycle parity
    if (plusarg_int("odd", 0) != 0) begin
      shift = T_CORE / (2.0 * PS_PER_METER);
      for (int p = 0; p < env.num_ports; p++) begin
        rx_fiber[p].set_length(rx_fiber[p].meters + shift, 0.0);
        tx_fiber[p].set_length(tx_fiber[p].meters + shift, 0.0);
      end
    end

    bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;
    for (int p = 0; p < env.num_ports; p++) probe(p);
    finish_checks();
    upstream_figure.report();
    ports_figure.report();
  endtask

endclass
