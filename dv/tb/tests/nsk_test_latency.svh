// =============================================================================
// nsk_test_latency.svh : hub latency over relocks on every port
// =============================================================================

class nsk_test_latency extends nsk_tb_test;
  int relocks;
  int frames;
  bit new_phase;
  int ports_left;

  function new(nsk_tb_env env);
    super.new(env, "top_latency");
  endfunction

  // Path of the upstream lane from its status, checked against its phase
  task read_path();
    int  path;
    int  state;
    real phase_ps;
    bit  valid;
    env.read_lane(env.up_lane, path, state, phase_ps, valid);
    void'(check(state == LANE_UP_STATE, $sformatf("upstream lane state %0d", state)));
    void'(check(valid, "upstream averaged phase valid"));
    env.forward.capture_path = path;
    env.check_phase(env.up_lane, phase_ps);
    note($sformatf("upstream lane: %s path, averaged phase %0.0f ps",
                   path == PATH_FALL ? "falling-edge" : "direct", phase_ps));
  endtask

  task measure();
    env.forward.enable();
    env.wait_cycles(2 * frames + 64);
    env.forward.expire(env.all_ports());
  endtask

  task relock_port(int port);
    env.wait_cycles($urandom_range(2 * frames, 1));
    env.relock(port, $urandom_range(40, 2));
    ports_left--;
  endtask

  // Downstream relocks run alongside, since they must not disturb forwarding
  task relock_downstream();
    ports_left = env.num_ports;
    for (int p = 0; p < env.num_ports; p++) begin
      fork
        automatic int port = p;
        relock_port(port);
      join_none
    end
  endtask

  virtual task run();
    bit     ok;
    longint capture;
    relocks   = plusarg_int("relocks", 3);
    frames    = plusarg_int("frames", 40);
    new_phase = plusarg_int("new_phase", 0) != 0;
    env.parent.tag_frames = 1;
    env.start();

    env.wait_forwarding(env.all_ports(), 4, 40000, ok);
    if (!check(ok, "forwarding on every port after reset")) return;
    read_path();
    measure();

    for (int index = 0; index < relocks; index++) begin
      relock_downstream();
      env.forward.enabled = 0;
      if (new_phase) env.parent.set_phase(real'($urandom_range(12499, 0)));
      env.relock(env.up_lane, $urandom_range(40, 2));
      env.wait_forwarding(env.all_ports(), 4, 40000, ok);
      if (!check(ok, $sformatf("forwarding after upstream relock %0d", index + 1))) break;
      read_path();
      note($sformatf("upstream relock %0d: %0d slips, forwarding from frame %0d after alignment, %0.1f us after lock",
                     index + 1, serdes[env.up_lane].slips_since_lock,
                     env.first_forwarded(env.forward.capture_path, 0, capture),
                     ($realtime - serdes[env.up_lane].lock_time) / 1.0e6));
      measure();
      while (ports_left > 0) env.wait_cycles(8);
      env.wait_cycles(64);
      env.forward.expire(env.all_ports());
    end

    env.forward.report("latency");
    note($sformatf("latency: %0d upstream relocks, %0d relocks per downstream port",
                   serdes[env.up_lane].relocks - 1, serdes[0].relocks - 1));
    for (int p = 0; p < env.num_ports; p++) begin
      void'(check(env.forward.latency_count[p] > 0, $sformatf("port %0d latency measured", p)));
    end
  endtask
endclass
