// =============================================================================
// nsk_top_all_full.svh : every port reports almost-full in one frame
// =============================================================================

class nsk_top_all_full extends nsk_top_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_all_full");
  endfunction

  virtual task run();
    bit     ok;
    longint first;
    longint last;
    equal_fibers(20.0);
    bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;

    for (int round = 0; round < 3; round++) begin
      bench.arm_reaction();
      foreach (env.endpoints[p]) env.endpoints[p].force_almost_full = 8'hFF;
      env.wait_cycles(60);

      first = -1;
      last  = -1;
      foreach (bench.first_almost_full[p]) begin
        if (first < 0 || bench.first_almost_full[p] < first) first = bench.first_almost_full[p];
        if (bench.first_almost_full[p] > last) last = bench.first_almost_full[p];
      end
      void'(check(first >= 0 && last - first <= 1,
                  $sformatf("almost-full captured from cycle %0d to %0d", first, last)));
      for (int d = 0; d < env.num_domains; d++) begin
        void'(check(bench.first_upstream_flag[d] >= 0 && bench.first_upstream_flag[d] <= last + 2,
                    $sformatf("domain %0d almost-full upstream at cycle %0d", d, bench.first_upstream_flag[d])));
      end
      for (int p = 0; p < env.num_ports; p++) begin
        void'(check(bench.first_throttle_on[p] >= 0 && bench.first_throttle_on[p] <= last + 8,
                    $sformatf("port %0d throttle-on at cycle %0d, last capture %0d", p,
                              bench.first_throttle_on[p], last)));
      end

      foreach (env.endpoints[p]) env.endpoints[p].force_almost_full = 8'h00;
      env.wait_cycles(80);
    end
    finish_checks();
  endtask

endclass
