// =============================================================================
// nsk_sc_base.svh : slow-control requests, replies and their matching
// =============================================================================

`ifndef NSK_SC_BASE_SVH
`define NSK_SC_BASE_SVH

// =============================================================================
// Statuses, registers and fields
// =============================================================================

localparam int          SC_ST_OK          = 0;
localparam int          SC_ST_OK_MORE     = 1;
localparam int          SC_ST_TIMEOUT     = 2;
localparam int          SC_ST_LINK_DOWN   = 3;
localparam int          SC_ST_PORT_DOWN   = 4;
localparam int          SC_ST_BAD_ROUTE   = 5;
localparam int          SC_ST_ADDR_ERROR  = 6;
localparam int          SC_ST_BAD_OP      = 7;

localparam logic [11:0] SC_REG_IRQ_STATUS = 12'h008;
localparam logic [11:0] SC_REG_IRQ_ENABLE = 12'h00C;
localparam logic [11:0] SC_REG_OLD_PACE   = 12'h090;
localparam logic [11:0] SC_REG_TIMEOUT    = 12'h098;
localparam logic [11:0] SC_REG_TIMEOUTS   = 12'h0A0;
localparam logic [11:0] SC_REG_LINK_DOWNS = 12'h0A4;
localparam logic [11:0] SC_REG_REJECTS    = 12'h0A8;
localparam logic [11:0] SC_REG_STALE      = 12'h0AC;
localparam logic [11:0] SC_REG_UNMAPPED   = 12'h038;

localparam int          SC_IRQ_TIMEOUT    = 10;
localparam int          SC_HOP_HUB        = 63;

// =============================================================================
// Replies at the hub's upstream pins
// =============================================================================

typedef struct {
  int          tag;
  int          gen;
  int          seq;
  int          status;
  logic [31:0] data;
  longint      cycle;
} sc_reply_t;

class nsk_sc_reply_monitor extends nsk_tb_listener;
  int          up_lane;
  nsk_ref_pkg::nsk_ref_link link;
  longint      acks;
  longint      ack_cycles[$];
  sc_reply_t   replies[$];
  bit          head_valid;
  sc_reply_t   head;
  longint      last_head_cycle;
  longint      min_head_gap;
  longint      heads;
  longint      orphan_bodies;
  longint      lost_heads;
  longint      split_replies;
  longint      pin_resets;
  longint      core_resets;

  function new(int lanes);
    up_lane         = lanes - 1;
    head_valid      = 0;
    last_head_cycle = -1;
    min_head_gap    = 1 << 30;
    heads           = 0;
    orphan_bodies   = 0;
    lost_heads      = 0;
    split_replies   = 0;
    pin_resets      = 0;
    core_resets     = 0;
    acks            = 0;
    link            = new("uplink_credits");
  endfunction

  // Grant counts and credit resets from the parent, as the hub takes them.
  // A frame that passes CRC at the pins while the upstream lane is not UP is
  // not taken, so the frames passed to the core are used where the harness
  // reports them.
  virtual function void rx_frame(int lane, logic [79:0] frame, realtime r);
    tb_dn_t fields;
    if (lane != up_lane) return;
    fields = dn_decode(frame);
    if (int'(fields.kind) == DN_CREDIT_RESET) pin_resets++;
    if (!monitor.core_view) parent_frame(int'(fields.kind), fields.payload, int'(fields.credit), core_cycle);
  endfunction

  virtual function void core_frame(int lane, int kind, logic [34:0] payload, int credit, longint cycle);
    if (lane != up_lane) return;
    if (kind == DN_CREDIT_RESET) core_resets++;
    parent_frame(kind, payload, credit, cycle);
  endfunction

  function void parent_frame(int kind, logic [34:0] payload, int credit, longint cycle);
    if (kind == DN_CREDIT_RESET) link.reset_seen_at(payload[34], credit, cycle);
    else link.grant_seen(credit, cycle);
  endfunction

  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
    tb_up_t fields;
    if (lane != up_lane) return;
    fields = up_decode(frame);
    if (int'(fields.kind) == UP_CREDIT_ACK) begin
      link.ack_seen(fields.payload[21], cycle);
      ack_cycles.push_back(cycle);
      acks++;
    end

    // The body must be in the frame right after its head
    if (head_valid && !is_reply_body(fields.kind)) split_replies++;
    case (int'(fields.kind))
      UP_REPLY_HEAD: begin
        if (head_valid) lost_heads++;
        nsk_ref_pkg::nsk_ref_sc::head_fields(fields.payload, head.tag, head.gen, head.seq, head.status,
                                             head.data);
        head.cycle  = cycle;
        head_valid  = 1;
        link.head_seen(head.seq, cycle);
        heads++;
        if (last_head_cycle >= 0 && cycle - last_head_cycle < min_head_gap)
          min_head_gap = cycle - last_head_cycle;
        last_head_cycle = cycle;
      end
      default: begin
        if (is_reply_body(fields.kind)) begin
          if (!head_valid) begin
            orphan_bodies++;
          end else begin
            head.data = nsk_ref_pkg::nsk_ref_sc::body_data(head.data, fields.kind, fields.payload);
            replies.push_back(head);
          end
          head_valid = 0;
        end
      end
    endcase
  endfunction
endclass

// =============================================================================
// One request with the replies the specification gives for it
// =============================================================================

class nsk_sc_expect;
  int          index;
  string       what;
  int          tag;
  int          gen;
  int          status[$];
  logic [31:0] data[$];
  bit          data_known[$];
  int          replies;
  bit          done;
  bit          any_final;
  bit          hub_may_end;
  int          final_status;
  realtime     final_time;
  longint      issued;
  nsk_ref_pkg::nsk_ref_sc_request model_request;

  // Replies as sent, kept for the parent's side
  int          sent_status[$];
  logic [31:0] sent_data[$];
  bit          sent_known[$];

  function new(int request_index, string text);
    index     = request_index;
    what      = text;
    replies   = 0;
    done        = 0;
    any_final   = 0;
    hub_may_end = 0;
    final_status = -1;
  endfunction

  function void add(int reply_status, logic [31:0] reply_data, bit known);
    status.push_back(reply_status);
    data.push_back(reply_data);
    data_known.push_back(known);
  endfunction
endclass

// =============================================================================
// Base class of the slow-control tests
// =============================================================================

class nsk_sc_base extends nsk_tb_test;

  nsk_sc_reply_monitor replies;
  nsk_sc_expect        open_requests[$];
  nsk_sc_expect        all_requests[$];
  int                  matched;
  int                  unmatched;
  int                  wrong;
  int                  reply_cursor;
  bit                  matching;
  nsk_ref_pkg::nsk_ref_sc model;

  // Requests the parent ended itself leave the pin check after its ack
  bit                  parent_view;
  int                  withdrawn;
  nsk_sc_expect        by_index[int];

  // Set once requests stop completing, so the rest of the run fails fast
  bit                  stalled;

  // Endpoint registers written by the test, per port
  logic [31:0]         written[][logic [31:0]];

  function new(nsk_tb_env environment, string test_name);
    super.new(environment, test_name);
    replies = new(env.num_ports + 1);
    monitor.add(replies);
    written      = new[env.num_ports];
    matched      = 0;
    unmatched    = 0;
    wrong        = 0;
    reply_cursor = 0;
    matching     = 0;
    stalled      = 0;
    parent_view  = 0;
    withdrawn    = 0;
    model        = new(env.num_domains, "sc_model");
  endfunction

  // ===========================================================================
  // Registers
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

  // PORT_CTRL with the reset domain and the given enable, fence and quota
  task set_port(int port, bit enable, bit fence, int quota);
    logic [7:0] mask;
    mask = 8'(1 << (port % env.num_domains));
    write_reg(lane_reg(port, env.num_ports, CAL_PORT_CTRL), {11'h0, 5'(quota), mask, 6'h0, fence, enable});
  endtask

  // ===========================================================================
  // Bring-up
  // ===========================================================================

  task bring_up(output bit ok);
    env.parent.tag_frames = 1;
    env.start();
    env.wait_forwarding(env.all_ports(), 4, 40000, ok);
    env.parent.tag_frames = 0;
    if (!check(ok, "forwarding on every port after reset")) return;
    env.wait_lanes_up(60000, ok);
    void'(check(ok, "every lane up after reset"));
    ok = 1;
    matching = 1;
    fork
      match_forever();
    join_none
  endtask

  // ===========================================================================
  // Requests
  // ===========================================================================

  function logic [31:0] endpoint_value(int port, logic [31:0] addr);
    if (written[port].exists(addr)) return written[port][addr];
    return addr ^ {8'(port), 24'h5A_0000};
  endfunction

  // Sends one request when the parent has a free tag
  task send(int hop0, int hop1, int domain, int op, logic [31:0] addr, logic [31:0] data,
            nsk_sc_expect item, input longint timeout = 20000);
    int     index;
    longint waited;
    if (!check(!stalled, $sformatf("%s not sent, earlier requests never completed", item.what))) return;
    index  = -1;
    waited = 0;
    while (index < 0 && waited < timeout) begin
      index = env.parent.send_request(6'(hop0), 6'(hop1), 3'(domain), 4'(op), addr, data);
      if (index < 0) begin
        env.wait_cycles(8);
        waited += 8;
      end
    end
    if (!check(index >= 0, $sformatf("a free parent tag for %s", item.what))) begin
      stalled = 1;
      return;
    end
    item.index  = index;
    item.tag    = int'(env.parent.requests[index].request.tag);
    item.gen    = int'(env.parent.requests[index].request.gen);
    item.issued = core_cycle;
    item.sent_status   = item.status;
    item.sent_data     = item.data;
    item.sent_known    = item.data_known;
    item.model_request = new(domain, hop0, item.tag, item.gen, core_cycle / 2);
    foreach (item.status[n]) item.model_request.add_reply(item.status[n], item.data[n], item.data_known[n]);
    model.expect_request(item.model_request);
    open_requests.push_back(item);
    all_requests.push_back(item);
    by_index[index] = item;
  endtask

  task read_port(int port, logic [31:0] addr, output nsk_sc_expect item);
    item = new(-1, $sformatf("read of port %0d at %08h", port, addr));
    item.add(SC_ST_OK, endpoint_value(port, addr), 1);
    send(port, SC_HOP_HUB, port % env.num_domains, OP_READ, addr, 0, item);
  endtask

  task write_port(int port, logic [31:0] addr, logic [31:0] data, output nsk_sc_expect item);
    item = new(-1, $sformatf("write of port %0d at %08h", port, addr));
    item.add(SC_ST_OK, 32'h0, 1);
    written[port][addr] = data;
    send(port, SC_HOP_HUB, port % env.num_domains, OP_WRITE, addr, data, item);
  endtask

  task block_port(int port, logic [31:0] addr, int words, output nsk_sc_expect item);
    item = new(-1, $sformatf("block read of %0d words of port %0d at %08h", words, port, addr));
    for (int word = 0; word < words; word++) begin
      item.add(word == words - 1 ? SC_ST_OK : SC_ST_OK_MORE, endpoint_value(port, nsk_ref_pkg::nsk_ref_sc::block_address(addr, word)), 1);
    end
    send(port, SC_HOP_HUB, port % env.num_domains, OP_READ_BLOCK, addr, 32'(words - 1), item);
  endtask

  // A request whose only reply is a status made by the hub
  task status_request(int hop0, int hop1, int domain, int op, logic [31:0] addr, logic [31:0] data,
                      int status, string what, output nsk_sc_expect item);
    item = new(-1, what);
    item.add(status, 32'h0, 0);
    send(hop0, hop1, domain, op, addr, data, item);
  endtask

  // ===========================================================================
  // Matching replies to requests
  // ===========================================================================

  // Each reply must match exactly one outstanding request by tag and
  // generation, and bring the next reply that request expects
  function void match(sc_reply_t reply);
    int           found;
    int           words;
    nsk_sc_expect item;
    found = -1;
    foreach (open_requests[i]) begin
      if (open_requests[i].tag == reply.tag && open_requests[i].gen == reply.gen) begin
        if (found >= 0) begin
          void'(check(0, $sformatf("reply tag %0d gen %0d matches two requests", reply.tag, reply.gen)));
        end else begin
          found = i;
        end
      end
    end
    if (found >= 0) open_requests[found].model_request.hub_may_end = open_requests[found].hub_may_end;
    model.observe_reply(reply.tag, reply.gen, reply.status, reply.data, reply.cycle / 2);
    if (found < 0) begin
      unmatched++;
      void'(check(0, $sformatf("reply tag %0d gen %0d status %0d data %08h at cycle %0d matches no request",
                               reply.tag, reply.gen, reply.status, reply.data, reply.cycle)));
      return;
    end

    item = open_requests[found];
    words = item.replies;
    item.replies++;
    matched++;

    // Under errors the hub may end any request with a status of its own
    if (item.hub_may_end && reply.status inside {SC_ST_TIMEOUT, SC_ST_LINK_DOWN, SC_ST_PORT_DOWN}) begin
      item.status.delete();
      item.data.delete();
      item.data_known.delete();
    end else if (item.status.size() == 0) begin
      wrong++;
      void'(check(0, $sformatf("%s: reply %0d, none expected", item.what, words)));
    end else begin
      if (!check(reply.status == item.status[0] &&
                 (!item.data_known[0] || reply.data == item.data[0]),
                 $sformatf("%s: reply %0d status %0d data %08h, expected status %0d data %08h", item.what,
                           words, reply.status, reply.data, item.status[0], item.data[0])))
        wrong++;
      void'(item.status.pop_front());
      void'(item.data.pop_front());
      void'(item.data_known.pop_front());
    end
    if (reply.status != SC_ST_OK_MORE) begin
      item.final_status = reply.status;
      item.final_time   = rise_time[reply.cycle % RING];
      item.done      = 1;
      item.any_final = 1;
      open_requests.delete(found);
    end
  endfunction

  task match_forever();
    while (matching) begin
      @(negedge env.bus.clk_core);
      while (reply_cursor < replies.replies.size()) begin
        match(replies.replies[reply_cursor]);
        reply_cursor++;
      end
      if (parent_view) withdraw_ended();
    end
  endtask

  // A request the parent ended with its own status, once its tag is free
  // again, will get no further reply from the hub
  function void withdraw_ended();
    nsk_sc_expect item;
    for (int i = open_requests.size() - 1; i >= 0; i--) begin
      item = open_requests[i];
      if (!env.parent.requests[item.index].done || !env.parent.requests[item.index].ended_here) continue;
      if (env.parent.orphan_owner[item.tag] == item.index) continue;
      model.withdraw(item.tag, item.gen);
      open_requests.delete(i);
      withdrawn++;
    end
  endfunction

  // A request that may end with the answer or with a status made by the hub
  function void allow_final(nsk_sc_expect item, int status);
    item.status.delete();
    item.data.delete();
    item.data_known.delete();
    item.add(status, 32'h0, 0);
  endfunction

  // Waits until every open request has its final reply
  task wait_all(longint timeout, string when);
    longint waited;
    waited = 0;
    if (stalled) timeout = 0;
    while (open_requests.size() > 0 && waited < timeout) begin
      env.wait_cycles(100);
      waited += 100;
    end
    foreach (open_requests[i]) begin
      void'(check(0, $sformatf("%s: %s (tag %0d) has no final reply after %0d cycles", when,
                               open_requests[i].what, open_requests[i].tag, waited)));
    end
    open_requests.delete();
  endtask

  // Requests still open at the parent
  function int parent_open();
    int count;
    count = 0;
    foreach (env.parent.requests[index]) if (!env.parent.requests[index].done) count++;
    return count;
  endfunction

  // The last replies seen at the hub's pins still cross the uplink fiber and
  // the parent's receiver, so the parent is given time to take them
  task wait_parent(longint timeout);
    longint start;
    int     open_before;
    start       = core_cycle;
    open_before = parent_open();
    while (parent_open() > 0 && core_cycle < start + timeout) env.wait_cycles(10);
    if (open_before > 0)
      note($sformatf("%s: %0d requests open at the parent after the last reply at the pins, %0d after %0d cycles",
                     name, open_before, parent_open(), core_cycle - start));
  endtask

  // Every request ends once at the parent, and every word it took is the
  // word sent for that place of the request
  function void check_parent();
    int           position[int];
    int           words_bad;
    int           open_count;
    int           owner;
    int           place;
    tb_sc_reply_t reply;
    nsk_sc_expect item;
    words_bad  = 0;
    open_count = 0;
    foreach (env.parent.words[n]) begin
      owner = env.parent.words[n].owner;
      reply = env.parent.words[n].reply;
      if (!by_index.exists(owner)) continue;
      item  = by_index[owner];
      place = position.exists(owner) ? position[owner] : 0;
      position[owner] = place + 1;
      if (item.hub_may_end && int'(reply.status) inside {SC_ST_TIMEOUT, SC_ST_LINK_DOWN, SC_ST_PORT_DOWN})
        continue;
      if (place >= item.sent_status.size() || int'(reply.status) != item.sent_status[place] ||
          (item.sent_known[place] && reply.data != item.sent_data[place])) begin
        words_bad++;
        if (words_bad <= 10)
          void'(check(0, $sformatf("parent: %s word %0d status %0d data %08h", item.what, place, reply.status,
                                   reply.data)));
      end
    end
    foreach (env.parent.requests[index]) begin
      if (env.parent.requests[index].done) continue;
      open_count++;
      note($sformatf("%s: parent request %0d (tag %0d gen %0d, sent %0d) open", name, index,
                     env.parent.requests[index].request.tag, env.parent.requests[index].request.gen,
                     env.parent.requests[index].sent));
    end
    void'(check(words_bad == 0, $sformatf("parent: %0d of %0d words wrong", words_bad, env.parent.words.size())));
    void'(check(open_count == 0 && env.parent.double_completions == 0,
                $sformatf("parent: %0d requests never completed, %0d completed twice", open_count,
                          env.parent.double_completions)));
    note($sformatf("%s: parent ended %0d requests by its timer and %0d by link loss, %0d withdrawn at the pins", name,
                   env.parent.timeouts, env.parent.link_downs, withdrawn));
  endfunction

  // Replies expected but not received, and the parent's own view
  function void final_report();
    int missing;
    missing = 0;
    foreach (all_requests[i]) if (all_requests[i].status.size() > 0) missing++;
    void'(check(missing == 0, $sformatf("%0d requests short of replies", missing)));
    void'(check(unmatched == 0 && wrong == 0,
                $sformatf("%0d replies matched no request, %0d were wrong", unmatched, wrong)));
    void'(check(replies.orphan_bodies == 0 && replies.lost_heads == 0 && replies.split_replies == 0,
                $sformatf("%0d reply bodies without a head, %0d heads without a body, %0d split",
                          replies.orphan_bodies, replies.lost_heads, replies.split_replies)));
    void'(check(env.parent.unmatched_replies == 0,
                $sformatf("parent: %0d replies matched no request", env.parent.unmatched_replies)));
    void'(check(env.parent.window_overruns == 0,
                $sformatf("parent: %0d replies beyond its window of %0d", env.parent.window_overruns,
                          env.parent.window)));
    void'(check(model.final_check() == 0, "replies against the reference model"));
    void'(check(replies.link.final_check() == 0, "uplink grant counts and sequence numbers"));
    $display("%s: %0d requests, %0d replies matched, reply heads at least %0d cycles apart", name,
             all_requests.size(), matched, replies.min_head_gap);
  endfunction

endclass

`endif
