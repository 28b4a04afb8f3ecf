// =============================================================================
// nsk_test_latency.svh : hub latency over relocks on every port
// =============================================================================

class nsk_test_latency extends nsk_tb_test;
  int relocks;
  int frames;
  bit new_phase;
  int edge_ps;
  int ports_left;

  // Capture paths seen and their switches
  int up_path;
  int down_path[];
  int up_switches;
  int down_switches;
  int new_up_phases;
  int new_tx_phases;

  localparam logic [11:0] TIME_STATUS_ADDR     = 12'h024;
  localparam logic [11:0] TIME_MISMATCHES_ADDR = 12'h030;
  localparam int          TIME_LOCKED          = 2;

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
    if (up_path != PATH_RULE && path != up_path) up_switches++;
    up_path = path;
    env.forward.capture_path = path;
    env.check_phase(env.up_lane, phase_ps);
    check_margin(env.up_lane, path, phase_ps);
    note($sformatf("upstream lane: %s path, averaged phase %0.0f ps",
                   path == PATH_FALL ? "falling-edge" : "direct", phase_ps));
  endtask

  // The selected path keeps at least T/8 of margin, less two DDMTD counts
  // for the error of the averaged phase
  function void check_margin(int lane, int path, real phase_ps);
    real margin;
    if (path == PATH_FALL) margin = phase_ps < T_CORE / 2.0 ? T_CORE / 2.0 - phase_ps : phase_ps - T_CORE / 2.0;
    else margin = phase_ps < T_CORE / 2.0 ? phase_ps : T_CORE - phase_ps;
    void'(check(margin >= T_CORE / 8.0 - 2.0 * T_CORE / 239.0,
                $sformatf("lane %0d %s path margin %0.0f ps at phase %0.0f ps", lane,
                          path == PATH_FALL ? "falling-edge" : "direct", margin, phase_ps)));
  endfunction

  // Every downstream lane back UP, at the phase seen at the pins
  task check_downstream();
    longint last_down;
    longint first_up;
    bit     saw_check;
    int     path;
    int     state;
    real    phase_ps;
    bit     valid;
    for (int p = 0; p < env.num_ports; p++) begin
      env.poll_until_up(p, 40000, last_down, first_up, saw_check);
      if (!check(first_up >= 0, $sformatf("port %0d lane up after its relock", p))) continue;
      env.read_lane(p, path, state, phase_ps, valid);
      void'(check(valid, $sformatf("port %0d averaged phase valid", p)));
      env.check_phase(p, phase_ps);
      check_margin(p, path, phase_ps);
      if (down_path[p] != PATH_RULE && path != down_path[p]) down_switches++;
      down_path[p] = path;
    end
  endtask

  task measure();
    env.forward.enable();
    env.wait_cycles(2 * frames + 64);
    env.forward.expire(env.all_ports());
  endtask

  // With new_phase the endpoint restarts its transmitter at a new phase.
  // The phase is changed one cycle after the lock drops, so that no word at
  // the new phase reaches a deserializer still in lock.
  task relock_port(int port);
    int down_cycles;
    env.wait_cycles($urandom_range(2 * frames, 1));
    down_cycles = $urandom_range(40, 2);
    serdes[port].drop_lock();
    env.wait_cycles(1);
    if (new_phase) begin
      env.endpoints[port].new_tx_phase();
      new_tx_phases++;
    end
    env.wait_cycles(down_cycles - 1);
    serdes[port].restore_lock();
    ports_left--;
  endtask

  // Parent phase of the next upstream relock with +edge_ps. Even relocks put
  // the upstream lane at T/2. Odd relocks move the capture by exactly one
  // word and leave the lane edge_ps from its direct-path capture edge, on
  // the side where the averaged phase can wrap: T - edge_ps for a move one
  // word later, edge_ps for a move one word earlier. The lane phase moves by
  // minus the parent's phase step, and the parent phase stays in [0, T).
  task edge_phase(int index, output real next_phase, output bit ok);
    realtime r;
    real     phi;
    real     step;
    real     phase;
    phase = env.parent.phase;
    r     = serdes[env.up_lane].last_edge;
    env.wait_cycles(2);
    phi = rise_after(r) - r;
    ok  = 1;
    if (index % 2 == 0) begin
      step = phi - T_CORE / 2.0;
      if (phase + step < 0.0) step += T_CORE;
      if (phase + step >= T_CORE) step -= T_CORE;
    end else if (phase + phi + real'(edge_ps) < T_CORE) begin
      step = phi + real'(edge_ps);
    end else if (phase + phi >= T_CORE + real'(edge_ps)) begin
      step = phi - T_CORE - real'(edge_ps);
    end else begin
      step = 0.0;
      ok   = 0;
    end
    next_phase = phase + step;
    note($sformatf("upstream relock %0d: parent phase %0.0f ps to %0.0f ps, lane phase %0.0f ps to %0.0f ps at the pins",
                   index + 1, phase, next_phase, phi, index % 2 == 0 ? T_CORE / 2.0 :
                   step > 0.0 ? T_CORE - real'(edge_ps) : real'(edge_ps)));
  endtask

  // The parent's messages follow its own count, so a hub count stepped the
  // wrong way at a move shows as a mismatch of the next message. A short run
  // may end before the first message, so only the edge runs, which wait a
  // message period, require the time lock.
  task check_time();
    logic [31:0] status;
    logic [31:0] mismatches;
    bit          ok_status;
    bit          ok_mismatches;
    env.apb.read(TIME_STATUS_ADDR, status, ok_status);
    env.apb.read(TIME_MISMATCHES_ADDR, mismatches, ok_mismatches);
    void'(check(ok_status && ok_mismatches, "time status and mismatches readable"));
    if (edge_ps >= 0) begin
      void'(check(status[1:0] == 2'(TIME_LOCKED), $sformatf("time state %0d, expected locked", status[1:0])));
    end
    void'(check(mismatches == '0, $sformatf("%0d time-message mismatches", mismatches)));
  endtask

  // The extra step of a move is taken only on a loaded counter, and the
  // first message often falls while the upstream lane is down for a relock
  task wait_time_lock();
    logic [31:0] status;
    bit          ok;
    longint      waited;
    waited = 0;
    status = '0;
    while (waited < 3 * (1 << TIME_LOW_BITS) * 2) begin
      env.apb.read(TIME_STATUS_ADDR, status, ok);
      if (ok && status[1:0] == 2'(TIME_LOCKED)) break;
      env.wait_cycles(1000);
      waited += 1000;
    end
    void'(check(status[1:0] == 2'(TIME_LOCKED), $sformatf("time locked before the relocks, state %0d", status[1:0])));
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
    real    next_phase;
    relocks   = plusarg_int("relocks", 3);
    frames    = plusarg_int("frames", 40);
    new_phase = plusarg_int("new_phase", 0) != 0;
    edge_ps   = plusarg_int("edge_ps", -1);
    env.parent.tag_frames = 1;
    up_path   = PATH_RULE;
    down_path = new[env.num_ports];
    foreach (down_path[p]) down_path[p] = PATH_RULE;
    env.start();

    env.wait_forwarding(env.all_ports(), 4, 40000, ok);
    if (!check(ok, "forwarding on every port after reset")) return;
    read_path();
    measure();
    check_downstream();
    if (edge_ps >= 0) wait_time_lock();

    for (int index = 0; index < relocks; index++) begin
      relock_downstream();
      env.forward.enabled = 0;
      if (edge_ps >= 0) begin
        edge_phase(index, next_phase, ok);
        if (!check(ok, $sformatf("whole-word move to the capture edge before upstream relock %0d", index + 1))) break;
        env.parent.set_phase(next_phase);
        new_up_phases++;
      end else if (new_phase) begin
        env.parent.set_phase(real'($urandom_range(12499, 0)));
        new_up_phases++;
      end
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
      check_downstream();
    end

    // One message period after the last relock, so that a count left off
    // by it meets a message
    if (edge_ps >= 0) begin
      env.forward.enable();
      env.wait_cycles(2 * (1 << TIME_LOW_BITS) + 2 * frames + 64);
      env.forward.expire(env.all_ports());
    end
    check_time();

    env.forward.report("latency");
    note($sformatf("latency: %0d upstream relocks, %0d relocks per downstream port",
                   serdes[env.up_lane].relocks - 1, serdes[0].relocks - 1));
    note($sformatf("relock phases: %0d new upstream, %0d new downstream, path switches %0d upstream, %0d downstream",
                   new_up_phases, new_tx_phases, up_switches, down_switches));
    for (int p = 0; p < env.num_ports; p++) begin
      void'(check(env.forward.latency_count[p] > 0, $sformatf("port %0d latency measured", p)));
    end
  endtask
endclass
