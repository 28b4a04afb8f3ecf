// =============================================================================
// nsk_top_dr2.svh : three domains in one frame on overlapping trunk ports
// =============================================================================

class nsk_top_dr2 extends nsk_top_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_dr2");
  endfunction

  virtual task run();
    bit     ok;
    bit     accepted;
    longint fire;
    bring_up(ok);
    if (!ok) return;

    set_trunk(1, 8'h03);
    set_trunk(2, 8'h06);
    set_trunk(3, 8'h0C);
    env.wait_cycles(32);

    // Upstream fills every position, one domain each
    for (int n = 0; n < 20; n++) begin
      send_commands(cmd(8'(8'h20 + n), 8'h01), cmd(8'(8'h60 + n), 8'h02), cmd(CMD_THROTTLE_ON, 8'h04));
      send_commands(none(), none(), none());
    end
    env.wait_cycles(120);

    // Upstream, timed and local commands of three domains in one frame, and a
    // timed command with the code of the upstream command
    for (int n = 0; n < 6; n++) begin
      fire = bench.hub.count + 60;
      timed_insert(fire, 8'(8'hA0 + n), 8'h02, accepted);
      void'(check(accepted, "timed insert accepted by the model"));
      timed_insert(fire + 1, 8'(8'hB0 + n), 8'h02, accepted);
      while (env.parent.frame_count < fire - 1) env.wait_cycles(1);
      send_commands(cmd(8'(8'hB0 + n), 8'h01), none(), none());
      send_commands(cmd(8'(8'hB0 + n), 8'h01), none(), none());
      env.endpoints[2].force_almost_full = 8'hFF;
      env.wait_cycles(20);
      env.endpoints[2].force_almost_full = 8'h00;
      env.wait_cycles(60);
    end

    // Two positions for the hub
    set_pos_limit(2);
    for (int n = 0; n < 6; n++) begin
      fire = bench.hub.count + 60;
      timed_insert(fire, 8'(8'hC0 + n), 8'h08, accepted);
      while (bench.hub.count < fire - 3) env.wait_cycles(1);
      env.endpoints[3].force_almost_full = 8'hFF;
      env.wait_cycles(20);
      env.endpoints[3].force_almost_full = 8'h00;
      env.wait_cycles(60);
    end
    finish_checks();
    void'(check(bench.multi_position > 0, "ports carried commands in more than one position"));
    void'(check(bench.hub.timed_fired == 18, $sformatf("%0d timed commands fired in the model",
                                                       bench.hub.timed_fired)));
  endtask

endclass
