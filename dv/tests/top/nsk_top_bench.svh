// =============================================================================
// nsk_top_bench.svh : reference model and scoreboard on the harness
// =============================================================================

// ===========================================================================
// Register map used by the top-level tests
// ===========================================================================

localparam logic [11:0] TOP_IRQ_STATUS    = 12'h008;
localparam logic [11:0] TOP_FC_CTRL       = 12'h014;
localparam logic [11:0] TOP_TIME_CTRL     = 12'h020;
localparam logic [11:0] TOP_TQ_FIRE_LO    = 12'h040;
localparam logic [11:0] TOP_TQ_FIRE_HI    = 12'h044;
localparam logic [11:0] TOP_TQ_CMD        = 12'h048;
localparam logic [11:0] TOP_TQ_REJECTS    = 12'h050;
localparam logic [11:0] TOP_TQ_LATES      = 12'h054;
localparam logic [11:0] TOP_TQ_FIRED      = 12'h058;
localparam logic [11:0] TOP_CAL_CTRL      = 12'h064;
localparam logic [11:0] TOP_CAL_STATUS    = 12'h068;
localparam logic [11:0] TOP_EQ_PORT       = 12'h080;
localparam logic [11:0] TOP_EQ_FRAME_LO   = 12'h084;
localparam logic [11:0] TOP_EQ_FRAME_HI   = 12'h088;
localparam logic [11:0] TOP_EQ_SETTING    = 12'h08C;
localparam logic [11:0] TOP_UP_CMD_DROPS  = 12'h0B0;

localparam int TOP_PORT_CTRL   = 'h00;
localparam int TOP_PORT_EQ     = 'h14;
localparam int TOP_DOM_CTRL    = 'h00;
localparam int TOP_DOM_WAITS   = 'h10;

localparam int TOP_ST_PORT_DOWN    = 4;
localparam int TOP_ST_ADDR_ERROR   = 6;

localparam int TOP_IRQ_TQ_LATE     = 1;
localparam int TOP_IRQ_PHASE_MOVED = 3;
localparam int TOP_IRQ_EQ_CANCEL   = 6;
localparam int TOP_IRQ_CAL_DONE    = 8;
localparam int TOP_IRQ_CAL_ERROR   = 9;

// Word 1 of a frame as seen at a lane input, resolved to a capture cycle later
typedef struct {
  int      lane;
  realtime r;
  tb_dn_t  down;
  tb_up_t  up;
} top_seen_t;

// ===========================================================================
// Bench: feeds the reference model from the pins and checks the hub
// ===========================================================================

class nsk_top_bench extends nsk_tb_listener;

  nsk_tb_env                      env;
  nsk_ref_pkg::nsk_ref_hub        hub;
  nsk_ref_pkg::nsk_ref_scoreboard sb;
  nsk_ref_pkg::nsk_ref_time       pin_time;
  nsk_ref_pkg::nsk_ref_figure     latency;
  nsk_ref_pkg::nsk_ref_sc         sc;

  // Reply head at the upstream pins, waiting for its body
  bit             reply_head_valid;
  logic [21:0]    reply_head;

  // Capture path per lane (PATH_RULE until read from the registers)
  int             capture_path[];

  // Frame stream of the hub, by base cycle of a depth-0 port
  bit             running;
  longint         next_base;
  longint         first_base;
  longint         move_base;
  longint         phase_moves;
  top_seen_t      up_pending[$];
  tb_dn_t         up_by_capture[longint];
  longint         up_frames;
  longint         up_missing;
  longint         up_requests;

  // Set by a test while the upstream lane goes through its lock sequence,
  // whose frames the hub does not take
  bit             hold_upstream;

  // Cleared by tests that reload the counter or change a delay on purpose
  bit             check_endpoint_time;
  bit             expect_commands;
  bit             pin_time_on;

  // Endpoint status, word 1 captured in cycle c
  top_seen_t      status_pending[$];
  realtime        last_word1[];
  longint         status_frames[];
  int             lane_state[];
  bit             lane_phase_valid[];
  nsk_ref_pkg::ref_eq_t time_eq[];
  int             time_loads[];
  bit             check_upstream;

  // Lanes leaving UP, told to the model. A lock that falls takes the lane
  // down at once. LOSS_BAD frames in a row missing at the pins take it out
  // of UP at the frame end of the last one. The lane counts as UP again
  // only once a test has read it UP.
  int             loss_bad;
  longint         last_status[];
  longint         left_up[];
  bit             told_down[];
  bit             was_locked[];
  int             seen_state[];
  int             lanes_left;

  // Reaction probes, -1 until seen after arming
  longint         armed_at;
  longint         first_almost_full[];
  longint         first_upstream_flag[];
  longint         first_throttle_on[];

  // Frames at the pins with an upstream code beside a throttle-on, with
  // commands in more than one position, and in all three
  longint         beside_throttle;
  longint         multi_position;
  longint         three_positions;

  // Capture cycles of upstream frames by position-0 code, for latency. A
  // code seen twice within 128 cycles is left out of the figure.
  longint         capture_of_code[int];
  bit             code_ambiguous[int];

  function new(nsk_tb_env environment);
    env            = environment;
    hub            = new(env.num_ports, env.num_domains);
    sb             = new(hub, "scoreboard");
    pin_time       = new(env.num_ports, 1.0, "pin_time");
    latency        = new("hub_latency", "cycles");
    sc             = new(env.num_domains, "replies");
    reply_head_valid = 0;
    capture_path   = new[env.num_ports + 1];
    foreach (capture_path[lane]) capture_path[lane] = PATH_RULE;
    first_almost_full   = new[env.num_ports];
    first_upstream_flag = new[8];
    first_throttle_on   = new[env.num_ports];
    last_word1          = new[env.num_ports];
    status_frames       = new[env.num_ports];
    lane_state          = new[env.num_ports + 1];
    lane_phase_valid    = new[env.num_ports + 1];
    time_eq             = new[env.num_ports];
    time_loads          = new[env.num_ports];
    last_status         = new[env.num_ports];
    left_up             = new[env.num_ports];
    told_down           = new[env.num_ports];
    was_locked          = new[env.num_ports];
    seen_state          = new[env.num_ports];
    foreach (left_up[p]) begin
      last_status[p] = -1;
      left_up[p]     = -1;
    end
    loss_bad       = 4;
    lanes_left     = 0;
    running        = 0;
    beside_throttle = 0;
    multi_position  = 0;
    three_positions = 0;
    next_base      = -1;
    first_base     = -1;
    move_base      = -1;
    phase_moves    = 0;
    up_frames      = 0;
    up_missing     = 0;
    up_requests    = 0;
    check_upstream = 0;
    hold_upstream  = 0;
    sb.check_fine  = 1;
    check_endpoint_time = 1;
    expect_commands     = 1;
    pin_time_on         = 1;
    arm_reaction();
  endfunction

  task start();
    monitor.add(this);
    running = 1;
    fork
      step_forever();
    join_none
  endtask

  // ===========================================================================
  // Pin callbacks
  // ===========================================================================

  virtual function void rx_frame(int lane, logic [79:0] frame, realtime r);
    top_seen_t seen;
    if (!running) return;
    seen.lane = lane;
    seen.r    = r;
    if (lane == env.up_lane) begin
      if (hold_upstream) return;
      seen.down = dn_decode(frame);
      up_pending.push_back(seen);
    end else begin
      seen.up = up_decode(frame);
      seen.r  = $realtime;
      last_word1[lane] = $realtime;
      status_frames[lane]++;
      status_pending.push_back(seen);
    end
  endfunction

  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
    tb_dn_t                       fields;
    tb_up_t                       status;
    tb_cmd_t                      command;
    nsk_ref_pkg::ref_dn_obs_t     obs;
    int                           positions;
    if (!running || first_base < 0 || cycle < first_base) return;

    if (lane == env.up_lane) begin
      status = up_decode(frame);
      if (check_upstream) sb.observe_up(cycle, status.almost_full, status.error);
      for (int d = 0; d < env.num_domains; d++) begin
        if (status.almost_full[d] && first_upstream_flag[d] < 0) first_upstream_flag[d] = cycle;
      end
      upstream_reply(status, cycle);
      return;
    end

    fields      = dn_decode(frame);
    obs.port    = lane;
    obs.cycle   = cycle;
    obs.fine    = int'(tx_fine_seen[lane]);
    obs.crc_ok  = 1;
    obs.kind    = int'(fields.kind);
    obs.payload = longint'(fields.payload);
    for (int i = 0; i < 3; i++) begin
      command          = dn_command(fields, i);
      obs.cmds[i].code = command.code;
      obs.cmds[i].mask = command.mask;
    end
    sb.observe_dn(obs);

    // Probes and figures. The delay of the matched frame is taken from the
    // model, the capture cycle from the upstream pins.
    if (obs.cmds[2].code == CMD_THROTTLE_ON && first_throttle_on[lane] < 0) first_throttle_on[lane] = cycle;
    if (obs.cmds[2].code == CMD_THROTTLE_ON && obs.cmds[0].code >= CMD_GENERIC) beside_throttle++;
    positions = 0;
    for (int i = 0; i < 3; i++) if (obs.cmds[i].code != CMD_NONE) positions++;
    if (positions > 1) multi_position++;
    if (positions == 3) three_positions++;
    if (obs.cmds[0].code >= CMD_GENERIC && capture_of_code.exists(int'(obs.cmds[0].code)) &&
        !code_ambiguous[int'(obs.cmds[0].code)] && sb.matched_pos0) begin
      latency.add(real'(cycle - capture_of_code[int'(obs.cmds[0].code)] - sb.matched_delay));
    end
    if (obs.kind == DN_TIME && pin_time_on) begin
      // A new constant after an equalization change or a counter load
      if (hub.eq[lane] != time_eq[lane] || hub.loads != time_loads[lane]) begin
        pin_time.restart(lane);
        time_eq[lane]    = hub.eq[lane];
        time_loads[lane] = hub.loads;
      end
      pin_time.sample(lane, rise_time[cycle%RING] + tx_fiber[lane].delay,
                      time_count(fields.payload));
    end
  endfunction

  // Replies at the upstream pins. Other kinds may stand between head and body.
  function void upstream_reply(tb_up_t status, longint cycle);
    int          tag;
    int          generation;
    int          seq_number;
    int          reply_status;
    logic [31:0] data;
    if (int'(status.kind) == UP_REPLY_HEAD) begin
      reply_head       = status.payload;
      reply_head_valid = 1;
    end else if (is_reply_body(status.kind) && reply_head_valid) begin
      nsk_ref_pkg::nsk_ref_sc::head_fields(reply_head, tag, generation, seq_number, reply_status, data);
      sc.observe_reply(tag, generation, reply_status,
                       nsk_ref_pkg::nsk_ref_sc::body_data(data, status.kind, status.payload), cycle / 2);
      reply_head_valid = 0;
    end
  endfunction

  // ===========================================================================
  // Per-cycle work at the falling edge, when this cycle's edge is known
  // ===========================================================================

  task step_forever();
    forever begin
      @(negedge env.bus.clk_core);
      step();
    end
  endtask

  function void step();
    longint    capture;
    top_seen_t seen;
    nsk_ref_pkg::ref_status_t status;

    // Upstream frames taken by the hub
    while (up_pending.size() > 0) begin
      capture = capture_cycle(up_pending[0].r, capture_path[env.up_lane]);
      if (capture < 0) break;
      seen = up_pending.pop_front();
      up_by_capture[capture] = seen.down;
      up_frames++;
      if (int'(seen.down.kind) == DN_SC_HEAD) begin
        up_requests++;
        sc.request_arrived(int'(seen.down.payload[19:16]), int'(seen.down.payload[15:14]), capture / 2);
      end
      if (seen.down.fc.code >= CMD_GENERIC) begin
        code_ambiguous[int'(seen.down.fc.code)] = capture_of_code.exists(int'(seen.down.fc.code)) &&
            capture - capture_of_code[int'(seen.down.fc.code)] < 128;
        capture_of_code[int'(seen.down.fc.code)] = capture;
      end
      if (next_base < 0) begin
        next_base  = capture + HUB_LATENCY;
        first_base = next_base;
      end else if ((capture + HUB_LATENCY - (move_base >= 0 ? move_base : next_base)) % 2 != 0) begin
        move_base = capture + HUB_LATENCY;
        phase_moves++;
      end
    end

    // Endpoint status words
    while (status_pending.size() > 0) begin
      capture = capture_cycle(status_pending[0].r, capture_path[status_pending[0].lane]);
      if (capture < 0) break;
      seen               = status_pending.pop_front();

      // A lane that is not up takes no frame, as its status register says.
      // Frames captured before the lane left UP still count.
      if (lane_state[seen.lane] != LANE_UP_STATE && !(left_up[seen.lane] >= 0 && capture < left_up[seen.lane]))
        continue;
      last_status[seen.lane] = capture;
      told_down[seen.lane]   = 0;
      status.crc_ok      = 1;
      status.almost_full = seen.up.almost_full;
      status.error       = seen.up.error;
      status.throttled   = seen.up.throttled;
      status.fill        = int'(seen.up.fill);
      status.fill_domain = int'(seen.up.fill_dom);
      hub.status(seen.lane, capture, status);
      if ((seen.up.almost_full & hub.effective_mask(seen.lane)) != '0 &&
          first_almost_full[seen.lane] < 0 && capture >= armed_at) begin
        first_almost_full[seen.lane] = capture;
      end
    end

    watch_lanes();

    // Selector decisions of the frames whose selector cycle has come. The
    // frame just before a phase move is left out, since whether the hub
    // shortens or drops it is not specified.
    while (next_base >= 0 && next_base - nsk_ref_pkg::SEL_TO_WORD0 <= core_cycle) begin
      if (move_base >= 0 && next_base > move_base - 2) begin
        next_base = move_base;
        move_base = -1;
        continue;
      end
      select(next_base);
      next_base += 2;
    end
  endfunction

  // Lanes that left UP since the last cycle
  function void watch_lanes();
    for (int p = 0; p < env.num_ports; p++) begin
      if (was_locked[p] && !serdes[p].locked && !told_down[p]) lane_left(p, core_cycle, 0);
      was_locked[p] = serdes[p].locked;
      if (lane_state[p] == LANE_UP_STATE && seen_state[p] != LANE_UP_STATE) last_status[p] = -1;
      seen_state[p] = lane_state[p];
      if (lane_state[p] != LANE_UP_STATE || last_status[p] < 0) continue;
      if (core_cycle >= last_status[p] + 2 * loss_bad + 1) lane_left(p, last_status[p] + 2 * loss_bad + 1, 1);
    end
  endfunction

  function void lane_left(int port, longint c, int state);
    lane_state[port] = state;
    seen_state[port] = state;
    left_up[port]    = c;
    told_down[port]  = 1;
    lanes_left++;
    hub.lane_down(port, c);
    $display("[%0d] bench: port %0d lane out of UP from cycle %0d (%s)", core_cycle, port, c,
             state == 0 ? "lock low" : "failed frames");
  endfunction

  function void select(longint base);
    nsk_ref_pkg::ref_up_frame_t up;
    bit                         loose[3];
    tb_cmd_t                    command;
    longint                     capture;
    capture    = base - HUB_LATENCY;
    up         = '{c0: capture, crc_ok: 0, cmds: '0, kind: 0, payload: 0};
    if (up_by_capture.exists(capture)) begin
      up.crc_ok  = 1;
      up.kind    = int'(up_by_capture[capture].kind);
      up.payload = longint'(up_by_capture[capture].payload);
      for (int i = 0; i < 3; i++) begin
        command          = dn_command(up_by_capture[capture], i);
        up.cmds[i].code  = command.code;
        up.cmds[i].mask  = command.mask;
      end
      up_by_capture.delete(capture);
    end else if (serdes[env.up_lane].locked && !hold_upstream) begin
      up_missing++;
    end
    void'(hub.frame(base, up.crc_ok, up, loose));
  endfunction

  // ===========================================================================
  // Helpers for the tests
  // ===========================================================================

  function void arm_reaction();
    armed_at = core_cycle;
    foreach (first_almost_full[p]) first_almost_full[p] = -1;
    foreach (first_upstream_flag[d]) first_upstream_flag[d] = -1;
    foreach (first_throttle_on[p]) first_throttle_on[p] = -1;
  endfunction

  // Waits until the upstream lane shows up in its status register
  task wait_upstream_up(longint timeout, output bit ok);
    int     path;
    int     state;
    real    phase_ps;
    bit     valid;
    longint waited;
    ok     = 0;
    waited = 0;
    while (!ok && waited < timeout) begin
      env.wait_cycles(16);
      waited += 16;
      env.read_lane(env.up_lane, path, state, phase_ps, valid);
      ok = state == LANE_UP_STATE;
    end
    capture_path[env.up_lane] = path;
    lane_state[env.up_lane]   = state;
  endtask

  // Capture paths and states from the lane status registers
  task read_paths();
    int  path;
    int  state;
    real phase_ps;
    bit  valid;
    for (int lane = 0; lane <= env.num_ports; lane++) begin
      env.read_lane(lane, path, state, phase_ps, valid);
      capture_path[lane]     = path;
      lane_state[lane]       = state;
      lane_phase_valid[lane] = valid;
    end
  endtask

  function bit all_lanes_up();
    foreach (lane_state[lane]) if (lane_state[lane] != LANE_UP_STATE) return 0;
    return 1;
  endfunction

  // Lane, state, capture path (d direct, f falling) and phase valid
  function string lane_summary();
    string text;
    text = "";
    for (int lane = 0; lane <= env.num_ports; lane++) begin
      text = {text, $sformatf(" %0d:%0d/%s/%0d", lane, lane_state[lane],
                              capture_path[lane] == PATH_FALL ? "f" : "d", lane_phase_valid[lane])};
    end
    return text;
  endfunction

  // Each endpoint's time must be master time plus its own constant
  function void endpoint_time(string title);
    nsk_ref_pkg::nsk_ref_time reconstructed;
    int                       messages;
    reconstructed = new(env.num_ports, 1.0, "endpoint_time");
    messages      = 0;
    foreach (env.endpoints[p]) begin
      foreach (env.endpoints[p].time_messages[i]) begin
        if (i >= env.endpoints[p].time_arrivals.size()) break;
        reconstructed.sample(p, env.endpoints[p].time_arrivals[i], env.endpoints[p].time_messages[i]);
        messages++;
      end
    end
    void'(check(messages > 0, $sformatf("%s: time messages reached the endpoints", title)));
    void'(check(reconstructed.errors == 0, $sformatf("%s: %0d endpoint time messages off their constant",
                                                     title, reconstructed.errors)));
  endfunction

  // Scoreboard result as one check per invariant
  function void final_check(string title);
    int errors;
    if (check_endpoint_time) endpoint_time(title);
    errors = sb.final_check(core_cycle - 64);
    errors += sc.final_check();
    void'(check(errors == 0, $sformatf("%s: %0d scoreboard errors", title, errors)));
    if (expect_commands) begin
      void'(check(sb.commands_checked > 0, $sformatf("%s: commands reached the pins", title)));
    end
    void'(check(pin_time.errors == 0, $sformatf("%s: %0d time messages off their port's constant",
                                                title, pin_time.errors)));
    if (latency.count() > 0) latency.report();
    $display("%s: %0d upstream frames, %0d missing, %0d request heads, %0d phase moves", title, up_frames,
             up_missing, up_requests, phase_moves);
    for (int p = 0; p < env.num_ports; p++) begin
      if (status_frames[p] == 0) $display("%s: no status frame from port %0d reached the monitor", title, p);
    end
  endfunction

endclass
