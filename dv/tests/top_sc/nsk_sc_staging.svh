// =============================================================================
// nsk_sc_staging.svh : staging, reservation weights and credit reset cases
// =============================================================================

`ifndef NSK_SC_STAGING_SVH
`define NSK_SC_STAGING_SVH

// =============================================================================
// Slow-control frames at the hub's downstream pins
// =============================================================================

typedef struct {
  int     port;
  longint cycle;
  int     domain;
  int     tag;
  int     gen;
  int     status;
  bit     id;
  int     credit;
} sc_pin_event_t;

class nsk_sc_pins extends nsk_tb_listener;
  int            num_ports;
  sc_pin_event_t request_heads[$];
  sc_pin_event_t credit_resets[$];
  sc_pin_event_t reply_bodies[$];
  sc_pin_event_t credit_acks[$];
  bit            head_valid[];
  sc_pin_event_t head[];

  // Link tags of one port counted per domain, from request head out to
  // final reply in. At the pins a tag is held for less time than in the
  // hub, so these counts never exceed the hub's.
  int            watch_port;
  int            held[8];
  int            tag_domain[16];
  int            most_held;
  int            most_shared;
  bit            counting;
  int            grants[8];

  function new(int ports);
    num_ports  = ports;
    head_valid = new[ports];
    head       = new[ports];
    watch_port = -1;
    most_held  = 0;
    most_shared = 0;
    counting   = 0;
    foreach (held[d]) held[d] = 0;
    foreach (grants[d]) grants[d] = 0;
    foreach (tag_domain[t]) tag_domain[t] = -1;
  endfunction

  function int held_total();
    int total;
    total = 0;
    foreach (held[d]) total += held[d];
    return total;
  endfunction

  function int shared_total();
    int total;
    total = 0;
    foreach (held[d]) total += held[d] > 1 ? held[d] - 1 : 0;
    return total;
  endfunction

  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
    tb_dn_t        fields;
    sc_pin_event_t item;
    if (lane >= num_ports) return;
    fields     = dn_decode(frame);
    item       = '{default: 0};
    item.port  = lane;
    item.cycle = cycle;
    case (int'(fields.kind))
      DN_SC_HEAD: begin
        item.domain = int'(fields.payload[22:20]);
        item.tag    = int'(fields.payload[19:16]);
        item.gen    = int'(fields.payload[15:14]);
        request_heads.push_back(item);
        if (lane == watch_port) take_tag(item.domain, item.tag);
      end
      DN_CREDIT_RESET: begin
        item.id     = fields.payload[34];
        item.credit = int'(fields.credit);
        credit_resets.push_back(item);
      end
      default: ;
    endcase
  endfunction

  virtual function void rx_frame(int lane, logic [79:0] frame, realtime r);
    tb_up_t        fields;
    sc_pin_event_t item;
    if (lane >= num_ports) return;
    fields = up_decode(frame);
    if (head_valid[lane] && is_reply_body(fields.kind)) begin
      item       = head[lane];
      item.cycle = core_cycle;
      reply_bodies.push_back(item);
      if (lane == watch_port && item.status != SC_ST_OK_MORE) give_tag(item.tag);
    end
    head_valid[lane] = 0;
    case (int'(fields.kind))
      UP_REPLY_HEAD: begin
        item             = '{default: 0};
        item.port        = lane;
        item.tag         = int'(fields.payload[21:18]);
        item.gen         = int'(fields.payload[17:16]);
        item.status      = int'(fields.payload[10:8]);
        head[lane]       = item;
        head_valid[lane] = 1;
      end
      UP_CREDIT_ACK: begin
        item       = '{default: 0};
        item.port  = lane;
        item.cycle = core_cycle;
        item.id    = fields.payload[21];
        credit_acks.push_back(item);
      end
      default: ;
    endcase
  endfunction

  // A head of a domain that already holds a tag of the port takes a shared one
  function void take_tag(int domain, int tag);
    if (counting && held[domain] > 0) grants[domain]++;
    held[domain]++;
    tag_domain[tag] = domain;
    if (held_total() > most_held) most_held = held_total();
    if (shared_total() > most_shared) most_shared = shared_total();
  endfunction

  function void give_tag(int tag);
    if (tag_domain[tag] < 0) return;
    if (held[tag_domain[tag]] > 0) held[tag_domain[tag]]--;
    tag_domain[tag] = -1;
  endfunction

  // ===========================================================================
  // Queries
  // ===========================================================================

  function int heads_on(int port);
    int count;
    count = 0;
    foreach (request_heads[i]) if (request_heads[i].port == port) count++;
    return count;
  endfunction

  function longint last_head(int port);
    for (int i = request_heads.size() - 1; i >= 0; i--) if (request_heads[i].port == port) return request_heads[i].cycle;
    return -1;
  endfunction

  function int resets_on(int port, longint after);
    int count;
    count = 0;
    foreach (credit_resets[i]) if (credit_resets[i].port == port && credit_resets[i].cycle > after) count++;
    return count;
  endfunction

  function int toggles_on(int port, longint after);
    int count;
    int last_id;
    count   = 0;
    last_id = -1;
    foreach (credit_resets[i]) begin
      if (credit_resets[i].port != port) continue;
      if (credit_resets[i].cycle > after && last_id >= 0 && int'(credit_resets[i].id) != last_id) count++;
      last_id = int'(credit_resets[i].id);
    end
    return count;
  endfunction

  function longint first_body(logic [63:0] ports, longint after);
    foreach (reply_bodies[i]) begin
      if (ports[reply_bodies[i].port] && reply_bodies[i].cycle > after) return reply_bodies[i].cycle;
    end
    return -1;
  endfunction

  // Spread of the first reply body of each listed port after a cycle
  function longint body_spread(logic [63:0] ports, longint after);
    longint first[int];
    longint low;
    longint high;
    foreach (reply_bodies[i]) begin
      if (!ports[reply_bodies[i].port] || reply_bodies[i].cycle <= after) continue;
      if (!first.exists(reply_bodies[i].port)) first[reply_bodies[i].port] = reply_bodies[i].cycle;
    end
    if (first.size() != $countones(ports)) return -1;
    low  = -1;
    high = -1;
    foreach (first[p]) begin
      if (low < 0 || first[p] < low) low = first[p];
      if (first[p] > high) high = first[p];
    end
    return high - low;
  endfunction
endclass

// =============================================================================
// Shared helpers
// =============================================================================

class nsk_sc_window_base extends nsk_sc_base;

  localparam int GROUP_PORTS = 6;
  localparam int NORMAL_TIMEOUT = 8000;

  nsk_sc_pins pins;

  function new(nsk_tb_env environment, string test_name);
    super.new(environment, test_name);
    pins = new(env.num_ports);
    monitor.add(pins);
  endfunction

  function logic [63:0] group_ports(int group);
    logic [63:0] ports;
    ports = '0;
    for (int p = 0; p < env.num_ports; p++) if (p / GROUP_PORTS == group) ports[p] = 1'b1;
    return ports;
  endfunction

  task write_timeout(int cycles);
    write_reg(SC_REG_TIMEOUT, 32'(cycles));
  endtask

  task counter(logic [11:0] addr, output int value);
    logic [31:0] data;
    read_reg(addr, data);
    value = int'(data[15:0]);
  endtask

  task port_ctrl(int port, logic [7:0] mask, int quota);
    write_reg(lane_reg(port, env.num_ports, CAL_PORT_CTRL), {11'h0, 5'(quota), mask, 6'h0, 1'b0, 1'b1});
  endtask

  task domain_weight(int domain, int weight);
    write_reg(12'h100 + 12'h20 * 12'(domain), {6'b0, 10'd16, 8'h00, 4'(weight), 3'b0, 1'b1});
  endtask

  task fibers(logic [63:0] ports, real meters);
    for (int p = 0; p < env.num_ports; p++) begin
      if (!ports[p]) continue;
      tx_fiber[p].set_length(meters, 0.0);
      rx_fiber[p].set_length(meters, 0.0);
    end
  endtask

  // A read sent only when the parent has a tag for it
  function bit offer_read(int port, int domain, logic [31:0] addr, string what, output nsk_sc_expect item);
    int index;
    item = new(-1, what);
    item.add(SC_ST_OK, endpoint_value(port, addr), 1);
    index = env.parent.send_request(6'(port), 6'(SC_HOP_HUB), 3'(domain), 4'(OP_READ), addr, 0);
    if (index < 0) return 0;
    item.index       = index;
    item.tag         = int'(env.parent.requests[index].request.tag);
    item.gen         = int'(env.parent.requests[index].request.gen);
    item.issued      = core_cycle;
    item.sent_status = item.status;
    item.sent_data   = item.data;
    item.sent_known  = item.data_known;
    item.model_request = new(domain, port, item.tag, item.gen, core_cycle / 2);
    item.model_request.add_reply(SC_ST_OK, item.data[0], 1);
    model.expect_request(item.model_request);
    open_requests.push_back(item);
    all_requests.push_back(item);
    by_index[index] = item;
    return 1;
  endfunction

  task wait_heads(int port, int count, longint timeout, string what);
    longint waited;
    waited = 0;
    while (pins.heads_on(port) < count && waited < timeout) begin
      env.wait_cycles(1);
      waited++;
    end
    void'(check(pins.heads_on(port) >= count, $sformatf("%s: request head on port %0d", what, port)));
  endtask

  task wait_queued(logic [63:0] ports, int replies, longint timeout, string what);
    longint waited;
    bit     ready;
    waited = 0;
    do begin
      ready = 1;
      for (int p = 0; p < env.num_ports; p++) if (ports[p] && env.endpoints[p].replies.size() < replies) ready = 0;
      if (!ready) begin
        env.wait_cycles(2);
        waited += 2;
      end
    end while (!ready && waited < timeout);
    void'(check(ready, $sformatf("%s: %0d replies queued on every port of %h", what, replies, ports)));
  endtask

  function void hold(logic [63:0] ports, bit on);
    for (int p = 0; p < env.num_ports; p++) if (ports[p]) env.endpoints[p].hold_replies = on;
  endfunction

  function int endpoint_credits(int port);
    return credits_held(env.endpoints[port].grant, env.endpoints[port].replies_sent);
  endfunction

  function int endpoint_in_flight(int port);
    return env.endpoints[port].window_seen - endpoint_credits(port);
  endfunction

endclass

// =============================================================================
// Model counterexample 5: back-to-back replies of one group beside an expiry
// =============================================================================

// Shape B reads a group in slots two cycles apart, so a read is never in
// flight at the next read slot and the overlap of the model cannot occur.
// The closest case is run instead: every port of group 0 replies in the same
// frame while a request on group 1 expires, with the expiry swept in steps of
// one cycle, and then with a reply on group 1 instead of the expiry, half of
// those rounds with the upstream reader held by the parent's credit.
class nsk_sc_staging_overlap extends nsk_sc_window_base;

  localparam int EXPIRY_PORT  = 7;
  localparam int OTHER_PORT   = 9;
  localparam int CREDIT_PORT  = 10;
  localparam int BASE_TIMEOUT = 1200;
  localparam int HOLD_FRAMES  = 300;

  logic [63:0]   group;
  longint        lead;
  int            offsets[int];

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_staging_overlap");
  endfunction

  // Reads on every port of group 0 with their replies held at the endpoints
  task group_reads(int round);
    nsk_sc_expect item;
    hold(group, 1);
    for (int p = 0; p < env.num_ports; p++) begin
      if (group[p]) read_port(p, 32'h0700_0000 + 32'h1000 * 32'(round) + 32'h10 * 32'(p), item);
    end
    wait_queued(group, 1, 4000, $sformatf("round %0d", round));
  endtask

  task release_at(longint cycle, logic [63:0] ports);
    void'(check(core_cycle <= cycle, $sformatf("release at cycle %0d not yet passed", cycle)));
    while (core_cycle < cycle) env.wait_cycles(1);
    hold(ports, 0);
  endtask

  // Release to the first reply body at the hub's input pins
  task calibrate();
    longint start;
    longint body;
    group_reads(0);
    start = core_cycle;
    hold(group, 0);
    wait_all(4000, "calibration round");
    body = pins.first_body(group, start);
    lead = body - start;
    void'(check(body > 0, "calibration reply reached the hub"));
    note($sformatf("%s: group 0 replies reach the hub %0d cycles after their release", name, lead));
  endtask

  // The expiry moves by one cycle per round against the replies
  task expiry_round(int round, int offset);
    nsk_sc_expect expired;
    longint       head;
    longint       body;
    longint       expiry;
    longint       spread;
    int           heads_before;
    write_timeout(BASE_TIMEOUT + offset);
    env.endpoints[EXPIRY_PORT].ignore_requests = 1;
    heads_before = pins.heads_on(EXPIRY_PORT);
    status_request(EXPIRY_PORT, SC_HOP_HUB, EXPIRY_PORT % env.num_domains, OP_READ, 32'h0780_0000 + 32'(4 * round), 0,
                   SC_ST_TIMEOUT, $sformatf("read of port %0d left to expire, round %0d", EXPIRY_PORT, round), expired);
    wait_heads(EXPIRY_PORT, heads_before + 1, 20000, $sformatf("round %0d", round));
    head = pins.last_head(EXPIRY_PORT);

    // Sent later, so that no read of the group is old enough to expire
    env.wait_cycles(200);
    group_reads(round);
    release_at(head + BASE_TIMEOUT - lead, group);
    wait_all(3 * BASE_TIMEOUT, $sformatf("expiry round %0d", round));
    body   = pins.first_body(group, head);
    spread = pins.body_spread(group, head);
    expiry = head + BASE_TIMEOUT + offset;
    offsets[int'(expiry - body)] = 1;
    void'(check(spread >= 0 && spread <= 4,
                $sformatf("round %0d: first replies of group 0 reached the hub within %0d cycles", round, spread)));
    void'(check(expired.final_status == SC_ST_TIMEOUT,
                $sformatf("round %0d: expired read ended with status %0d", round, expired.final_status)));
    env.wait_cycles(200);
  endtask

  // A reply on group 1 near the group 0 replies, and in half the rounds the
  // parent holds every credit of the uplink while they are written
  task reply_round(int round, int shift, bit starve);
    nsk_sc_expect item;
    logic [63:0]  other;
    longint       start;
    other = '0;
    other[OTHER_PORT] = 1'b1;
    if (starve) begin
      env.parent.free_delay = HOLD_FRAMES;
      block_port(CREDIT_PORT, 32'h0790_0000 + 32'h100 * 32'(round), 16, item);
      block_port(CREDIT_PORT, 32'h0798_0000 + 32'h100 * 32'(round), 16, item);
      while (env.parent.staged_free_at.size() < env.parent.window && core_cycle < item.issued + 20000)
        env.wait_cycles(2);
      void'(check(env.parent.staged_free_at.size() == env.parent.window,
                  $sformatf("round %0d: parent holds its whole window", round)));
    end
    hold(other, 1);
    read_port(OTHER_PORT, 32'h07A0_0000 + 32'(4 * round), item);
    group_reads(round);
    wait_queued(other, 1, 4000, $sformatf("round %0d", round));
    start = core_cycle + 8;
    if (shift < 0) begin
      release_at(start, other);
      release_at(start - 2 * shift, group);
    end else begin
      release_at(start, group);
      release_at(start + 2 * shift, other);
    end
    wait_all(8 * HOLD_FRAMES, $sformatf("reply round %0d", round));
    env.parent.free_delay = 2;
    env.wait_cycles(200);
  endtask

  virtual task run();
    bit ok;
    int stale;
    int timeouts;
    int low;
    int high;
    group = group_ports(0);
    fibers(group, 5.0);
    bring_up(ok);
    if (!ok) return;
    write_timeout(NORMAL_TIMEOUT);
    calibrate();
    for (int round = 1; round <= 40; round++) expiry_round(round, round - 9);
    low  = 1 << 30;
    high = -(1 << 30);
    foreach (offsets[d]) begin
      if (d < low) low = d;
      if (d > high) high = d;
    end
    note($sformatf("%s: expiry set from %0d to %0d cycles after the first group 0 reply at the pins", name, low, high));
    void'(check(offsets.size() == 40 && low <= 0 && high >= 16, "expiry swept over every cycle around the staging reads"));
    counter(SC_REG_TIMEOUTS, timeouts);
    void'(check(timeouts == 40, $sformatf("SC_TIMEOUTS %0d after 40 expiries", timeouts)));
    write_timeout(NORMAL_TIMEOUT);
    for (int round = 41; round <= 54; round++) reply_round(round, (round - 41) % 7 - 3, round >= 48);
    counter(SC_REG_STALE, stale);
    void'(check(stale == 0, $sformatf("SC_STALE %0d", stale)));
    final_report();
  endtask

endclass

// =============================================================================
// Shared link tags granted by weight on one port
// =============================================================================

// Requests of one port in the hub's domain FIFOs, as seen at the pins. A
// request joins its FIFO when its second body passes the upstream pins and
// leaves it when its head leaves on the port.
class nsk_sc_hub_fifo extends nsk_tb_listener;
  int num_ports;
  int port;
  int arrived[8];
  int left[8];
  bit head_valid;
  int head_domain;

  function new(int ports, int watched);
    num_ports  = ports;
    port       = watched;
    head_valid = 0;
    foreach (arrived[d]) arrived[d] = 0;
    foreach (left[d]) left[d] = 0;
  endfunction

  function int waiting(int domain);
    return arrived[domain] - left[domain];
  endfunction

  virtual function void rx_frame(int lane, logic [79:0] frame, realtime r);
    tb_dn_t fields;
    if (lane != num_ports) return;
    fields = dn_decode(frame);
    case (int'(fields.kind))
      DN_SC_HEAD: begin
        head_valid  = int'(fields.payload[34:29]) == port;
        head_domain = int'(fields.payload[22:20]);
      end
      DN_SC_BODY: begin
        if (head_valid && sc_body_index(fields.payload)) begin
          arrived[head_domain]++;
          head_valid = 0;
        end
      end
      default: ;
    endcase
  endfunction

  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
    tb_dn_t fields;
    if (lane != port) return;
    fields = dn_decode(frame);
    if (int'(fields.kind) == DN_SC_HEAD) left[int'(fields.payload[22:20])]++;
  endfunction
endclass

// One request of each contending domain is left unanswered by the endpoint,
// so every contender holds its reserved tag for the whole run and each later
// request of the port takes one of the two shared tags. Every request head at
// the port's pins then counts as one shared grant. The small build runs four
// contenders of weights 1, 3, 5 and 7, the large build two of weights 1 and 7.
//
// The shares hold only while every contender stays backlogged, because a
// domain FIFO that empties starts again at a deficit of 16. The parent's tags
// therefore go to the contender with the fewest requests not yet sent on the
// port, and the uplink is kept at 1 m, so that the replies and new requests
// in flight leave enough of the parent's tags in the hub's FIFOs.
class nsk_sc_reserve_weights extends nsk_sc_window_base;

  localparam int PORT = 1;

  int             contenders;
  int             quota;
  int             weight[8];
  int             total_weight;
  int             issued[8];
  longint         empty_cycles[8];
  longint         counted_cycles;
  bit             running;
  nsk_sc_hub_fifo fifo;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_reserve_weights");
    contenders   = (env.num_domains > 4) ? 2 : 4;
    quota        = contenders + 2;
    total_weight = 0;
    foreach (weight[d]) weight[d] = 0;
    for (int d = 0; d < contenders; d++) begin
      weight[d] = 1 + 6 * d / (contenders - 1);
      total_weight += weight[d];
    end
    foreach (issued[d]) issued[d] = 0;
    foreach (empty_cycles[d]) empty_cycles[d] = 0;
    counted_cycles = 0;
    running        = 0;
    fifo           = new(env.num_ports, PORT);
    monitor.add(fifo);
  endfunction

  // Requests of a domain sent by the parent and not yet sent on the port
  function int queued(int domain);
    return issued[domain] - fifo.left[domain];
  endfunction

  // Keeps the pool as full as the parent's rule allows, fewest queued first
  task keep_full();
    nsk_sc_expect item;
    int           domain;
    int           next;
    int           sent;
    sent = 0;
    next = 0;
    while (running) begin
      domain = next;
      for (int k = 1; k < contenders; k++) begin
        int d;
        d = (next + k) % contenders;
        if (queued(d) < queued(domain)) domain = d;
      end
      if (!offer_read(PORT, domain, 32'h0800_0000 + 32'(4 * sent), $sformatf("read %0d of domain %0d", sent, domain),
                      item)) begin
        env.wait_cycles(2);
      end else begin
        issued[domain]++;
        sent++;
        next = (domain + 1) % contenders;
      end
    end
  endtask

  // Cycles in which a contender's FIFO at the hub holds no request
  task watch_fifos();
    while (pins.counting) begin
      counted_cycles++;
      for (int d = 0; d < contenders; d++) if (fifo.waiting(d) <= 0) empty_cycles[d]++;
      env.wait_cycles(1);
    end
  endtask

  virtual task run();
    bit           ok;
    nsk_sc_expect anchor[8];
    int           rejects_before;
    int           rejects_after;
    int           total;
    int           worst_domain;
    real          share;
    real          target;
    real          deviation;
    real          worst;
    int           frames;
    longint       deadline;
    fibers(64'd1 << PORT, 1.0);
    rx_fiber[env.up_lane].set_length(1.0, 0.0);
    tx_fiber[env.up_lane].set_length(1.0, 0.0);
    bring_up(ok);
    if (!ok) return;
    frames = plusarg_int("frames", 20000);
    counter(SC_REG_REJECTS, rejects_before);
    for (int d = 0; d < contenders; d++) domain_weight(d, weight[d]);
    port_ctrl(PORT, 8'((1 << contenders) - 1), quota);

    // Reserved tags held for the run. The parent's own timer is stopped too,
    // because it would end the held reads and reset the uplink.
    write_timeout(0);
    env.parent.timeout_frames = 0;
    env.endpoints[PORT].ignore_requests = contenders;
    for (int d = 0; d < contenders; d++) begin
      status_request(PORT, SC_HOP_HUB, d, OP_READ, 32'h0810_0000 + 32'(4 * d), 0, SC_ST_TIMEOUT,
                     $sformatf("held read of domain %0d", d), anchor[d]);
      issued[d] = 1;
    end
    while (env.endpoints[PORT].requests_ignored < contenders && core_cycle < anchor[contenders-1].issued + 20000)
      env.wait_cycles(2);
    void'(check(env.endpoints[PORT].requests_ignored == contenders,
                $sformatf("%0d held reads reached the endpoint", contenders)));
    env.endpoints[PORT].reply_delay = 1;
    pins.watch_port = PORT;
    for (int d = 0; d < contenders; d++) pins.held[d] = 1;

    running = 1;
    fork
      keep_full();
    join_none
    env.wait_cycles(2000);
    pins.counting = 1;
    fork
      watch_fifos();
    join_none
    env.wait_cycles(2 * frames);
    pins.counting = 0;
    running = 0;

    // The held reads end by a timeout once the rest have completed
    deadline = core_cycle + 40000;
    while (open_requests.size() > contenders && core_cycle < deadline) env.wait_cycles(50);
    write_timeout(NORMAL_TIMEOUT);
    wait_all(40000, "held reads");
    env.parent.timeout_frames = 16000;

    total = 0;
    for (int d = 0; d < contenders; d++) total += pins.grants[d];
    worst        = 0.0;
    worst_domain = -1;
    for (int d = 0; d < contenders; d++) begin
      share     = total > 0 ? real'(pins.grants[d]) / total : 0.0;
      target    = real'(weight[d]) / real'(total_weight);
      deviation = 100.0 * (share > target ? share - target : target - share) / target;
      if (deviation > worst) begin
        worst        = deviation;
        worst_domain = d;
      end
      $display("FIGURE shared_tag_share_dom%0d grants=%0d weight=%0d share=%0.4f fifo_empty=%0.2f%%", d,
               pins.grants[d], weight[d], share,
               counted_cycles > 0 ? 100.0 * real'(empty_cycles[d]) / real'(counted_cycles) : 0.0);
    end
    void'(check(total > 0 && worst <= 3.0,
                $sformatf("shared tags of port %0d: domain %0d %0.2f%% off its weight share over %0d grants, limit 3%%",
                          PORT, worst_domain, worst, total)));
    void'(check(pins.most_held <= quota && pins.most_shared <= quota - contenders,
                $sformatf("port %0d held %0d tags and %0d shared at most, quota %0d", PORT, pins.most_held,
                          pins.most_shared, quota)));
    counter(SC_REG_REJECTS, rejects_after);
    void'(check(rejects_after == rejects_before,
                $sformatf("SC_REJECTS rose by %0d", rejects_after - rejects_before)));
    final_report();
  endtask

endclass

// =============================================================================
// Credit reset with the timeout off and its first ack lost
// =============================================================================

class nsk_sc_reset_no_timeout extends nsk_sc_window_base;

  localparam int PORT         = 3;
  localparam int REPEAT       = 4096;
  localparam int REPEAT_SLACK = 24;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_reset_no_timeout");
  endfunction

  virtual task run();
    bit            ok;
    nsk_sc_expect  item;
    nsk_sc_expect  waiting;
    longint        start;
    longint        gap;
    int            timeouts_before;
    int            timeouts_after;
    int            resets;
    sc_pin_event_t first;
    sc_pin_event_t second;
    longint        answered;
    first  = '{default: 0};
    second = '{default: 0};
    bring_up(ok);
    if (!ok) return;
    read_port(PORT, 32'h0900_0000, item);
    wait_all(20000, "read before the reset");
    counter(SC_REG_TIMEOUTS, timeouts_before);
    write_timeout(0);

    // Relock with the endpoint's first CREDIT_ACK broken
    env.endpoints[PORT].drop_acks = 1;
    start = core_cycle;
    env.relock(PORT, 100);
    while (pins.resets_on(PORT, start) == 0 && core_cycle < start + 40000) env.wait_cycles(2);
    void'(check(pins.resets_on(PORT, start) == 1, $sformatf("CREDIT_RESET on port %0d after its relock", PORT)));
    read_port(PORT, 32'h0900_0004, waiting);
    while (!waiting.done && core_cycle < start + 40000 + 2 * REPEAT) env.wait_cycles(1);
    answered = core_cycle;
    wait_all(20000, "read sent during the credit reset");
    env.wait_cycles(REPEAT);

    resets = pins.resets_on(PORT, start);
    void'(check(resets == 2, $sformatf("%0d CREDIT_RESET frames on port %0d, expected the first and one repeat", resets,
                                       PORT)));
    if (resets >= 2) begin
      foreach (pins.credit_resets[i]) begin
        if (pins.credit_resets[i].port != PORT || pins.credit_resets[i].cycle <= start) continue;
        if (first.cycle == 0) first = pins.credit_resets[i];
        else if (second.cycle == 0) second = pins.credit_resets[i];
      end
      gap = second.cycle - first.cycle;
      note($sformatf("%s: CREDIT_RESET at cycles %0d and %0d, %0d apart, identifiers %0d and %0d, bases %0d and %0d",
                     name, first.cycle, second.cycle, gap, first.id, second.id, first.credit, second.credit));
      void'(check(gap >= REPEAT && gap <= REPEAT + REPEAT_SLACK,
                  $sformatf("repeat %0d cycles after the first CREDIT_RESET, expected %0d", gap, REPEAT)));
      void'(check(first.id == second.id && first.credit == second.credit, "repeat keeps its identifier and base"));
      void'(check(waiting.done && answered > second.cycle,
                  $sformatf("read sent during the reset answered at cycle %0d, after the repeat", answered)));
    end
    void'(check(env.endpoints[PORT].acks_dropped == 1, "first CREDIT_ACK lost"));
    void'(check(waiting.final_status == SC_ST_OK, $sformatf("read during the reset ended with status %0d",
                                                            waiting.final_status)));
    counter(SC_REG_TIMEOUTS, timeouts_after);
    void'(check(timeouts_after == timeouts_before, $sformatf("SC_TIMEOUTS rose by %0d with the timeout off",
                                                             timeouts_after - timeouts_before)));

    // The port runs on every credit again
    write_timeout(NORMAL_TIMEOUT);
    for (int n = 0; n < 2 * env.reply_window; n++) read_port(PORT, 32'h0910_0000 + 32'(4 * n), item);
    wait_all(40000, "reads after the reset");
    final_report();
  endtask

endclass

// =============================================================================
// Reply staged just before its request expires
// =============================================================================

// The timeout is swept in steps of one cycle across the reply's arrival. A
// reply looked up before or in the cycle of the expiry is accepted, and a
// later one is stale. Which stale rounds had their reply staged before the
// expiry cannot be seen at the pins, so the sweep runs on both sides of the
// lookup by a margin.
class nsk_sc_expiry_lookup extends nsk_sc_window_base;

  localparam int PORT        = 8;
  localparam int REPLY_DELAY = 20;
  localparam int LOW         = -6;
  localparam int HIGH        = 28;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_expiry_lookup");
  endfunction

  virtual task run();
    bit           ok;
    nsk_sc_expect item;
    longint       head;
    longint       body;
    longint       start;
    int           round_trip;
    int           stale_before;
    int           stale_after;
    int           timeouts_before;
    int           timeouts_after;
    int           accepted;
    int           stale_rounds;
    int           failed_accepted;
    int           last_timeout;
    int           first_accept;
    int           round;
    bit           port_failed;
    fibers(64'd1 << PORT, 10.0);
    bring_up(ok);
    if (!ok) return;
    env.endpoints[PORT].reply_delay = REPLY_DELAY;
    write_timeout(NORMAL_TIMEOUT);

    // Request head out to reply body in, at the pins
    start = core_cycle;
    read_port(PORT, 32'h0A00_0000, item);
    wait_all(20000, "calibration read");
    head = pins.last_head(PORT);
    body = pins.first_body(64'd1 << PORT, head);
    round_trip = int'(body - head);
    void'(check(head > start && body > head, "calibration read seen at the pins"));
    note($sformatf("%s: request head to reply body %0d cycles at the pins", name, round_trip));

    accepted        = 0;
    stale_rounds    = 0;
    failed_accepted = 0;
    last_timeout    = LOW - 1;
    first_accept    = HIGH + 1;
    round           = 0;
    for (int offset = LOW; offset <= HIGH; offset++) begin
      round++;
      counter(SC_REG_STALE, stale_before);
      counter(SC_REG_TIMEOUTS, timeouts_before);
      write_timeout(round_trip + offset);
      start = core_cycle;
      read_port(PORT, 32'h0A10_0000 + 32'(4 * round), item);
      item.hub_may_end = 1;
      wait_all(20000, $sformatf("read with the timeout %0d cycles after its reply", offset));
      env.wait_cycles(400);
      counter(SC_REG_STALE, stale_after);
      counter(SC_REG_TIMEOUTS, timeouts_after);
      port_failed = pins.resets_on(PORT, start) > 0;
      note($sformatf("%s: timeout at reply %0d cycles, status %0d, SC_STALE +%0d, SC_TIMEOUTS +%0d, port failed %0d",
                     name, offset, item.final_status, stale_after - stale_before, timeouts_after - timeouts_before,
                     port_failed));
      if (item.final_status == SC_ST_OK) begin
        accepted++;
        if (offset < first_accept) first_accept = offset;
        if (port_failed) failed_accepted++;
        void'(check(stale_after == stale_before && timeouts_after == timeouts_before,
                    $sformatf("offset %0d: accepted reply left SC_STALE and SC_TIMEOUTS alone", offset)));
      end else begin
        stale_rounds++;
        last_timeout = offset;
        void'(check(item.final_status == SC_ST_TIMEOUT,
                    $sformatf("offset %0d: read ended with status %0d, expected OK or TIMEOUT", offset,
                              item.final_status)));
        void'(check(stale_after == stale_before + 1 && timeouts_after == timeouts_before + 1,
                    $sformatf("offset %0d: timed-out read raised SC_STALE by %0d and SC_TIMEOUTS by %0d", offset,
                              stale_after - stale_before, timeouts_after - timeouts_before)));
        void'(check(port_failed, $sformatf("offset %0d: port failed on the expiry", offset)));
      end
    end
    note($sformatf("%s: %0d rounds accepted (%0d of them with the port failing), %0d stale", name, accepted,
                   failed_accepted, stale_rounds));
    void'(check(last_timeout < first_accept, "one change from stale to accepted over the sweep"));
    void'(check(stale_rounds > 0 && accepted > 0, "the sweep crossed the lookup"));
    void'(check(failed_accepted >= 1, "a reply looked up in the cycle of the expiry was accepted and the port failed"));
    env.endpoints[PORT].reply_delay = 4;
    write_timeout(NORMAL_TIMEOUT);
    for (int n = 0; n < env.reply_window; n++) read_port(PORT, 32'h0A20_0000 + 32'(4 * n), item);
    wait_all(40000, "reads after the sweep");
    final_report();
  endtask

endclass

// =============================================================================
// Every port of one staging group at line rate on all 32 credits
// =============================================================================

// Each port starts with all 32 credits and 32 replies queued, and port 0
// has 64, so it runs out of credit with its whole window staged or on a 1 m
// fiber. The group takes 1.5 replies per cycle and drains 0.5.
class nsk_sc_staging_group extends nsk_sc_window_base;

  localparam int FULL_PORT = 0;
  localparam int LINE_RATE = 4;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_staging_group");
  endfunction

  function int reads_of(int port);
    return port == FULL_PORT ? 4 : 2;
  endfunction

  // Cycles from the first to the 32nd reply body of a port at the hub's pins
  function longint window_span(int port, longint after);
    longint first;
    int     count;
    first = -1;
    count = 0;
    foreach (pins.reply_bodies[i]) begin
      if (pins.reply_bodies[i].port != port || pins.reply_bodies[i].cycle <= after) continue;
      if (first < 0) first = pins.reply_bodies[i].cycle;
      if (++count == env.reply_window) return pins.reply_bodies[i].cycle - first;
    end
    return -1;
  endfunction

  virtual task run();
    bit           ok;
    nsk_sc_expect item;
    logic [63:0]  group;
    longint       start;
    longint       first;
    longint       last;
    longint       previous;
    longint       span;
    longint       heads_before;
    int           count;
    int           expected;
    int           values[3];
    int           gaps[int];
    group = group_ports(0);
    fibers(group, 1.0);
    bring_up(ok);
    if (!ok) return;
    write_timeout(NORMAL_TIMEOUT);

    // Every port queued, then released together
    hold(group, 1);
    expected = 0;
    for (int p = 0; p < env.num_ports; p++) begin
      if (!group[p]) continue;
      env.endpoints[p].most_in_flight = 0;
      for (int n = 0; n < reads_of(p); n++) begin
        block_port(p, 32'h0B00_0000 + 32'h1000 * 32'(p) + 32'h100 * 32'(n), 16, item);
        expected += 16;
      end
    end
    for (int p = 0; p < env.num_ports; p++) begin
      if (group[p]) wait_queued(64'd1 << p, 16 * reads_of(p), 20000, "staging group");
    end
    heads_before = replies.heads;
    replies.min_head_gap = 1 << 30;
    replies.last_head_cycle = -1;
    start = core_cycle;
    hold(group, 0);
    wait_all(40000, "replies of the whole group");

    for (int p = 0; p < env.num_ports; p++) begin
      if (!group[p]) continue;
      span = window_span(p, start);
      note($sformatf("%s: port %0d sent its first %0d replies in %0d cycles, %0d in flight at most", name, p,
                     env.reply_window, span, env.endpoints[p].most_in_flight));
      void'(check(span >= 0 && span <= LINE_RATE * (env.reply_window - 1) + 2,
                  $sformatf("port %0d: first %0d replies at line rate", p, env.reply_window)));
      void'(check(env.endpoints[p].grant_overruns == 0, $sformatf("port %0d granted beyond its window", p)));
      void'(check(pins.resets_on(p, start) == 0, $sformatf("port %0d failed while its group replied", p)));
    end
    void'(check(env.endpoints[FULL_PORT].most_in_flight == env.reply_window,
                $sformatf("port %0d ran out of credit with %0d replies in flight", FULL_PORT,
                          env.endpoints[FULL_PORT].most_in_flight)));

    // Every reply drained to the uplink
    count    = int'(replies.heads - heads_before);
    first    = -1;
    last     = -1;
    previous = -1;
    foreach (replies.replies[i]) begin
      if (replies.replies[i].cycle <= start) continue;
      if (first < 0) first = replies.replies[i].cycle;
      last = replies.replies[i].cycle;
      if (previous >= 0) gaps[int'(last - previous)] = gaps.exists(int'(last - previous)) ? gaps[int'(last - previous)] + 1 : 1;
      previous = last;
    end
    void'(check(count == expected, $sformatf("%0d reply heads upstream, %0d sent", count, expected)));
    void'(check(replies.min_head_gap == LINE_RATE, $sformatf("reply heads %0d cycles apart at least",
                                                             replies.min_head_gap)));
    note($sformatf("%s: %0d heads upstream, %0.2f cycles apart on average", name, count,
                   count > 1 ? real'(last - first) / (count - 1) : 0.0));
    foreach (gaps[g]) note($sformatf("%s: %0d head gaps of %0d cycles", name, gaps[g], g));
    counter(SC_REG_LINK_DOWNS, values[0]);
    counter(SC_REG_STALE, values[1]);
    counter(SC_REG_TIMEOUTS, values[2]);
    void'(check(values[0] == 0 && values[1] == 0 && values[2] == 0,
                $sformatf("SC_LINK_DOWNS %0d, SC_STALE %0d, SC_TIMEOUTS %0d", values[0], values[1], values[2])));
    final_report();
  endtask

endclass

// =============================================================================
// Downstream credit reset with a whole window of replies in flight
// =============================================================================

// Port 2 has a 100 m fiber and three 16-word block reads, and the other ports
// of its group reply at line rate beside it, so its staging drains slowly
// and every credit of the port is out. The reset is then caused by a timeout
// and, in a second round, by a relock.
class nsk_sc_window_reset extends nsk_sc_window_base;

  localparam int PORT  = 2;
  localparam int READS = 4;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_window_reset");
  endfunction

  // Block reads of the port first, then of the rest of the group, all held
  // until released together
  task load(int round, logic [63:0] group, output longint port_head, output longint group_head);
    nsk_sc_expect item;
    logic [63:0]  target;
    int           heads;
    target = '0;
    target[PORT] = 1'b1;
    heads = pins.heads_on(PORT);
    hold(group, 1);
    for (int n = 0; n < READS; n++) begin
      block_port(PORT, 32'h0C00_0000 + 32'h10_0000 * 32'(round) + 32'h100 * 32'(n), 16, item);
      item.hub_may_end = 1;
    end
    wait_heads(PORT, heads + 1, 20000, "port block reads");
    port_head = pins.last_head(PORT);
    env.wait_cycles(600);
    group_head = core_cycle;
    for (int p = 0; p < env.num_ports; p++) begin
      if (!group[p] || p == PORT) continue;
      for (int n = 0; n < 2; n++) block_port(p, 32'h0C80_0000 + 32'h10_0000 * 32'(round) + 32'h1000 * 32'(p) +
                                              32'h100 * 32'(n), 16, item);
    end
    wait_queued(group, 16 * 2, 20000, $sformatf("round %0d", round));
    wait_queued(target, 16 * READS, 20000, $sformatf("round %0d", round));
  endtask

  task wait_window(int round, output bit full);
    longint waited;
    waited = 0;
    while (endpoint_in_flight(PORT) < env.reply_window && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    full = endpoint_in_flight(PORT) == env.reply_window;
    void'(check(full, $sformatf("round %0d: port %0d has %0d replies in flight", round, PORT, endpoint_in_flight(PORT))));
  endtask

  function bit ack_after(longint start);
    foreach (pins.credit_acks[i]) if (pins.credit_acks[i].port == PORT && pins.credit_acks[i].cycle > start) return 1;
    return 0;
  endfunction

  // After the ack the endpoint holds the free entries and never more than
  // the window, and once the staging is empty it holds the whole window
  // A credit granted in the frame that starts a reset is not yet used when
  // CREDIT_RESET arrives, so a reset under traffic may find one fewer reply
  // in flight
  task after_ack(int round, longint start, int slack);
    longint waited;
    int     most;
    int     first_credit;
    int     base;
    waited = 0;
    while (!ack_after(start) && waited <= 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    void'(check(waited <= 20000, $sformatf("round %0d: CREDIT_ACK of port %0d", round, PORT)));
    base         = int'(env.endpoints[PORT].replies_sent);
    first_credit = -1;
    most         = 0;
    waited       = 0;
    while (waited < 4000) begin
      env.wait_cycles(1);
      waited++;
      if (first_credit < 0 && int'(env.endpoints[PORT].grant) != base) first_credit = endpoint_credits(PORT);
      if (endpoint_credits(PORT) > most) most = endpoint_credits(PORT);
    end
    note($sformatf("%s: round %0d, %0d replies in flight at the reset, %0d credits at the ack, %0d at most", name,
                   round, env.endpoints[PORT].in_flight_at_reset, first_credit, most));
    void'(check(env.endpoints[PORT].in_flight_at_reset >= env.reply_window - slack,
                $sformatf("round %0d: %0d replies in flight when CREDIT_RESET reached the endpoint, window %0d",
                          round, env.endpoints[PORT].in_flight_at_reset, env.reply_window)));
    void'(check(most <= env.reply_window && endpoint_credits(PORT) == env.reply_window,
                $sformatf("round %0d: endpoint holds %0d credits, %0d at most", round, endpoint_credits(PORT), most)));
    void'(check(env.endpoints[PORT].grant_overruns == 0, $sformatf("round %0d: grant beyond the window", round)));
  endtask

  task cause_round(int round, bit by_relock);
    logic [63:0]  group;
    nsk_sc_expect item;
    longint       port_head;
    longint       group_head;
    longint       start;
    bit           full;
    group = group_ports(0);
    write_timeout(by_relock ? NORMAL_TIMEOUT : 0);
    load(round, group, port_head, group_head);
    hold(group, 0);
    wait_window(round, full);
    start = core_cycle;

    // Only the port's own requests are old enough to expire
    if (by_relock) env.relock(PORT, 100);
    else write_timeout(int'((start - port_head + start - group_head) / 2));
    while (pins.resets_on(PORT, start) == 0 && core_cycle < start + 40000) env.wait_cycles(1);
    write_timeout(NORMAL_TIMEOUT);
    void'(check(pins.resets_on(PORT, start) > 0, $sformatf("round %0d: CREDIT_RESET on port %0d", round, PORT)));
    after_ack(round, start, by_relock ? 0 : 1);
    wait_all(80000, $sformatf("round %0d", round));
    void'(check(pins.toggles_on(PORT, start) == 1,
                $sformatf("round %0d: %0d new reset identifiers on port %0d, expected one", round,
                          pins.toggles_on(PORT, start), PORT)));
    for (int p = 0; p < env.num_ports; p++) begin
      if (group[p] && p != PORT)
        void'(check(pins.resets_on(p, start) == 0, $sformatf("round %0d: port %0d did not fail", round, p)));
    end

    // Every credit is back
    for (int n = 0; n < 2 * env.reply_window; n++) read_port(PORT, 32'h0CF0_0000 + 32'h1000 * 32'(round) + 32'(4 * n), item);
    wait_all(40000, $sformatf("round %0d: reads after the reset", round));
  endtask

  virtual task run();
    bit ok;
    int stale;
    fibers(group_ports(0), 1.0);
    fibers(64'd1 << PORT, 100.0);
    bring_up(ok);
    if (!ok) return;
    cause_round(1, 0);
    cause_round(2, 1);
    counter(SC_REG_STALE, stale);
    note($sformatf("%s: SC_STALE %0d after both rounds", name, stale));
    final_report();
  endtask

endclass

// =============================================================================
// Flood at 100 m with the parent's staging at its longest
// =============================================================================

// The parent frees a staged reply 17 frames after it arrives instead of 2,
// so its staging time is 19 frames and the credit loop of a 100 m uplink
// reaches the 64 frames that a window of 32 covers
class nsk_sc_flood_staging extends nsk_sc_uplink;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_flood_staging", 100.0);
  endfunction

  virtual task run();
    bit ok;
    start_up(ok);
    if (!ok) return;
    env.parent.free_delay = plusarg_int("parent_free_delay", 17);
    note($sformatf("%s: parent frees each staged reply %0d frames after it arrives", name, env.parent.free_delay));
    set_weights();
    flood_rise(plusarg_int("flood_frames", 3000), "parent_staging");
    finish_checks();
  endtask

endclass

`endif
