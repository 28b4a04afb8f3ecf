// =============================================================================
// nsk_top_reset_inband.svh : each reset alone under in-band and APB traffic
// =============================================================================

localparam logic [11:0] RESET_CAL_TARGET   = 12'h06C;
localparam logic [31:0] RESET_TARGET_VALUE = 32'h0000_4000;
localparam int          RESET_ST_LINK_DOWN = 3;
localparam int          RESET_ST_PORT_DOWN = 4;

// Upstream request frames as the hub's input register takes them
class nsk_top_request_watch extends nsk_tb_listener;
  int      up_lane;
  longint  bodies;
  realtime last_body;

  // Downstream frames from a cycle on, and the first with a command or time
  longint  quiet_from;
  longint  quiet_frames;
  longint  first_busy;

  function new(int up_lane);
    this.up_lane = up_lane;
    bodies       = 0;
    quiet_from   = -1;
    quiet_frames = 0;
    first_busy   = -1;
  endfunction

  function void watch_quiet(longint from_cycle);
    quiet_from   = from_cycle;
    quiet_frames = 0;
    first_busy   = -1;
  endfunction

  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
    tb_dn_t fields;
    if (lane == up_lane || quiet_from < 0 || cycle < quiet_from) return;
    fields = dn_decode(frame);
    quiet_frames++;
    if (first_busy < 0 && (fields.fc.code != CMD_NONE || int'(fields.kind) == DN_CMDS ||
                           int'(fields.kind) == DN_TIME))
      first_busy = cycle;
  endfunction

  virtual function void rx_frame(int lane, logic [79:0] frame, realtime r);
    tb_dn_t fields;
    if (lane != up_lane) return;
    fields = dn_decode(frame);
    if (int'(fields.kind) == DN_SC_BODY && sc_body_index(fields.payload)) begin
      bodies++;
      last_body = r;
    end
  endfunction
endclass

// One in-band request and the reply it may get
typedef struct {
  int          port;
  logic [31:0] data;
  longint      sent;
  bit          may_lose;
  bit          may_link_down;
  bit          must_port_down;
  bit          checked;
} reset_request_t;

class nsk_top_reset_inband extends nsk_tb_test;

  nsk_top_request_watch watch;
  reset_request_t       records[int];
  bit                   stream_on;
  bit                   stream_paused;
  int                   stream_port;
  logic [31:0]          target_value;
  int                   up_path;
  int                   replies_ok;

  function new(nsk_tb_env environment);
    super.new(environment, "top_reset_inband");
    stream_on   = 0;
    stream_paused = 0;
    stream_port = -1;
    replies_ok  = 0;
  endfunction

  // ===========================================================================
  // In-band traffic
  // ===========================================================================

  function int outstanding();
    int count;
    count = 0;
    foreach (records[id]) if (!records[id].checked && !env.parent.requests[id].done) count++;
    return count;
  endfunction

  // Reads of ID and CAL_TARGET in the hub, and of the endpoint behind the
  // stream port, about one request every 8 cycles
  task stream();
    int             id;
    int             pick;
    int             domain;
    logic [31:0]    addr;
    reset_request_t record;
    while (stream_on) begin
      env.wait_cycles($urandom_range(12, 4));
      if (stream_paused || outstanding() >= 6) continue;
      pick   = $urandom_range(2, 0);
      domain = $urandom_range(env.num_domains - 1, 0);
      record = '{port: 63, data: ID_VALUE, sent: core_cycle, default: 0};
      if (pick == 0) begin
        id = env.parent.send_request(6'd63, 6'd63, 3'(domain), 4'(OP_READ), 32'(REG_ID), '0);
      end else if (pick == 1 || stream_port < 0) begin
        record.data = target_value;
        id = env.parent.send_request(6'd63, 6'd63, 3'(domain), 4'(OP_READ), 32'(RESET_CAL_TARGET), '0);
      end else begin
        addr        = 32'h100 + 32'($urandom_range(255, 0));
        record.port = stream_port;
        record.data = env.endpoints[stream_port].register_value(addr);
        id = env.parent.send_request(6'(stream_port), 6'd63, 3'(stream_port % env.num_domains),
                                     4'(OP_READ), addr, '0);
      end
      if (id >= 0) records[id] = record;
    end
  endtask

  // Every request sent up to a cycle gets its reply checked, or its loss
  // accepted where the reset allows it
  task check_replies(longint sent_before, string phase);
    int          lost;
    int          bad;
    bit          allowed;
    int          status;
    logic [31:0] data;
    lost = 0;
    bad  = 0;
    foreach (records[id]) begin
      if (records[id].checked || records[id].sent >= sent_before) continue;
      records[id].checked = 1;
      if (!env.parent.requests[id].done) begin
        if (records[id].may_lose) lost++;
        else void'(check(0, $sformatf("%s: request %0d to %0d sent at cycle %0d has no reply", phase, id,
                                      records[id].port, records[id].sent)));
        continue;
      end
      status = int'(env.parent.requests[id].reply.status);
      data   = env.parent.requests[id].reply.data;
      if (records[id].must_port_down) begin
        allowed = status == RESET_ST_PORT_DOWN;
      end else begin
        // A request lost at a core reset is ended by the parent itself with
        // LINK_DOWN, because the hub's upstream words are zero during reset
        allowed = (status == ST_OK && data == records[id].data) ||
                  (records[id].may_link_down &&
                   (status == RESET_ST_LINK_DOWN || status == RESET_ST_PORT_DOWN)) ||
                  (records[id].may_lose && status == RESET_ST_LINK_DOWN);
      end
      if (!check(allowed, $sformatf("%s: request %0d to %0d sent at cycle %0d: status %0d data %08h, expected %s%08h",
                                    phase, id, records[id].port, records[id].sent, status, data,
                                    records[id].must_port_down ? "PORT_DOWN, not " : "OK ",
                                    records[id].data)))
        bad++;
      else replies_ok++;
    end
    note($sformatf("%s: replies checked, %0d lost where allowed, %0d wrong, %s", phase, lost, bad, parent_state()));
  endtask

  function string parent_state();
    return $sformatf("parent: %0d credit resets, %0d acks, counting %0d, %0d lost and %0d split replies, %0d queued frames",
                     env.parent.credit_resets, env.parent.acks, env.parent.counting, env.parent.lost_replies,
                     env.parent.split_replies, env.parent.sc_frames.size());
  endfunction

  // Waits for the parent's replies to drain, then checks them
  // The stream is held meanwhile, so that no request is still in flight
  // when the replies are checked
  task drain(string phase);
    int waited;
    bit paused;
    paused        = stream_paused;
    stream_paused = 1;
    waited        = 0;
    while (outstanding() > 0 && waited < 20000) begin
      env.wait_cycles(100);
      waited += 100;
    end
    check_replies(core_cycle, phase);
    stream_paused = paused;
  endtask

  // Lost requests hold their tags at the parent until it gives up on them
  task release_tags();
    int waited;
    env.parent.credit_reset_pending = 1;
    env.wait_cycles(64);
    waited = 0;
    while (!env.parent.counting && waited < 20000) begin
      env.wait_cycles(50);
      waited += 50;
    end
    void'(check(env.parent.counting, "parent credit reset acknowledged"));
  endtask

  function void mark_lost_from(longint from_cycle, int port);
    foreach (records[id]) begin
      if (records[id].checked || env.parent.requests[id].done) continue;
      if (records[id].sent < from_cycle) continue;
      if (port < 0 || records[id].port == port) records[id].may_lose = 1;
    end
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task settle(string event_name);
    bit  ok;
    int  state;
    real phase_ps;
    bit  valid;
    env.wait_forwarding(env.all_ports(), 4, 60000, ok);
    void'(check(ok, $sformatf("forwarding on every port after %s", event_name)));
    env.read_lane(env.up_lane, up_path, state, phase_ps, valid);
    env.forward.capture_path = up_path;
    env.forward.enable();
    env.wait_cycles(200);
    env.forward.expire(env.all_ports());
  endtask

  // Waits until the hub has taken the last frame of a request, and returns
  // the core cycle of that capture
  task wait_request_capture(output longint capture);
    longint  seen;
    int      waited;
    realtime r;
    seen    = watch.bodies;
    waited  = 0;
    capture = -1;
    while (watch.bodies == seen && waited < 4000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (watch.bodies == seen) return;
    r = watch.last_body;
    while (capture < 0) begin
      @(negedge env.bus.clk_core);
      capture = capture_cycle(r, up_path);
    end
  endtask

  // ===========================================================================
  // rst_helper_n alone, released 0 to 7 cycles after a request's last frame
  // ===========================================================================

  task helper_alone();
    logic [31:0] phase_before;
    logic [31:0] rdata;
    bit          slave_error;
    bit          timed_out;
    bit          ok;
    longint      capture;
    longint      crc_before[];
    crc_before = new[env.num_ports];
    foreach (env.endpoints[p]) crc_before[p] = env.endpoints[p].crc_errors;
    env.frame_log.start_cadence();

    for (int offset = 0; offset < 8; offset++) begin
      env.apb.read(lane_reg(env.up_lane, env.num_ports, PORT_PHASE), phase_before, ok);
      void'(check(ok && phase_before[PHASE_VALID], $sformatf("upstream phase %08h before rst_helper_n", phase_before)));
      @(negedge env.bus.clk_helper);
      env.bus.rst_helper_n = 1'b0;
      env.wait_cycles($urandom_range(30, 4));
      wait_request_capture(capture);
      void'(check(capture >= 0, $sformatf("a request reached the hub while rst_helper_n was low (%s)",
                                          parent_state())));
      while (capture >= 0 && core_cycle < capture + offset) @(posedge env.bus.clk_core);
      @(negedge env.bus.clk_helper);
      env.bus.rst_helper_n = 1'b1;
      if (capture < 0) break;

      // APB access in the first core cycle after the release
      @(negedge env.bus.clk_core);
      env.apb.transfer(0, lane_reg(env.up_lane, env.num_ports, PORT_PHASE), '0, 4'h0, rdata,
                       slave_error, timed_out, offset % 2);
      void'(check(!slave_error && !timed_out && rdata == phase_before,
                  $sformatf("upstream phase %08h in the first cycle after rst_helper_n, %08h before",
                            rdata, phase_before)));
      env.wait_cycles(100);
    end

    env.wait_cycles(200);
    env.forward.expire(env.all_ports());
    env.frame_log.cadence_check = 0;
    foreach (env.endpoints[p]) begin
      void'(check(env.endpoints[p].crc_errors == crc_before[p],
                  $sformatf("port %0d: no frame lost at the endpoint across rst_helper_n", p)));
    end
    void'(check(env.frame_log.cadence_errors == 0, "transmit cadence kept across rst_helper_n"));
    drain("rst_helper_n");
    note("rst_helper_n alone done");
  endtask

  // ===========================================================================
  // One downstream lane's lock alone
  // ===========================================================================

  // Requests to the port sent while its lane is out of UP complete with
  // PORT_DOWN, those outstanding at the loss with LINK_DOWN. The endpoint
  // reports an error from the drop until the lane is seen UP, which must not
  // reach the upstream frame before the lane passes frames again.
  task lane_alone(int port);
    int          domain;
    bit          ok;
    bit          saw_check;
    longint      drop_cycle;
    longint      lock_cycle;
    longint      last_down;
    longint      first_up;
    longint      reported;
    logic [31:0] rdata;
    bit          slave_error;
    bit          timed_out;
    domain      = port % env.num_domains;
    stream_port = port;
    env.wait_lanes_up(20000, ok);
    void'(check(ok, "every lane up before the lane lock test"));
    env.wait_cycles(400);
    env.frame_log.start_cadence();

    serdes[port].drop_lock();
    drop_cycle = core_cycle;
    env.endpoints[port].force_error = 8'hFF;
    foreach (records[id]) if (!records[id].checked && records[id].port == port) records[id].may_link_down = 1;
    env.wait_cycles($urandom_range(300, 60));
    serdes[port].restore_lock();

    // APB access in the first core cycle after the lock rises
    while (!serdes[port].locked) @(negedge env.bus.clk_core);
    lock_cycle = core_cycle;
    env.apb.transfer(0, lane_reg(port, env.num_ports, PORT_STATUS), '0, 4'h0, rdata, slave_error,
                     timed_out, 1);
    void'(check(!slave_error && !timed_out && rdata[2:0] <= 3'd1,
                $sformatf("port %0d status %08h in the first cycle after its lock", port, rdata)));

    env.poll_until_up(port, 60000, last_down, first_up, saw_check);
    void'(check(first_up > 0 && saw_check, $sformatf("port %0d back UP through CHECK", port)));
    env.wait_cycles(64);

    // Requests whose frames all reached the hub while the lane was out of UP
    foreach (records[id]) begin
      if (records[id].port != port || records[id].checked) continue;
      if (records[id].sent > drop_cycle + 64 && records[id].sent + 64 < last_down) records[id].must_port_down = 1;
      else if (records[id].sent <= first_up + 64) records[id].may_link_down = 1;
    end

    reported = -1;
    foreach (env.frame_log.tx_log[env.up_lane][index]) begin
      tb_up_t fields;
      fields = up_decode(env.frame_log.tx_log[env.up_lane][index].frame);
      if (reported < 0 && env.frame_log.tx_log[env.up_lane][index].cycle > drop_cycle + 8 &&
          fields.error[domain])
        reported = env.frame_log.tx_log[env.up_lane][index].cycle;
    end
    void'(check(first_up > 0 && reported >= last_down - 2 && reported <= first_up + 7,
                $sformatf("port %0d: error first sent up at cycle %0d, lane seen down at %0d and UP at %0d",
                          port, reported, last_down, first_up)));
    env.endpoints[port].force_error = 8'h00;

    env.wait_cycles(100);
    env.forward.expire(env.all_ports());
    env.frame_log.cadence_check = 0;
    void'(check(env.frame_log.cadence_errors == 0, "transmit cadence kept across the lane's lock"));
    drain($sformatf("lock of port %0d", port));
    stream_port = -1;
    note($sformatf("lock of port %0d alone done, lock rose at cycle %0d", port, lock_cycle));
  endtask

  // ===========================================================================
  // Upstream lane's lock alone
  // ===========================================================================

  // Requests whose frames meet the lock sequence may be lost, and those sent
  // after the lane is UP must be answered. The first frame after the
  // sequence is passed on.
  task upstream_alone();
    int          state;
    real         phase_ps;
    bit          valid;
    bit          saw_check;
    longint      drop_cycle;
    longint      tagged_before;
    longint      last_down;
    longint      first_up;
    longint      capture;
    logic [31:0] rdata;
    bit          slave_error;
    bit          timed_out;
    env.forward.enabled = 0;
    env.frame_log.start_cadence();
    drop_cycle = core_cycle;
    serdes[env.up_lane].drop_lock();
    env.wait_cycles(24);
    tagged_before = env.activity.tx_tagged[0];
    env.wait_cycles($urandom_range(100, 20));
    void'(check(env.activity.tx_tagged[0] == tagged_before,
                "no upstream frame forwarded while the upstream lane is down"));
    serdes[env.up_lane].restore_lock();

    while (!serdes[env.up_lane].locked) @(negedge env.bus.clk_core);
    env.apb.transfer(0, lane_reg(env.up_lane, env.num_ports, PORT_STATUS), '0, 4'h0, rdata,
                     slave_error, timed_out, 1);
    void'(check(!slave_error && !timed_out && rdata[2:0] <= 3'd1,
                $sformatf("upstream status %08h in the first cycle after its lock", rdata)));

    env.poll_until_up(env.up_lane, 60000, last_down, first_up, saw_check);
    void'(check(first_up > 0 && saw_check, "upstream lane back UP through CHECK"));
    env.wait_cycles(64);
    env.frame_log.cadence_check = 0;
    void'(check(env.frame_log.cadence_errors == 0, "transmit cadence kept across the upstream lock"));

    env.read_lane(env.up_lane, up_path, state, phase_ps, valid);
    void'(env.first_forwarded(up_path, 0, capture));
    void'(check(capture >= last_down - 4 && capture <= first_up + 4,
                $sformatf("first frame after the upstream relock captured at %0d, lane seen down at %0d and UP at %0d",
                          capture, last_down, first_up)));

    // Requests sent well after the lane is UP must all be answered. The
    // parent then gives up the lost ones, as its own timer would.
    env.wait_cycles(1000);
    stream_paused = 1;
    mark_lost_from(drop_cycle - 64, -1);
    foreach (records[id]) if (records[id].sent > first_up + 64) records[id].may_lose = 0;
    env.wait_cycles(3000);
    check_replies(core_cycle, "upstream lock");
    release_tags();
    stream_paused = 0;
    env.forward.capture_path = up_path;
    env.forward.enable();
    env.wait_cycles(2000);
    drain("after the upstream lock");
    note("upstream lock alone done");
  endtask

  // ===========================================================================
  // rst_core_n alone
  // ===========================================================================

  // Registers return to their reset values, so CAL_TARGET reads 0x4000 in
  // band after the upstream lane is back. Until then every port carries
  // frames on the hub's own phase with no command in any position.
  task core_alone();
    int          cycles;
    logic [31:0] rdata;
    bit          slave_error;
    bit          timed_out;
    bit          saw_check;
    longint      release_cycle;
    longint      last_down;
    longint      first_up;
    env.forward.enabled = 0;
    env.forward.flush();
    env.frame_log.cadence_check = 0;
    cycles = $urandom_range(30, 4);
    stream_paused = 1;

    @(negedge env.bus.clk_core);
    env.bus.rst_core_n = 1'b0;
    env.apb.idle();
    mark_lost_from(0, -1);
    repeat (cycles) @(negedge env.bus.clk_core);
    target_value       = RESET_TARGET_VALUE;
    env.bus.rst_core_n = 1'b1;
    release_cycle      = core_cycle;
    watch.watch_quiet(release_cycle);

    // APB access phase in the first cycle after the release
    env.apb.transfer(0, REG_ID, '0, 4'h0, rdata, slave_error, timed_out, 1);
    void'(check(!slave_error && !timed_out && rdata == ID_VALUE,
                $sformatf("ID read with its access phase in the first cycle after rst_core_n: %08h", rdata)));

    env.poll_until_up(env.up_lane, 80000, last_down, first_up, saw_check);
    void'(check(first_up > 0, "upstream lane UP after rst_core_n"));

    // Frames sent between the release and the upstream lane turning UP
    void'(check(watch.quiet_frames > 0 && (watch.first_busy < 0 || watch.first_busy > last_down),
                $sformatf("%0d frames after rst_core_n, first with a command or time at cycle %0d, upstream lane seen down at %0d",
                          watch.quiet_frames, watch.first_busy, last_down)));
    watch.quiet_from = -1;

    // Requests in flight were lost, and the parent gives them up
    settle("rst_core_n");
    check_replies(core_cycle, "rst_core_n");
    release_tags();
    stream_paused = 0;
    env.wait_cycles(2000);
    drain("after rst_core_n");
    note($sformatf("rst_core_n alone (%0d cycles) done", cycles));
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  virtual task run();
    bit ok;
    int state;
    real phase_ps;
    bit valid;
    watch = new(env.up_lane);
    monitor.add(watch);
    env.parent.tag_frames = 1;
    env.start();
    env.wait_lanes_up(60000, ok);
    if (!check(ok, "every lane up after reset")) return;
    settle("reset");

    target_value = 32'h00A5_1234;
    env.apb.write(RESET_CAL_TARGET, target_value, ok);
    void'(check(ok, "CAL_TARGET written"));
    stream_on = 1;
    fork
      stream();
    join_none
    env.wait_cycles(1000);

    helper_alone();
    lane_alone($urandom_range(env.num_ports - 1, 0));
    upstream_alone();
    settle("the upstream relock");
    core_alone();

    stream_on = 0;
    env.wait_cycles(100);
    drain("end");
    void'(check(replies_ok > 0, $sformatf("%0d in-band replies checked correct", replies_ok)));
    env.forward.expire(env.all_ports());
    env.forward.report("reset_inband");
    note($sformatf("%s: %0d requests sent, %0d replies at the parent", name, env.parent.next_request,
                   env.parent.replies));
  endtask
endclass
