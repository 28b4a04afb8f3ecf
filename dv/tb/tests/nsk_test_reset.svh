// =============================================================================
// nsk_test_reset.svh : each reset alone in mid-traffic
// =============================================================================

class nsk_test_reset extends nsk_tb_test;
  function new(nsk_tb_env env);
    super.new(env, "top_reset");
  endfunction

  // Wait for forwarding, take the upstream capture path and check a window
  task settle(string event_name);
    bit  ok;
    int  path;
    int  state;
    real phase_ps;
    bit  valid;
    env.wait_forwarding(env.all_ports(), 4, 40000, ok);
    void'(check(ok, $sformatf("forwarding on every port after %s", event_name)));
    env.read_lane(env.up_lane, path, state, phase_ps, valid);
    env.forward.capture_path = path;
    env.forward.enable();
    env.wait_cycles(300);
    env.forward.expire(env.all_ports());
  endtask

  // ===========================================================================
  // rst_helper_n alone
  // ===========================================================================

  task helper_alone();
    logic [31:0] phase_before;
    logic [31:0] phase_after;
    bit          ok;
    longint      crc_before[];
    crc_before = new[env.num_ports];
    foreach (env.endpoints[p]) crc_before[p] = env.endpoints[p].crc_errors;
    env.apb.read(lane_reg(env.up_lane, env.num_ports, PORT_PHASE), phase_before, ok);
    void'(check(ok && phase_before[PHASE_VALID], $sformatf("upstream phase %h before rst_helper_n", phase_before)));

    env.frame_log.start_cadence();
    env.wait_cycles($urandom_range(50, 0));
    env.apb.helper_reset($urandom_range(40, 4));

    // First core cycle after the release
    env.apb.read(lane_reg(env.up_lane, env.num_ports, PORT_PHASE), phase_after, ok);
    void'(check(ok && phase_after == phase_before,
                $sformatf("upstream phase %h after rst_helper_n, %h before", phase_after, phase_before)));

    env.wait_cycles(300);
    env.forward.expire(env.all_ports());
    env.frame_log.cadence_check = 0;
    foreach (env.endpoints[p]) begin
      void'(check(env.endpoints[p].crc_errors == crc_before[p],
                  $sformatf("port %0d: no frame lost at the endpoint across rst_helper_n", p)));
    end
    note("rst_helper_n alone done");
  endtask

  // ===========================================================================
  // One downstream lane's lock alone
  // ===========================================================================

  // The endpoint reports almost-full in every frame from the lock drop on.
  // The first frame the lane passes on is captured within a few cycles of
  // the lane turning UP, and its almost-full reaches the upstream frame whose
  // word 0 leaves at c+1 or c+2, c being the capture of its word 1.
  task lane_alone(int port);
    int     domain;
    bit     ok;
    bit     saw_check;
    longint last_down;
    longint first_up;
    longint reported;
    domain = port % env.num_domains;
    env.wait_lanes_up(20000, ok);
    void'(check(ok, "every lane up before the lane lock test"));
    env.frame_log.start_cadence();

    // The almost-full makes the hub throttle the port's domain itself
    env.forward.allow_local = 1;
    env.endpoints[port].force_almost_full = 8'hFF;
    env.relock(port, $urandom_range(60, 10));
    env.poll_until_up(port, 60000, last_down, first_up, saw_check);
    void'(check(first_up > 0 && saw_check,
                $sformatf("port %0d back UP through CHECK after its lock drop", port)));
    env.wait_cycles(64);

    reported = -1;
    foreach (env.frame_log.tx_log[env.up_lane][index]) begin
      tb_up_t fields;
      fields = up_decode(env.frame_log.tx_log[env.up_lane][index].frame);
      if (reported < 0 && env.frame_log.tx_log[env.up_lane][index].cycle > last_down - 64 &&
          fields.almost_full[domain])
        reported = env.frame_log.tx_log[env.up_lane][index].cycle;
    end
    void'(check(first_up > 0 && reported >= last_down - 2 && reported <= first_up + 7,
                $sformatf("port %0d: almost-full of its first frame sent up at cycle %0d, lane seen down at %0d and UP at %0d",
                          port, reported, last_down, first_up)));

    env.endpoints[port].force_almost_full = 8'h00;
    env.wait_cycles(100);
    env.forward.expire(env.all_ports());
    env.forward.allow_local = 0;
    env.frame_log.cadence_check = 0;
    note($sformatf("lock of port %0d alone done", port));
  endtask

  // ===========================================================================
  // Upstream lane's lock alone
  // ===========================================================================

  // Frames keep their phase while the lane is down. The first frame passed
  // on after the relock is captured within a few cycles of the lane turning
  // UP and reaches every port 16 cycles later.
  task upstream_alone();
    int     path;
    int     state;
    real    phase_ps;
    bit     valid;
    bit     saw_check;
    longint tagged_before;
    longint last_down;
    longint first_up;
    longint capture;
    longint position;
    tb_logged_t found[$];
    env.forward.enabled = 0;
    env.frame_log.start_cadence();
    serdes[env.up_lane].drop_lock();
    env.wait_cycles(24);
    tagged_before = env.activity.tx_tagged[0];
    env.wait_cycles($urandom_range(100, 20));
    void'(check(env.activity.tx_tagged[0] == tagged_before,
                "no upstream frame forwarded while the upstream lane is down"));
    serdes[env.up_lane].restore_lock();
    env.poll_until_up(env.up_lane, 60000, last_down, first_up, saw_check);
    void'(check(first_up > 0 && saw_check, "upstream lane back UP through CHECK"));
    env.wait_cycles(64);
    env.frame_log.cadence_check = 0;

    env.read_lane(env.up_lane, path, state, phase_ps, valid);
    position = env.first_forwarded(path, 0, capture);
    note($sformatf("upstream relock: %0d slips, forwarding from frame %0d after alignment",
                   serdes[env.up_lane].slips_since_lock, position));
    void'(check(capture >= last_down - 4 && capture <= first_up + 4,
                $sformatf("first frame after the upstream relock captured at %0d, lane seen down at %0d and UP at %0d",
                          capture, last_down, first_up)));
    for (int p = 1; p < env.num_ports && capture >= 0; p++) begin
      longint port_capture;
      void'(env.first_forwarded(path, p, port_capture));
      void'(check(port_capture == capture,
                  $sformatf("port %0d: first frame after the upstream relock captured at %0d, port 0 at %0d",
                            p, port_capture, capture)));
    end
    note("upstream lock alone done");
  endtask

  // ===========================================================================
  // rst_core_n alone
  // ===========================================================================

  // access_first: the access phase falls in the first cycle after the
  // release; otherwise the setup phase does.
  task core_alone(bit access_first);
    int          cycles;
    logic [31:0] data;
    bit          slave_error;
    bit          timed_out;
    longint      ready_high;
    env.forward.enabled = 0;
    env.forward.flush();
    env.frame_log.cadence_check = 0;
    cycles     = $urandom_range(30, 4);
    ready_high = 0;

    @(negedge env.bus.clk_core);
    env.bus.rst_core_n = 1'b0;
    env.apb.idle();
    @(posedge env.bus.clk_core);
    monitor.nonzero_words = 0;
    monitor.zero_check    = 1;
    repeat (cycles) begin
      @(negedge env.bus.clk_core);
      if (env.bus.PREADY !== 1'b0) ready_high++;
    end
    monitor.zero_check = 0;
    env.bus.rst_core_n = 1'b1;
    void'(check(monitor.nonzero_words == 0,
                $sformatf("%0d transmit words not zero during rst_core_n", monitor.nonzero_words)));
    void'(check(ready_high == 0, $sformatf("PREADY high in %0d reset cycles", ready_high)));

    if (access_first) begin
      env.apb.transfer(0, REG_ID, '0, 4'h0, data, slave_error, timed_out, 1);
      void'(check(!slave_error && !timed_out && data == ID_VALUE,
                  $sformatf("ID read with its access phase in the first cycle: %h", data)));
    end else begin
      env.apb.transfer(1, REG_IRQ_ENABLE, 32'h0000_0005, 4'hF, data, slave_error, timed_out);
      void'(check(!slave_error && !timed_out,
                  "IRQ_ENABLE write with its setup phase in the first cycle"));
      env.apb.transfer(0, REG_IRQ_ENABLE, '0, 4'h0, data, slave_error, timed_out);
      void'(check(!slave_error && !timed_out && data == 32'h5,
                  $sformatf("IRQ_ENABLE reads %h after the first-cycle write", data)));
      env.apb.transfer(1, REG_IRQ_ENABLE, '0, 4'hF, data, slave_error, timed_out);
    end
    note($sformatf("rst_core_n alone (%0d cycles) done", cycles));
  endtask

  virtual task run();
    env.parent.tag_frames = 1;
    env.start();
    settle("reset");
    helper_alone();
    lane_alone($urandom_range(env.num_ports - 1, 0));
    upstream_alone();
    settle("the upstream relock");
    core_alone(1);
    settle("rst_core_n");
    core_alone(0);
    settle("the second rst_core_n");
    foreach (env.endpoints[p]) begin
      void'(check(env.endpoints[p].aligned, $sformatf("port %0d endpoint aligned at the end", p)));
    end
    env.forward.report("reset");
  endtask
endclass
