// =============================================================================
// nsk_top_reset_first.svh : first access and frame after each reset
// =============================================================================

// One in-band read and the reply it must get
typedef struct {
  int          port;
  logic [31:0] data;
  longint      sent;
  bit          may_fail;
  bit          checked;
} first_request_t;

class nsk_top_reset_first extends nsk_tb_test;

  first_request_t records[int];
  bit             stream_on;
  bit             stream_paused;
  int             stream_port;
  int             up_path;
  int             replies_ok;

  // Reset lengths. Zero keeps the random lengths of 4 to 40 core cycles for
  // rst_helper_n, 60 to 300 cycles of low lock and 12 to 30 cycles for
  // rst_core_n. A short lock is low for the fewest rx_clk cycles the SerDes
  // model gives (a lock delay of one).
  int             helper_cycles;
  int             core_cycles;
  bit             short_lock;

  function new(nsk_tb_env environment, string test_name = "top_reset_first");
    super.new(environment, test_name);
    stream_on     = 0;
    stream_paused = 0;
    stream_port   = 0;
    replies_ok    = 0;
    helper_cycles = 0;
    core_cycles   = 0;
    short_lock    = 0;
  endfunction

  // ===========================================================================
  // Slow control
  // ===========================================================================

  // Read of the hub's ID (port -1) or of an endpoint register behind a port
  function int request(int port);
    int             id;
    logic [31:0]    addr;
    first_request_t record;
    record = '{port: port, data: ID_VALUE, sent: core_cycle, default: 0};
    if (port < 0) begin
      id = env.parent.send_request(6'd63, 6'd63, 3'($urandom_range(env.num_domains - 1, 0)),
                                   4'(OP_READ), 32'(REG_ID), '0);
    end else begin
      addr        = 32'h100 + 32'($urandom_range(255, 0));
      record.data = env.endpoints[port].register_value(addr);
      id = env.parent.send_request(6'(port), 6'd63, 3'(port % env.num_domains), 4'(OP_READ), addr, '0);
    end
    if (id >= 0) records[id] = record;
    return id;
  endfunction

  function int outstanding();
    int count;
    count = 0;
    foreach (records[id]) if (!records[id].may_fail && !env.parent.requests[id].done) count++;
    return count;
  endfunction

  task stream();
    while (stream_on) begin
      env.wait_cycles($urandom_range(16, 6));
      if (stream_paused || outstanding() >= 6) continue;
      void'(request($urandom_range(1, 0) != 0 ? -1 : stream_port));
    end
  endtask

  function string reply_text(int id);
    return $sformatf("status %0d data %08h%s", env.parent.requests[id].reply.status,
                     env.parent.requests[id].reply.data,
                     env.parent.requests[id].ended_here ? " (ended by the parent)" : "");
  endfunction

  // Waits for one request's final reply and checks it
  task expect_reply(int id, int status, string what);
    int waited;
    if (!check(id >= 0, $sformatf("%s: the parent had a free tag", what))) return;
    waited = 0;
    while (!env.parent.requests[id].done && waited < 20000) begin
      env.wait_cycles(10);
      waited += 10;
    end
    records[id].checked = 1;
    if (!check(env.parent.requests[id].done, $sformatf("%s: request %0d has no reply", what, id))) return;
    void'(check(int'(env.parent.requests[id].reply.status) == status &&
                (status != ST_OK || env.parent.requests[id].reply.data == records[id].data),
                $sformatf("%s: request %0d %s, expected status %0d data %08h", what, id, reply_text(id),
                          status, records[id].data)));
    if (status == ST_OK) replies_ok++;
    note($sformatf("%s: request %0d sent at cycle %0d, %s", what, id, records[id].sent, reply_text(id)));
  endtask

  // Background requests must all be answered with their data, except those
  // a reset was allowed to lose
  task drain(string phase);
    int waited;
    int lost;
    stream_paused = 1;
    waited        = 0;
    while (outstanding() > 0 && waited < 20000) begin
      env.wait_cycles(100);
      waited += 100;
    end
    lost = 0;
    foreach (records[id]) begin
      if (records[id].checked) continue;
      records[id].checked = 1;
      if (records[id].may_fail) begin
        lost++;
        continue;
      end
      if (!check(env.parent.requests[id].done,
                 $sformatf("%s: request %0d to %0d sent at cycle %0d has no reply", phase, id,
                           records[id].port, records[id].sent)))
        continue;
      if (check(int'(env.parent.requests[id].reply.status) == ST_OK &&
                env.parent.requests[id].reply.data == records[id].data,
                $sformatf("%s: request %0d to %0d sent at cycle %0d: %s, expected data %08h", phase, id,
                          records[id].port, records[id].sent, reply_text(id), records[id].data)))
        replies_ok++;
    end
    note($sformatf("%s: background replies checked, %0d allowed to fail", phase, lost));
    stream_paused = 0;
  endtask

  function void allow_failure(longint from_cycle, longint to_cycle);
    foreach (records[id]) begin
      if (!records[id].checked && records[id].sent >= from_cycle && records[id].sent < to_cycle)
        records[id].may_fail = 1;
    end
  endfunction

  // Lost requests hold their tags at the parent until a credit reset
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

  // The request is sent first when the event comes, so the parent's queue
  // must be empty by then
  task empty_queue();
    stream_paused = 1;
    while (env.parent.sc_frames.size() > 0) env.wait_cycles(1);
  endtask

  // Sends a hub read and returns once the head's word 1 has reached the
  // upstream input register, so that the rest of the request is captured
  // in the next cycles
  task request_arriving(output int id);
    tb_logged_t found[$];
    realtime    sent_time;
    empty_queue();
    sent_time = $realtime;
    id        = request(-1);
    if (id < 0) return;
    for (int waited = 0; waited < 400; waited++) begin
      @(negedge env.bus.clk_core);
      void'(env.frame_log.rx_after(env.up_lane, sent_time, found));
      foreach (found[index]) if (int'(dn_decode(found[index].frame).kind) == DN_SC_HEAD) return;
    end
    void'(check(0, "request head seen at the upstream input"));
  endtask

  // Lock low for the fewest rx_clk cycles: the lock request is restored as
  // soon as the output falls, and the SerDes raises it after one more cycle
  task short_relock(int lane);
    serdes[lane].lock_delay_min = 1;
    serdes[lane].lock_delay_max = 1;
    serdes[lane].drop_lock();
    while (serdes[lane].locked) @(negedge env.bus.clk_core);
    serdes[lane].restore_lock();
    while (!serdes[lane].locked) @(negedge env.bus.clk_core);
    serdes[lane].lock_delay_min = 4;
    serdes[lane].lock_delay_max = 40;
  endtask

  function void check_sent(int id, longint frame, string what);
    if (id < 0) return;
    void'(check(env.parent.requests[id].sent && env.parent.requests[id].sent_frame - frame <= 2,
                $sformatf("%s: request head left the parent %0d frames after the event", what,
                          env.parent.requests[id].sent_frame - frame)));
    note($sformatf("%s: request head left the parent %0d frames after the event", what,
                   env.parent.requests[id].sent_frame - frame));
  endfunction

  // ===========================================================================
  // Fast control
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
    env.wait_cycles(300);
    env.forward.expire(env.all_ports());
  endtask

  // The first upstream frame taken after a cycle must leave on every port
  // 16 cycles after its capture
  task first_frame(longint from_cycle, realtime from_time, string what);
    tb_logged_t found[$];
    tb_dn_t     fields;
    longint     capture;
    longint     sent;
    env.wait_cycles(2 * HUB_LATENCY + 8);
    void'(env.frame_log.rx_after(env.up_lane, from_time - 2.0 * T_CORE, found));
    capture = -1;
    foreach (found[index]) begin
      fields  = dn_decode(found[index].frame);
      capture = capture_cycle(found[index].r, up_path);
      if (capture > from_cycle && fields.fc.code >= CMD_GENERIC) break;
      capture = -1;
    end
    if (!check(capture >= 0 && capture <= from_cycle + 2,
               $sformatf("%s: first upstream frame captured at %0d, event at %0d", what, capture, from_cycle)))
      return;
    for (int p = 0; p < env.num_ports; p++) begin
      sent = env.frame_log.tx_code_cycle(p, fields.fc.code, capture);
      void'(check(sent == capture + HUB_LATENCY,
                  $sformatf("%s: port %0d sent code %02h at %0d, captured at %0d", what, p, fields.fc.code,
                            sent, capture)));
    end
    note($sformatf("%s: first frame captured %0d cycles after the event, code %02h", what,
                   capture - from_cycle, fields.fc.code));
  endtask

  // The first frame forwarded after a relock must follow the lock sequence
  // and leave on every port 16 cycles after its capture
  task first_forwarded(realtime from_time, longint last_down, longint first_up, string what);
    tb_logged_t found[$];
    tb_dn_t     fields;
    longint     capture;
    longint     sent;
    void'(env.frame_log.rx_after(env.up_lane, from_time, found));
    capture = -1;
    foreach (found[index]) begin
      fields  = dn_decode(found[index].frame);
      capture = capture_cycle(found[index].r, up_path);
      if (fields.fc.code >= CMD_GENERIC && capture >= 0 &&
          env.frame_log.tx_code_cycle(0, fields.fc.code, capture) == capture + HUB_LATENCY)
        break;
      capture = -1;
    end
    if (!check(capture >= last_down - 4 && capture <= first_up + 4,
               $sformatf("%s: first frame forwarded captured at %0d, lane seen down at %0d and UP at %0d",
                         what, capture, last_down, first_up)))
      return;
    for (int p = 1; p < env.num_ports; p++) begin
      sent = env.frame_log.tx_code_cycle(p, fields.fc.code, capture);
      void'(check(sent == capture + HUB_LATENCY,
                  $sformatf("%s: port %0d sent code %02h at %0d, captured at %0d", what, p, fields.fc.code,
                            sent, capture)));
    end
    note($sformatf("%s: first frame forwarded captured at %0d, lane seen down at %0d and UP at %0d", what,
                   capture, last_down, first_up));
  endtask

  // ===========================================================================
  // rst_helper_n alone
  // ===========================================================================

  task helper_case();
    logic [31:0] phase_before;
    logic [31:0] rdata;
    bit          slave_error;
    bit          timed_out;
    bit          ok;
    longint      release_cycle;
    realtime     release_time;
    longint      frame;
    int          hub_id;
    int          port_id;
    longint      crc_before[];
    crc_before = new[env.num_ports];
    foreach (env.endpoints[p]) crc_before[p] = env.endpoints[p].crc_errors;
    env.apb.read(lane_reg(env.up_lane, env.num_ports, PORT_PHASE), phase_before, ok);
    void'(check(ok && phase_before[PHASE_VALID], $sformatf("upstream phase %08h before rst_helper_n", phase_before)));

    if (helper_cycles > 0) begin
      // The hub read is captured around the release
      frame = env.parent.frame_count;
      request_arriving(hub_id);
      @(negedge env.bus.clk_helper);
      env.bus.rst_helper_n = 1'b0;
      repeat (helper_cycles) @(negedge env.bus.clk_helper);
      env.bus.rst_helper_n = 1'b1;
      release_cycle = core_cycle;
      release_time  = $realtime;
    end else begin
      @(negedge env.bus.clk_helper);
      env.bus.rst_helper_n = 1'b0;
      env.wait_cycles($urandom_range(40, 4));
      empty_queue();
      @(negedge env.bus.clk_helper);
      env.bus.rst_helper_n = 1'b1;
      release_cycle = core_cycle;
      release_time  = $realtime;
      frame         = env.parent.frame_count;
      hub_id        = request(-1);
    end
    port_id       = request(stream_port);
    stream_paused = 0;

    // Setup phase in the first core cycle
    env.apb.transfer(0, lane_reg(env.up_lane, env.num_ports, PORT_PHASE), '0, 4'h0, rdata,
                     slave_error, timed_out);
    void'(check(!slave_error && !timed_out && rdata == phase_before,
                $sformatf("upstream phase %08h in the first cycle after rst_helper_n, %08h before",
                          rdata, phase_before)));

    first_frame(release_cycle, release_time, "rst_helper_n");
    check_sent(hub_id, frame, "rst_helper_n");
    expect_reply(hub_id, ST_OK, "hub ID read after rst_helper_n");
    expect_reply(port_id, ST_OK, $sformatf("port %0d read after rst_helper_n", stream_port));
    env.forward.expire(env.all_ports());
    foreach (env.endpoints[p]) begin
      void'(check(env.endpoints[p].crc_errors == crc_before[p],
                  $sformatf("port %0d: no frame lost at the endpoint across rst_helper_n", p)));
    end
    drain("rst_helper_n");
    note("rst_helper_n done");
  endtask

  // ===========================================================================
  // One downstream lane's lock alone
  // ===========================================================================

  // The port's transmit side runs on, so the frame after the lock rises
  // reaches it on time. A request to it is answered PORT_DOWN until its lane
  // is up again.
  task lane_case(int port);
    logic [31:0] rdata;
    bit          slave_error;
    bit          timed_out;
    bit          saw_check;
    longint      lock_cycle;
    realtime     lock_time;
    longint      last_down;
    longint      first_up;
    longint      frame;
    int          down_id;
    int          hub_id;
    int          up_id;
    stream_port = (port + 1) % env.num_ports;
    drain("before the lock of a port");

    if (short_lock) begin
      empty_queue();
      short_relock(port);
    end else begin
      serdes[port].drop_lock();
      env.wait_cycles($urandom_range(300, 60));
      empty_queue();
      serdes[port].restore_lock();
      while (!serdes[port].locked) @(negedge env.bus.clk_core);
    end
    lock_cycle    = core_cycle;
    lock_time     = $realtime;
    frame         = env.parent.frame_count;
    down_id       = request(port);
    hub_id        = request(-1);
    stream_paused = 0;

    // Access phase in the first core cycle
    env.apb.transfer(0, lane_reg(port, env.num_ports, PORT_STATUS), '0, 4'h0, rdata, slave_error,
                     timed_out, 1);
    void'(check(!slave_error && !timed_out && rdata[2:0] <= 3'd1,
                $sformatf("port %0d status %08h in the first cycle after its lock", port, rdata)));

    first_frame(lock_cycle, lock_time, $sformatf("lock of port %0d", port));
    check_sent(down_id, frame, $sformatf("lock of port %0d", port));
    expect_reply(down_id, TOP_ST_PORT_DOWN, $sformatf("port %0d read after its lock rose", port));
    expect_reply(hub_id, ST_OK, $sformatf("hub ID read after the lock of port %0d rose", port));

    // First request once the lane reads UP
    env.poll_until_up(port, 60000, last_down, first_up, saw_check);
    void'(check(first_up > 0 && saw_check, $sformatf("port %0d back UP through CHECK", port)));
    up_id = request(port);
    expect_reply(up_id, ST_OK, $sformatf("port %0d read once its lane is UP", port));

    env.forward.expire(env.all_ports());
    drain($sformatf("lock of port %0d", port));
    note($sformatf("lock of port %0d done, lock rose at cycle %0d, UP at %0d", port, lock_cycle, first_up));
  endtask

  // ===========================================================================
  // Upstream lane's lock alone
  // ===========================================================================

  // Requests whose frames meet the lock sequence may be lost. The first one
  // sent once the lane reads UP must be answered.
  task upstream_case();
    logic [31:0] rdata;
    bit          slave_error;
    bit          timed_out;
    bit          saw_check;
    int          state;
    real         phase_ps;
    bit          valid;
    longint      drop_cycle;
    realtime     lock_time;
    longint      last_down;
    longint      first_up;
    int          hub_id;
    int          port_id;
    env.forward.enabled = 0;
    drop_cycle = core_cycle;
    if (short_lock) begin
      short_relock(env.up_lane);
    end else begin
      serdes[env.up_lane].drop_lock();
      env.wait_cycles($urandom_range(100, 20));
      serdes[env.up_lane].restore_lock();
      while (!serdes[env.up_lane].locked) @(negedge env.bus.clk_core);
    end
    lock_time = $realtime;

    // Access phase in the first core cycle
    env.apb.transfer(0, lane_reg(env.up_lane, env.num_ports, PORT_STATUS), '0, 4'h0, rdata,
                     slave_error, timed_out, 1);
    void'(check(!slave_error && !timed_out && rdata[2:0] <= 3'd1,
                $sformatf("upstream status %08h in the first cycle after its lock", rdata)));

    env.poll_until_up(env.up_lane, 60000, last_down, first_up, saw_check);
    void'(check(first_up > 0 && saw_check, "upstream lane back UP through CHECK"));
    empty_queue();
    hub_id  = request(-1);
    port_id = request(stream_port);
    allow_failure(drop_cycle - 64, first_up);
    stream_paused = 0;

    env.wait_cycles(64);
    env.read_lane(env.up_lane, up_path, state, phase_ps, valid);
    first_forwarded(lock_time, last_down, first_up, "upstream lock");
    expect_reply(hub_id, ST_OK, "hub ID read once the upstream lane is UP");
    expect_reply(port_id, ST_OK, $sformatf("port %0d read once the upstream lane is UP", stream_port));
    drain("upstream lock");
    release_tags();
    note($sformatf("upstream lock done, UP at cycle %0d", first_up));
  endtask

  // ===========================================================================
  // rst_core_n alone
  // ===========================================================================

  // The reset is held for at least 12 cycles, so the parent sees its lane
  // lost and starts a credit reset. A shorter reset can leave the parent
  // counting against a hub that has cleared its own counts.
  task core_case();
    int          cycles;
    logic [31:0] rdata;
    bit          slave_error;
    bit          timed_out;
    bit          saw_check;
    int          state;
    real         phase_ps;
    bit          valid;
    longint      release_cycle;
    realtime     release_time;
    int          tagged_frames;
    longint      last_down;
    longint      first_up;
    int          waited;
    int          hub_id;
    int          port_id;
    int          caught_id;
    int          ready_high;
    longint      acks;
    env.forward.enabled = 0;
    env.forward.flush();
    caught_id = -1;
    if (core_cycles > 0) begin
      // The parent's timer must end the read caught by the reset within the test
      cycles = core_cycles;
      env.parent.timeout_frames = 4000;
      request_arriving(caught_id);
    end else begin
      cycles = $urandom_range(30, 12);
    end
    acks = env.parent.acks;

    if (core_cycles > 0) begin
      // Setup phase in the reset cycle, so the access phase falls in the
      // first cycle after the release
      @(negedge env.bus.clk_core);
      env.bus.rst_core_n = 1'b0;
      monitor.nonzero_words = 0;
      ready_high            = 0;
      fork
        env.apb.transfer(1, REG_IRQ_ENABLE, 32'h0000_0005, 4'hF, rdata, slave_error, timed_out, 1);
        begin
          // The transmit SerDes takes the word of each reset cycle at the
          // falling edge, so the check stays on until just after it
          @(posedge env.bus.clk_core);
          monitor.zero_check = 1;
          repeat (cycles) begin
            @(negedge env.bus.clk_core);
            #(1.0);
            if (env.bus.PREADY !== 1'b0) ready_high++;
          end
          monitor.zero_check = 0;
          env.bus.rst_core_n = 1'b1;
          release_cycle      = core_cycle;
          release_time       = $realtime;
        end
      join
      void'(check(monitor.nonzero_words == 0,
                  $sformatf("%0d transmit words not zero during a %0d-cycle rst_core_n", monitor.nonzero_words,
                            cycles)));
      void'(check(ready_high == 0, $sformatf("PREADY high in %0d reset cycles", ready_high)));
    end else begin
      @(negedge env.bus.clk_core);
      env.bus.rst_core_n = 1'b0;
      env.apb.idle();
      repeat (cycles) @(negedge env.bus.clk_core);
      env.bus.rst_core_n = 1'b1;
      release_cycle      = core_cycle;
      release_time       = $realtime;

      // Access phase in the first core cycle
      env.apb.transfer(1, REG_IRQ_ENABLE, 32'h0000_0005, 4'hF, rdata, slave_error, timed_out, 1);
    end

    // The value written in the first cycle is read back
    void'(check(!slave_error && !timed_out, "IRQ_ENABLE write with its access phase in the first cycle"));
    env.apb.transfer(0, REG_IRQ_ENABLE, '0, 4'h0, rdata, slave_error, timed_out);
    void'(check(!slave_error && !timed_out && rdata == 32'h5,
                $sformatf("IRQ_ENABLE reads %08h after the first-cycle write", rdata)));
    env.apb.transfer(1, REG_IRQ_ENABLE, '0, 4'hF, rdata, slave_error, timed_out);

    env.poll_until_up(env.up_lane, 80000, last_down, first_up, saw_check);
    void'(check(first_up > 0, "upstream lane UP after rst_core_n"));
    tagged_frames = 0;
    foreach (env.frame_log.tx_log[0][index]) begin
      if (env.frame_log.tx_log[0][index].cycle > release_cycle && env.frame_log.tx_log[0][index].cycle <= last_down &&
          dn_decode(env.frame_log.tx_log[0][index].frame).fc.code >= CMD_GENERIC)
        tagged_frames++;
    end
    void'(check(tagged_frames == 0,
                $sformatf("%0d tagged frames on port 0 after rst_core_n while the upstream lane was down",
                          tagged_frames)));
    env.wait_cycles(64);
    env.read_lane(env.up_lane, up_path, state, phase_ps, valid);
    first_forwarded(release_time, last_down, first_up, "rst_core_n");

    // First request once the parent counts credits again. A short reset
    // may leave the parent's lane up, so its credit reset then follows the
    // expiry of the read caught by the reset.
    waited = 0;
    while (!(env.parent.counting && env.parent.aligned && (core_cycles == 0 || env.parent.acks > acks)) &&
           waited < 40000) begin
      env.wait_cycles(1);
      waited++;
    end
    void'(check(env.parent.counting && (core_cycles == 0 || env.parent.acks > acks),
                "parent credit reset acknowledged after rst_core_n"));
    if (caught_id >= 0) begin
      records[caught_id].checked = 1;
      for (waited = 0; waited < 20000 && !env.parent.requests[caught_id].done; waited += 10) env.wait_cycles(10);
      void'(check(env.parent.requests[caught_id].done && env.parent.requests[caught_id].ended_here,
                  $sformatf("hub read caught by rst_core_n ended by the parent: %s", reply_text(caught_id))));
      env.parent.timeout_frames = 16000;
    end
    empty_queue();
    hub_id = request(-1);
    allow_failure(0, core_cycle);
    expect_reply(hub_id, ST_OK, "hub ID read once the parent link is back after rst_core_n");

    // First request to a port once its lane reads UP
    env.poll_until_up(stream_port, 80000, last_down, first_up, saw_check);
    port_id = request(stream_port);
    stream_paused = 0;
    expect_reply(port_id, ST_OK, $sformatf("port %0d read once its lane is UP after rst_core_n", stream_port));

    settle("rst_core_n");
    drain("rst_core_n");
    note($sformatf("rst_core_n (%0d cycles) done", cycles));
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  virtual task run();
    bit ok;
    env.parent.tag_frames = 1;
    rx_fiber[env.up_lane].set_length(1.0, 0.0);
    tx_fiber[env.up_lane].set_length(1.0, 0.0);
    env.start();
    env.wait_lanes_up(60000, ok);
    if (!check(ok, "every lane up after reset")) return;
    settle("reset");

    stream_on   = 1;
    stream_port = $urandom_range(env.num_ports - 1, 0);
    fork
      stream();
    join_none
    env.wait_cycles(1000);

    helper_case();
    lane_case($urandom_range(env.num_ports - 1, 0));
    upstream_case();
    settle("the upstream lock");
    core_case();

    stream_on = 0;
    env.wait_cycles(100);
    drain("end");
    void'(check(replies_ok > 0, $sformatf("%0d in-band replies checked", replies_ok)));
    env.forward.expire(env.all_ports());
    env.forward.report("reset_first");
  endtask
endclass

// ===========================================================================
// The same cases with the shortest resets
// ===========================================================================

// rst_helper_n and rst_core_n are low for one cycle of their clock and each
// lock for the fewest rx_clk cycles of the SerDes model. A hub read is
// captured around the release of both resets.
class nsk_top_reset_short extends nsk_top_reset_first;
  function new(nsk_tb_env environment);
    super.new(environment, "top_reset_short");
    helper_cycles = 1;
    core_cycles   = 1;
    short_lock    = 1;
  endfunction
endclass
