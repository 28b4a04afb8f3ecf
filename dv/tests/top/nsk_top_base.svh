// =============================================================================
// nsk_top_base.svh : bring-up, configuration and stimulus for top tests
// =============================================================================

class nsk_top_base extends nsk_tb_test;

  nsk_top_bench bench;
  bit           stimulus_on;

  function new(nsk_tb_env environment, string test_name);
    super.new(environment, test_name);
    stimulus_on = 0;
  endfunction

  // ===========================================================================
  // Bring-up
  // ===========================================================================

  // The time message is held back until the model watches the upstream
  // lane, so that the hub and the model load the counter from one message.
  // With auto_sync clear, AUTO_SYNC is cleared before the first message and
  // neither the hub nor the model loads.
  task bring_up(output bit ok, input bit auto_sync = 1);
    int          waited;
    logic [31:0] time_ctrl;
    bit          read_ok;
    env.parent.time_messages = 0;
    env.parent.tag_frames    = 1;
    env.start();
    env.wait_forwarding(env.all_ports(), 4, 40000, ok);
    if (!check(ok, "forwarding on every port after reset")) return;
    env.parent.tag_frames = 0;
    if (!auto_sync) begin
      env.apb.read(TOP_TIME_CTRL, time_ctrl, read_ok);
      void'(check(read_ok && time_ctrl == 32'h2, $sformatf("TIME_CTRL %08h after reset", time_ctrl)));
      env.apb.write(TOP_TIME_CTRL, 32'h0, read_ok);
      void'(check(read_ok, "AUTO_SYNC cleared before the first time message"));
      env.apb.read(TOP_TIME_CTRL, time_ctrl, read_ok);
      void'(check(read_ok && time_ctrl == 32'h0, $sformatf("TIME_CTRL %08h after AUTO_SYNC was cleared", time_ctrl)));
    end
    env.wait_cycles(64);

    // A lane waits for two averaged phases before it is up
    bench = new(env);
    waited = 0;
    bench.read_paths();
    while (!bench.all_lanes_up() && waited < 20000) begin
      env.wait_cycles(1000);
      waited += 1000;
      bench.read_paths();
    end
    note($sformatf("%s: lane state/path/valid%s", name, bench.lane_summary()));
    void'(check(bench.all_lanes_up(), $sformatf("every lane up after bring-up:%s", bench.lane_summary())));
    bench.hub.auto_sync = auto_sync;
    bench.start();
    env.wait_cycles(64);

    env.parent.frame_count   = (((env.parent.frame_count >> TIME_LOW_BITS) + 1) << TIME_LOW_BITS) - 24;
    env.parent.time_messages = 1;
    if (!auto_sync) begin
      env.wait_cycles(64);
      note($sformatf("%s: model running from cycle %0d without a time load", name, bench.first_base));
      return;
    end
    waited = 0;
    while (!bench.hub.count_valid && waited < 2000) begin
      env.wait_cycles(8);
      waited += 8;
    end
    ok = check(bench.hub.count_valid, "time message reached the model");
    if (!ok) return;

    // The first message also loads the hub, so the next ones must match
    env.wait_cycles(64);
    note($sformatf("%s: model running from cycle %0d, frame %0h", name, bench.first_base,
                   bench.hub.count));
  endtask

  // Let traffic in flight leave, then close the scoreboard
  // A time message reaches the endpoints only once in 8,192 frames, so a
  // short test waits for the next one before the endpoint time is checked
  task finish_checks();
    stimulus_on = 0;
    env.wait_cycles(400);
    if (bench.check_endpoint_time && !endpoint_message_seen()) begin
      wait_frame((((bench.hub.count >> TIME_LOW_BITS) + 1) << TIME_LOW_BITS) + 64);
    end
    bench.final_check(name);
  endtask

  function bit endpoint_message_seen();
    foreach (env.endpoints[p]) if (env.endpoints[p].time_messages.size() > 0) return 1;
    return 0;
  endfunction

  // ===========================================================================
  // Registers, mirrored into the model
  // ===========================================================================

  task write_reg(logic [11:0] addr, logic [31:0] data);
    bit ok;
    env.apb.write(addr, data, ok);
    void'(check(ok, $sformatf("APB write %03h = %08h", addr, data)));
  endtask

  task read_reg(logic [11:0] addr, output logic [31:0] data);
    bit ok;
    env.apb.read(addr, data, ok);
    void'(check(ok, $sformatf("APB read %03h", addr)));
  endtask

  function logic [11:0] port_addr(int port, int offset);
    return 12'(12'h200 + 12'h40 * port + offset);
  endfunction

  function logic [11:0] domain_addr(int domain, int offset);
    return 12'(12'h100 + 12'h20 * domain + offset);
  endfunction

  // Port membership, for the hub, the model and the endpoint model
  task set_port(int port, bit enable, bit fence, logic [7:0] mask);
    write_reg(port_addr(port, TOP_PORT_CTRL), {8'h00, 8'h04, mask, 6'b0, fence, enable});
    bench.hub.port_enabled[port] = enable;
    bench.hub.port_fenced[port]  = fence;
    bench.hub.port_mask[port]    = mask;
    env.forward.port_dmask[port]   = mask;
    env.forward.port_enabled[port] = enable && !fence;
    env.endpoints[port].dmask      = mask;
  endtask

  task set_trunk(int port, logic [7:0] mask);
    env.endpoints[port].mode = EP_CHILD_HUB;
    set_port(port, 1, 0, mask);
  endtask

  task set_bcast(int domain, bit accept);
    write_reg(domain_addr(domain, TOP_DOM_CTRL), {6'b0, 10'd16, 8'h00, 4'd1, 3'b0, accept});
    bench.hub.bcast_accept[domain] = accept;
    env.forward.bcast_accept[domain] = accept;
  endtask

  task set_pos_limit(int limit);
    write_reg(TOP_FC_CTRL, 32'(limit));
    bench.hub.pos_limit = limit;
  endtask

  task set_thresholds(int domain, int throttle, int release_level, int clear);
    write_reg(domain_addr(domain, 'h04), {8'h00, 8'(clear), 8'(release_level), 8'(throttle)});
    bench.hub.throttle_threshold[domain] = throttle;
    bench.hub.release_threshold[domain]  = release_level;
    bench.hub.clear_threshold[domain]    = clear;
  endtask

  // Timed insert through TQ_FIRE and TQ_CMD
  task timed_insert(longint fire, logic [7:0] code, logic [7:0] mask, output bit accepted);
    write_reg(TOP_TQ_FIRE_LO, fire[31:0]);
    write_reg(TOP_TQ_FIRE_HI, {16'h0, fire[47:32]});
    write_reg(TOP_TQ_CMD, {16'h0, code, mask});
    accepted = bench.hub.timed_insert(fire, '{code: code, mask: mask});
  endtask

  // Scheduled equalization update through EQ_PORT, EQ_FRAME and EQ_SETTING
  task eq_update(int port, longint at_frame, int depth, int parity, int fine);
    write_reg(TOP_EQ_PORT, 32'(port));
    write_reg(TOP_EQ_FRAME_LO, at_frame[31:0]);
    write_reg(TOP_EQ_FRAME_HI, {16'h0, at_frame[47:32]});
    write_reg(TOP_EQ_SETTING, {1'b1, 7'b0, 8'(fine), 7'b0, 1'(parity), 2'b0, 6'(depth)});
    bench.hub.schedule_eq(port, at_frame, '{depth: depth, parity: parity, fine: fine});
  endtask

  task read_irq(output logic [31:0] status);
    read_reg(TOP_IRQ_STATUS, status);
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function logic [7:0] random_mask();
    logic [7:0] mask;
    if ($urandom_range(9, 0) < 3) return 8'hFF;
    mask = 8'($urandom) & bench.hub.domain_bits;
    if (mask == '0) mask = 8'(1 << $urandom_range(env.num_domains - 1, 0));
    return mask;
  endfunction

  // Generic codes, with throttle-off and FIFO clear now and then
  function tb_cmd_t random_command();
    tb_cmd_t command;
    int      pick;
    pick = $urandom_range(19, 0);
    if (pick == 0) command.code = CMD_THROTTLE_OFF;
    else if (pick == 1) command.code = CMD_FIFO_CLEAR;
    else command.code = 8'($urandom_range(255, 16));
    command.mask = random_mask();
    return command;
  endfunction

  // One upstream frame with the given positions, sent as it stands
  function void send_commands(tb_cmd_t first, tb_cmd_t second, tb_cmd_t third);
    tb_dn_t fields;
    fields    = dn_idle();
    fields.fc = first;
    if (second.code != CMD_NONE || third.code != CMD_NONE) begin
      fields.kind    = 3'(DN_CMDS);
      fields.payload = cmds_payload(second, third);
    end
    env.parent.raw_queue.push_back(fields);
  endfunction

  function tb_cmd_t none();
    return '0;
  endfunction

  function tb_cmd_t cmd(logic [7:0] code, logic [7:0] mask);
    return '{code: code, mask: mask};
  endfunction

  // Random commands in all three positions, about one frame in three
  task random_traffic(int frames);
    tb_cmd_t first;
    tb_cmd_t second;
    tb_cmd_t third;
    for (int n = 0; n < frames; n++) begin
      env.wait_cycles(2);
      if ($urandom_range(2, 0) != 0) continue;
      first  = $urandom_range(3, 0) != 0 ? random_command() : none();
      second = $urandom_range(1, 0) != 0 ? random_command() : none();
      third  = $urandom_range(3, 0) == 0 ? cmd(CMD_THROTTLE_ON, random_mask()) : none();
      send_commands(first, second, third);
    end
  endtask

  // Slow-control reads to the listed ports while the flag is set
  task sc_load(logic [63:0] ports);
    int port;
    while (stimulus_on) begin
      env.wait_cycles(6);
      port = $urandom_range(env.num_ports - 1, 0);
      if (!ports[port]) continue;
      void'(sc_request(port, 63, port % env.num_domains, OP_READ, 32'($urandom), 32'h0));
    end
  endtask

  // ===========================================================================
  // Slow control with predicted replies
  // ===========================================================================

  // Sends one request through the parent and tells the matcher what the
  // replies must be. Returns the parent's request number, or -1 when the
  // parent has no free tag.
  function int sc_request(int hop0, int hop1, int domain, int op, logic [31:0] addr,
                          logic [31:0] data);
    nsk_ref_pkg::nsk_ref_sc_request request;
    int                             id;
    int                             words;
    id = env.parent.send_request(6'(hop0), 6'(hop1), 3'(domain), 4'(op), addr, data);
    if (id < 0) return id;
    request = new(domain, hop0, int'(env.parent.requests[id].request.tag),
                  int'(env.parent.requests[id].request.gen), core_cycle / 2);
    words = op == OP_READ_BLOCK ? int'(data[3:0]) + 1 : 1;

    if (hop0 >= env.num_ports && hop0 < 63) begin
      request.add_reply(ST_BAD_ROUTE, '0, 0);
    end else if (hop0 < env.num_ports &&
                 (!bench.hub.port_enabled[hop0] || bench.hub.port_fenced[hop0] ||
                  bench.lane_state[hop0] != LANE_UP_STATE)) begin
      request.add_reply(TOP_ST_PORT_DOWN, '0, 0);
    end else if (hop0 < env.num_ports && hop1 != 63) begin
      request.add_reply(ST_BAD_ROUTE, '0, 0);
    end else if (hop0 < env.num_ports) begin
      // Endpoint register space as the endpoint model defines it
      for (int i = 0; i < words; i++) begin
        case (op)
          OP_READ:       request.add_reply(ST_OK, env.endpoints[hop0].register_value(addr), 1);
          OP_WRITE:      request.add_reply(ST_OK, '0, 0);
          OP_READ_BLOCK: request.add_reply(i == words - 1 ? ST_OK : ST_OK_MORE,
                                           env.endpoints[hop0].register_value(
                                             nsk_ref_pkg::nsk_ref_sc::block_address(addr, i)), 1);
          default:       request.add_reply(ST_BAD_OP, '0, 0);
        endcase
      end
    end else begin
      // The hub's own registers, identification only
      for (int i = 0; i < words; i++) begin
        if (addr[1:0] != 2'b00) request.add_reply(TOP_ST_ADDR_ERROR, '0, 0);
        else if (op == OP_READ && addr[11:0] == 12'h000) request.add_reply(ST_OK, 32'h4E53_4B01, 1);
        else if (op == OP_READ || op == OP_READ_BLOCK) request.add_reply(i == words - 1 ? ST_OK : ST_OK_MORE, '0, 0);
        else if (op == OP_WRITE) request.add_reply(ST_OK, '0, 0);
        else request.add_reply(ST_BAD_OP, '0, 0);
      end
    end
    bench.sc.expect_request(request);
    return id;
  endfunction

  // Requests of one domain still waiting for their final reply at the parent
  function int sc_outstanding(int domain);
    int count;
    count = 0;
    foreach (env.parent.requests[id]) begin
      if (!env.parent.requests[id].done && int'(env.parent.requests[id].request.domain) == domain) count++;
    end
    return count;
  endfunction

  // Waits for a number of frames at the parent, from the model's count
  task wait_frame(longint frame, longint timeout = 200000);
    longint waited;
    waited = 0;
    while (bench.hub.count < frame && waited < timeout) begin
      env.wait_cycles(2);
      waited += 2;
    end
  endtask

  // Same fiber length for every link, so that endpoints answer in one frame
  function void equal_fibers(real meters);
    for (int lane = 0; lane <= env.num_ports; lane++) begin
      rx_fiber[lane].set_length(meters, 0.0);
      tx_fiber[lane].set_length(meters, 0.0);
    end
  endfunction

endclass
