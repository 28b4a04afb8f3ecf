// =============================================================================
// nsk_tb_env.svh : testbench environment and test base class
// =============================================================================

// Counts frames at the hub pins, for waits on traffic
class nsk_tb_activity extends nsk_tb_listener;
  longint tx_tagged[];
  longint tx_frames[];
  longint rx_frames[];

  function new(int lanes);
    tx_tagged = new[lanes];
    tx_frames = new[lanes];
    rx_frames = new[lanes];
  endfunction

  virtual function void rx_frame(int lane, logic [79:0] frame, realtime r);
    rx_frames[lane]++;
  endfunction

  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
    tb_dn_t fields;
    tx_frames[lane]++;
    fields = dn_decode(frame);
    if (fields.fc.code >= CMD_GENERIC) tx_tagged[lane]++;
  endfunction
endclass

class nsk_tb_env;
  int                   num_ports;
  int                   num_domains;
  int                   reply_window;
  int                   up_lane;
  virtual nsk_tb_ctl_if bus;
  nsk_tb_apb            apb;
  nsk_tb_parent         parent;
  nsk_tb_endpoint       endpoints[];
  nsk_tb_forward_check  forward;
  nsk_tb_activity       activity;
  nsk_tb_frame_log      frame_log;

  function new(int num_ports, int num_domains, int reply_window, virtual nsk_tb_ctl_if bus);
    this.num_ports    = num_ports;
    this.num_domains  = num_domains;
    this.reply_window = reply_window;
    this.bus          = bus;
    up_lane           = num_ports;

    tx_fine_seen = new[num_ports + 1];
    rx_fiber = new[num_ports + 1];
    tx_fiber = new[num_ports + 1];
    serdes   = new[num_ports + 1];
    for (int lane = 0; lane <= num_ports; lane++) begin
      rx_fiber[lane] = new($sformatf("rx%0d", lane));
      tx_fiber[lane] = new($sformatf("tx%0d", lane));
      serdes[lane]   = new(lane);
    end
    monitor  = new(num_ports + 1);
    activity = new(num_ports + 1);
    monitor.add(activity);
    forward = new(num_ports, num_domains);
    monitor.add(forward);
    frame_log = new(num_ports + 1);
    monitor.add(frame_log);

    apb    = new(bus);
    parent = new(num_ports, rx_fiber[up_lane], tx_fiber[up_lane]);
    parent.hub_domains = num_domains;
    endpoints = new[num_ports];
    for (int p = 0; p < num_ports; p++) begin
      endpoints[p] = new(p, num_domains, tx_fiber[p], rx_fiber[p]);
    end
    randomize_fibers();
    env_ready = 1;
  endfunction

  // Fibers of 1 m to 100 m, the same length both ways
  function void randomize_fibers();
    real length;
    length = 1.0 + real'($urandom_range(9900, 0)) / 100.0;
    rx_fiber[up_lane].set_length(length, 0.0);
    tx_fiber[up_lane].set_length(length, 0.0);
    for (int p = 0; p < num_ports; p++) begin
      length = 1.0 + real'($urandom_range(9900, 0)) / 100.0;
      rx_fiber[p].set_length(length, 0.0);
      tx_fiber[p].set_length(length, 0.0);
    end
  endfunction

  // ===========================================================================
  // Start and waits
  // ===========================================================================

  task start(int reset_cycles = 20);
    bus.rst_core_n   = 1'b0;
    bus.rst_helper_n = 1'b0;
    apb.idle();
    parent.start();
    foreach (endpoints[p]) endpoints[p].start();
    repeat (reset_cycles) @(negedge bus.clk_core);
    bus.rst_core_n = 1'b1;
    @(negedge bus.clk_helper);
    bus.rst_helper_n = 1'b1;
  endtask

  task wait_cycles(longint cycles);
    repeat (cycles) @(posedge bus.clk_core);
  endtask

  // Waits until every listed port has sent the given number of frames that
  // carry upstream tags; returns 0 on timeout.
  task wait_forwarding(logic [63:0] ports, int frames, longint timeout, output bit ok);
    longint start_count[];
    longint waited;
    bit     done;
    // Frames already in the hub's pipeline do not count
    wait_cycles(2 * HUB_LATENCY);
    start_count = new[num_ports];
    for (int p = 0; p < num_ports; p++) start_count[p] = activity.tx_tagged[p];
    waited = 0;
    ok     = 0;
    while (waited < timeout) begin
      wait_cycles(16);
      waited += 16;
      done = 1;
      for (int p = 0; p < num_ports; p++) begin
        if (ports[p] && activity.tx_tagged[p] - start_count[p] < frames) done = 0;
      end
      if (done) begin
        ok = 1;
        return;
      end
    end
  endtask

  function logic [63:0] all_ports();
    return (64'd1 << num_ports) - 1;
  endfunction

  // ===========================================================================
  // Lock control
  // ===========================================================================

  // Drops a lane's lock for a number of cycles. The SerDes model relocks at
  // a random bit offset. Realignment restores the recovered phase, so a new
  // phase needs a new launch phase of the far end.
  task relock(int lane, int down_cycles);
    serdes[lane].drop_lock();
    wait_cycles(down_cycles);
    serdes[lane].restore_lock();
  endtask

  task wait_locked(int lane);
    while (!serdes[lane].locked) wait_cycles(1);
  endtask

  // Time at which a lane's word boundary became final after its last lock
  function realtime aligned_time(int lane);
    return serdes[lane].last_slip_time > serdes[lane].lock_time ?
           serdes[lane].last_slip_time : serdes[lane].lock_time;
  endfunction

  // Position, counted from 1 after alignment, of the first upstream frame
  // that the hub forwarded on a port, or 0 if none was. The frame log may
  // no longer hold the first frames, so the position comes from the time.
  function longint first_forwarded(int path, int port, output longint capture);
    tb_logged_t found[$];
    tb_dn_t     fields;
    realtime    aligned;
    capture = -1;
    aligned = aligned_time(up_lane);
    void'(frame_log.rx_after(up_lane, aligned, found));
    foreach (found[index]) begin
      fields = dn_decode(found[index].frame);
      if (fields.fc.code < CMD_GENERIC) continue;
      capture = capture_cycle(found[index].r, path);
      if (capture < 0) continue;
      if (frame_log.tx_code_cycle(port, fields.fc.code, capture) == capture + HUB_LATENCY)
        return longint'((found[index].r - aligned) / (2.0 * T_CORE)) + 1;
    end
    capture = -1;
    return 0;
  endfunction

  // Reads a lane's state until it shows UP. Gives the cycles of the last
  // read that was not UP and of the first that was, and whether CHECK was
  // seen on the way.
  task poll_until_up(int lane, longint timeout, output longint last_down, output longint first_up,
                     output bit saw_check);
    logic [31:0] status;
    bit          ok;
    longint      start;
    start     = core_cycle;
    last_down = -1;
    first_up  = -1;
    saw_check = 0;
    while (core_cycle - start < timeout) begin
      apb.read(lane_reg(lane, num_ports, PORT_STATUS), status, ok);
      if (ok && status[2:0] == 3'(LANE_UP_STATE)) begin
        first_up = apb.sample_cycle;
        return;
      end
      last_down = apb.sample_cycle;
      if (ok && status[2:0] == 3'(LANE_CHECK_STATE)) saw_check = 1;
    end
  endtask

  // Polls every lane's state until all are up; returns 0 on timeout
  task wait_lanes_up(longint timeout, output bit ok);
    longint      waited;
    logic [31:0] status;
    bit          read_ok;
    waited = 0;
    ok     = 0;
    while (waited < timeout) begin
      ok = 1;
      for (int lane = 0; lane <= num_ports && ok; lane++) begin
        apb.read(lane_reg(lane, num_ports, PORT_STATUS), status, read_ok);
        if (!read_ok || status[2:0] != 3'(LANE_UP_STATE)) ok = 0;
      end
      if (ok) return;
      wait_cycles(500);
      waited += 500;
    end
  endtask

  // The averaged phase must match the delay from an rx_clk rising edge to
  // the next clk_core rising edge at the pins within two DDMTD counts
  task check_phase(int lane, real phase_ps);
    realtime r;
    real     actual;
    real     difference;
    r = serdes[lane].last_edge;
    wait_cycles(2);
    actual     = rise_after(r) - r;
    difference = phase_ps - actual;
    if (difference > T_CORE / 2.0) difference -= T_CORE;
    if (difference < -T_CORE / 2.0) difference += T_CORE;
    void'(check(difference < 2.0 * T_CORE / 239.0 && difference > -2.0 * T_CORE / 239.0,
                $sformatf("lane %0d averaged phase %0.0f ps, delay at the pins %0.0f ps", lane,
                          phase_ps, actual)));
  endtask

  // ===========================================================================
  // Lane status from the registers
  // ===========================================================================

  // Capture path of a lane: PATH_FALL or PATH_DIRECT, or PATH_RULE when the
  // status cannot be read
  task read_lane(int lane, output int path, output int state, output real phase_ps,
                 output bit phase_valid);
    logic [31:0] status;
    logic [31:0] phase;
    bit          ok_status;
    bit          ok_phase;
    apb.read(lane_reg(lane, num_ports, PORT_STATUS), status, ok_status);
    apb.read(lane_reg(lane, num_ports, PORT_PHASE), phase, ok_phase);
    void'(check(ok_status && ok_phase, $sformatf("lane %0d status and phase readable", lane)));
    path        = !ok_status ? PATH_RULE : status[STATUS_CAP_FALL] ? PATH_FALL : PATH_DIRECT;
    state       = ok_status ? int'(status[2:0]) : -1;
    phase_ps    = real'(phase[15:0]) / 256.0 * T_CORE / 239.0;
    phase_valid = ok_phase && phase[PHASE_VALID];
  endtask
endclass

// =============================================================================
// Test base class
// =============================================================================

class nsk_tb_test;
  nsk_tb_env env;
  string     name;

  function new(nsk_tb_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  virtual task run();
  endtask

  function int plusarg_int(string key, int default_value);
    int value;
    if ($value$plusargs({key, "=%d"}, value)) return value;
    return default_value;
  endfunction
endclass
