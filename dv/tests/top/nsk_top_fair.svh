// =============================================================================
// nsk_top_fair.svh : reply share by weight and latency under a flooding domain
// =============================================================================

class nsk_top_fair extends nsk_top_base;

  int weight[nsk_ref_pkg::MAX_DOMAINS];
  int next_port[nsk_ref_pkg::MAX_DOMAINS];

  function new(nsk_tb_env environment);
    super.new(environment, "top_fair");
  endfunction

  // A block read to the next port of the domain whose lane is up
  function bit block_read(int domain, int words);
    int port;
    for (int k = 0; k < env.num_ports; k++) begin
      port = (next_port[domain] + k) % env.num_ports;
      if (!bench.hub.is_member(port, domain) || bench.lane_state[port] != LANE_UP_STATE) continue;
      next_port[domain] = port + 1;
      return sc_request(port, 63, domain, OP_READ_BLOCK, 32'h2000 * port, 32'(words - 1)) >= 0;
    end
    return 0;
  endfunction

  // Keeps the listed domains backlogged with 16-word block reads. A cap of
  // 0 takes every tag the parent's reservation rule grants.
  task backlog(logic [7:0] domains, int per_domain);
    while (stimulus_on) begin
      env.wait_cycles(4);
      for (int d = 0; d < env.num_domains; d++) begin
        if (domains[d] && (per_domain == 0 || sc_outstanding(d) < per_domain)) void'(block_read(d, 16));
      end
    end
  endtask

  // Single reads of one domain at a slow rate
  task trickle(int domain, int gap);
    while (stimulus_on) begin
      env.wait_cycles(2 * gap);
      void'(block_read(domain, 1));
    end
  endtask

  // Share of replies over a window with every domain backlogged
  task share(int frames);
    int  worst_domain;
    real worst;
    bench.sc.share_window(core_cycle / 2 + 2000, core_cycle / 2 + 2000 + frames);
    stimulus_on = 1;
    fork
      backlog(bench.hub.domain_bits, 16 / env.num_domains);
    join_none
    env.wait_cycles(2 * (frames + 2200));
    stimulus_on = 0;
    env.wait_cycles(3000);
    worst = bench.sc.share_deviation(weight, worst_domain);
    for (int d = 0; d < env.num_domains; d++) begin
      $display("FIGURE reply_share_dom%0d            replies=%0d weight=%0d", d, bench.sc.share_count[d], weight[d]);
    end
    void'(check(worst <= 3.0, $sformatf("domain %0d reply share %0.2f%% off its weight, limit 3%%",
                                        worst_domain, worst)));
  endtask

  // 99th-percentile reply latency of domain 1, alone and beside a flood
  task flood(int frames);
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
    figure.report();

    figure.values.delete();
    stimulus_on = 1;
    fork
      trickle(1, 16);
      backlog(8'h01, 0);
    join_none
    env.wait_cycles(2 * frames);
    stimulus_on = 0;
    env.wait_cycles(4000);
    flooded = figure.percentile(99.0);
    figure.report();
    void'(check(figure.count() > 10, "domain 1 replies beside the flood"));
    void'(check(flooded - alone <= 8.0, $sformatf("flood raises domain 1 p99 reply latency by %0.1f frames, limit 8",
                                                  flooded - alone)));
  endtask

  virtual task run();
    bit ok;
    int frames;
    frames = plusarg_int("frames", 20000);
    bring_up(ok);
    if (!ok) return;
    bench.expect_commands = 0;
    bench.read_paths();

    // Weights 1, 2, 3, ... through DOM_CTRL
    for (int d = 0; d < env.num_domains; d++) begin
      weight[d]    = d + 1;
      next_port[d] = 0;
      write_reg(domain_addr(d, TOP_DOM_CTRL), {6'b0, 10'd16, 8'h00, 4'(weight[d]), 3'b0, 1'b1});
    end

    if (plusarg_int("flood", 0) != 0) flood(plusarg_int("flood_frames", 3000));
    else share(frames);
    finish_checks();
  endtask

endclass
