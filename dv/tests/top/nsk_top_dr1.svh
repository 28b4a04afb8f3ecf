// =============================================================================
// nsk_top_dr1.svh : upstream commands beside local throttles of one domain
// =============================================================================

class nsk_top_dr1 extends nsk_top_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_dr1");
  endfunction

  // Throttle of domain 0 raised at every offset against an upstream
  // command for domain 0 in every frame
  task same_frame();
    for (int offset = 0; offset < 12; offset++) begin
      for (int n = 0; n < 16; n++) send_commands(cmd(8'($urandom_range(255, 16)), 8'h01), none(), none());
      env.wait_cycles(offset + 4);
      env.endpoints[0].force_almost_full = 8'hFF;
      env.wait_cycles(12);
      env.endpoints[0].force_almost_full = 8'h00;
      env.wait_cycles(40);
    end
  endtask

  // Both free positions taken by upstream for 200 frames while the local
  // controllers throttle on and off
  task pending_throttles();
    for (int n = 0; n < 200; n++) begin
      send_commands(cmd(8'($urandom_range(255, 16)), random_mask()),
                    cmd(8'($urandom_range(255, 16)), random_mask()), none());
    end
    for (int n = 0; n < 40; n++) begin
      env.wait_cycles(10);
      for (int p = 0; p < env.num_domains; p++) begin
        env.endpoints[p].force_almost_full = $urandom_range(1, 0) != 0 ? 8'hFF : 8'h00;
      end
    end
    for (int p = 0; p < env.num_domains; p++) env.endpoints[p].force_almost_full = 8'h00;
  endtask

  virtual task run();
    bit          ok;
    logic [31:0] waits;
    int          waited;
    bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;

    same_frame();
    pending_throttles();
    finish_checks();

    waited = 0;
    for (int d = 0; d < env.num_domains; d++) begin
      read_reg(domain_addr(d, TOP_DOM_WAITS), waits);
      waited += int'(waits[15:0]);
    end
    void'(check(bench.hub.local_waits > 0, "local commands waited for a free position"));
    void'(check(bench.beside_throttle > 0, "an upstream command left beside a local throttle-on"));
    void'(check(waited > 0, "DOM_WAITS counted the waiting local commands"));
  endtask

endclass
