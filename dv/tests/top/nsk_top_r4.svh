// =============================================================================
// nsk_top_r4.svh : throttle-off, FIFO clear and throttle-on in one frame
// =============================================================================

class nsk_top_r4 extends nsk_top_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_r4");
  endfunction

  virtual task run();
    bit     ok;
    longint c;
    longint seen;
    equal_fibers(35.0);
    bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;

    // Domain 1 clears on fill without throttling on fill
    set_thresholds(1, 255, 128, 240);
    for (int p = 0; p < 3; p++) begin
      env.endpoints[p].drain        = 0.0;
      env.endpoints[p].average_load = 0.0;
    end

    for (int round = 0; round < 8; round++) begin
      // Domain 0 throttled beforehand
      env.endpoints[0].force_almost_full = 8'hFF;
      env.wait_cycles(40 + round);

      // Upstream holds positions 0 and 1 for a while, so that the local
      // throttle-off and FIFO clear are both pending in one frame
      for (int n = 0; n < 12; n++) begin
        send_commands(cmd(8'(8'h30 + n), 8'h08), cmd(8'(8'h50 + n), 8'h08), none());
      end
      env.wait_cycles(14);

      // Release of domain 0, clear level of domain 1, almost-full of domain 2
      bench.arm_reaction();
      env.endpoints[0].force_almost_full = 8'h00;
      env.endpoints[1].fill[1]           = 250.0;
      env.endpoints[2].force_almost_full = 8'hFF;
      env.wait_cycles(60);

      c = bench.first_almost_full[2];
      void'(check(c >= 0, "domain 2 almost-full captured"));
      for (int q = 0; q < env.num_ports; q++) begin
        if (c < 0 || !bench.hub.is_member(q, 2)) continue;
        seen = bench.first_throttle_on[q] - longint'(nsk_ref_pkg::eq_cycles(bench.hub.eq[q]));
        void'(check(bench.first_throttle_on[q] >= 0 && seen <= c + 8,
                    $sformatf("round %0d: throttle-on at port %0d at c+%0d, limit c+8", round, q, seen - c)));
      end

      env.endpoints[2].force_almost_full = 8'h00;
      env.endpoints[1].fill[1]           = 0.0;
      env.wait_cycles(200);
    end
    finish_checks();
    note($sformatf("%s: %0d FIFO clears at port 1, %0d local waits in the model", name,
                   env.endpoints[1].clears, bench.hub.local_waits));
    void'(check(env.endpoints[1].clears > 0, "FIFO clears reached port 1"));
    void'(check(bench.hub.local_waits > 0, "a local command waited behind the position limit"));
    void'(check(bench.hub.timed_fired == 0 && bench.hub.local_overflows == 0, "no timed command or queue overflow"));
  endtask

endclass
