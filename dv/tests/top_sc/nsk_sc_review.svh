// =============================================================================
// nsk_sc_review.svh : uplink bursts, credit resets and reservation cases
// =============================================================================

`ifndef NSK_SC_REVIEW_SVH
`define NSK_SC_REVIEW_SVH

// =============================================================================
// Bursts of lost reply heads on the uplink during block reads
// =============================================================================

class nsk_sc_lost_uplink extends nsk_sc_base;

  localparam int PORT           = 1;
  localparam int TIMEOUT_CYCLES = 3000;
  localparam int PARENT_FRAMES  = 4000;
  localparam int BLOCK_WORDS    = 16;
  localparam int BLOCKS         = 3;
  localparam int WORDS_BEFORE   = 3;

  int            bursts_failed;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_lost_uplink");
    bursts_failed = 0;
  endfunction

  function int words_taken(int owner);
    int count;
    count = 0;
    foreach (env.parent.words[n]) if (env.parent.words[n].owner == owner) count++;
    return count;
  endfunction

  // Three block reads on the port. The parent loses the next k reply heads
  // once it holds three words of the first.
  task burst_round(int burst);
    nsk_sc_expect first_read;
    nsk_sc_expect item;
    int           failed_before;
    int           expected;
    longint       waited;
    failed_before = int'(failed);
    for (int n = 0; n < BLOCKS; n++) begin
      block_port(PORT, 32'h0200_0000 * 32'(burst) + 32'h1000 * 32'(n), BLOCK_WORDS, item);
      item.hub_may_end = 1;
      if (n == 0) first_read = item;
    end
    waited = 0;
    while (words_taken(first_read.index) < WORDS_BEFORE && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    void'(check(waited < 20000, $sformatf("burst %0d: the parent took three words", burst)));
    env.parent.drop_heads = burst;

    // A burst longer than the hub's credits is finished after the reset
    waited = 0;
    while (env.parent.drop_heads > 0 && waited < 8 * PARENT_FRAMES && !stalled) begin
      if (open_requests.size() == 0) begin
        read_port(PORT, 32'h0200_0000 * 32'(burst) + 32'h8000 + 32'(4 * waited), item);
        item.hub_may_end = 1;
      end
      env.wait_cycles(20);
      waited += 20;
    end
    void'(check(env.parent.drop_heads == 0,
                $sformatf("burst %0d: %0d heads still to lose", burst, env.parent.drop_heads)));
    env.parent.drop_heads = 0;
    wait_all(6 * PARENT_FRAMES, $sformatf("uplink burst %0d", burst));
    wait_parent_idle(6 * PARENT_FRAMES);

    block_port(PORT, 32'h0200_0000 * 32'(burst) + 32'h0000_F000, BLOCK_WORDS, item);
    wait_all(4 * PARENT_FRAMES, $sformatf("clean block read after uplink burst %0d", burst));
    void'(check(item.final_status == SC_ST_OK && env.parent.requests[item.index].reply.status == 4'(SC_ST_OK) &&
                words_taken(item.index) == BLOCK_WORDS,
                $sformatf("burst %0d: clean block read took %0d words at the parent", burst,
                          words_taken(item.index))));

    expected = nsk_ref_pkg::nsk_ref_sc::burst_status(burst, env.reply_window);
    void'(check(env.parent.requests[first_read.index].ended_here &&
                int'(env.parent.requests[first_read.index].reply.status) == expected &&
                words_taken(first_read.index) == WORDS_BEFORE,
                $sformatf("burst %0d: first block read ended at the parent with status %0d after %0d words, expected %0d after %0d",
                          burst, env.parent.requests[first_read.index].reply.status,
                          words_taken(first_read.index), expected, WORDS_BEFORE)));
    note($sformatf("%s: burst %0d, %0d heads lost, first read status %0d, parent resets %0d", name, burst,
                   env.parent.heads_dropped, env.parent.requests[first_read.index].reply.status,
                   env.parent.credit_resets));
    if (int'(failed) != failed_before) bursts_failed++;
  endtask

  // Every request ended at the parent and its credit reset acknowledged
  task wait_parent_idle(longint timeout);
    longint waited;
    bit     open;
    waited = 0;
    do begin
      open = !env.parent.counting;
      foreach (env.parent.requests[index]) if (!env.parent.requests[index].done) open = 1;
      if (open) begin
        env.wait_cycles(50);
        waited += 50;
      end
    end while (open && waited < timeout);
    void'(check(!open, "parent idle and counting after the burst"));
  endtask

  virtual task run();
    bit ok;
    bring_up(ok);
    if (!ok) return;
    write_reg(SC_REG_TIMEOUT, 32'(TIMEOUT_CYCLES));
    env.parent.timeout_frames = PARENT_FRAMES;
    env.parent.keep_words     = 1;
    parent_view               = 1;
    for (int burst = 1; burst <= env.reply_window + 1; burst++) burst_round(burst);
    note($sformatf("%s: window %0d, %0d of %0d bursts failed", name, env.reply_window, bursts_failed,
                   env.reply_window + 1));
    void'(check(env.parent.window_overruns == 0, "parent staging never overran"));
    void'(check(model.final_check() == 0, "replies against the reference model"));
    void'(check(replies.link.final_check() == 0, "uplink grant counts and sequence numbers"));
    check_parent();
  endtask

endclass

// =============================================================================
// Credit reset from the parent with a whole window of replies in flight
// =============================================================================

class nsk_sc_parent_window extends nsk_sc_base;

  localparam int HOLD_FRAMES = 600;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_parent_window");
  endfunction

  virtual task run();
    bit           ok;
    nsk_sc_expect item;
    longint       waited;
    int           staged_at_ack;
    int           resets;
    tx_fiber[env.up_lane].set_length(100.0, 0.0);
    rx_fiber[env.up_lane].set_length(100.0, 0.0);
    bring_up(ok);
    if (!ok) return;
    env.parent.keep_words = 1;
    parent_view           = 1;

    // The parent holds every entry, so the hub spends its window and then
    // waits with replies still on the fiber
    env.parent.free_delay = HOLD_FRAMES;
    for (int p = 0; p < 4; p++) begin
      block_port(p, 32'h0300_0000 + 32'h100 * 32'(p), 16, item);
      item.hub_may_end = 1;
    end
    waited = 0;
    while (env.parent.staged_free_at.size() < env.reply_window / 2 && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    void'(check(waited < 20000, "replies reached the parent"));
    resets = int'(env.parent.credit_resets);
    env.parent.credit_reset_pending = 1;
    env.wait_cycles(4 * HOLD_FRAMES);
    staged_at_ack = env.parent.staged_most;
    env.parent.free_delay = 2;

    waited = 0;
    while (!env.parent.counting && waited < 40000) begin
      env.wait_cycles(50);
      waited += 50;
    end
    void'(check(env.parent.counting && env.parent.credit_resets == resets + 1,
                "parent credit reset acknowledged"));
    void'(check(staged_at_ack == env.reply_window,
                $sformatf("parent staged %0d replies at most, the whole window is %0d", staged_at_ack,
                          env.reply_window)));
    wait_all(20000, "block reads across the reset");

    // Every credit is back: twice the window in a row
    for (int n = 0; n < 2 * env.reply_window; n++) read_port(n % env.num_ports, 32'h0310_0000 + 32'(4 * n), item);
    wait_all(40000, "reads after the reset");
    void'(check(env.parent.window_overruns == 0 && env.parent.lost_replies == 0,
                $sformatf("parent: %0d replies beyond the window, %0d lost", env.parent.window_overruns,
                          env.parent.lost_replies)));
    void'(check(model.final_check() == 0, "replies against the reference model"));
    void'(check(replies.link.final_check() == 0, "uplink grant counts and sequence numbers"));
    check_parent();
  endtask

endclass

// =============================================================================
// Endpoints that keep fewer replies in flight than they are granted
// =============================================================================

class nsk_sc_few_credits extends nsk_sc_base;

  localparam int LIMIT = 4;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_few_credits");
  endfunction

  task block_round(int round);
    nsk_sc_expect item;
    for (int p = 0; p < env.num_ports; p++) begin
      block_port(p, 32'h0400_0000 + 32'h0010_0000 * 32'(round) + 32'h100 * 32'(p), 16, item);
      block_port(p, 32'h0480_0000 + 32'h0010_0000 * 32'(round) + 32'h100 * 32'(p), 16, item);
    end
    wait_all(60000, $sformatf("block reads, round %0d", round));
  endtask

  virtual task run();
    bit          ok;
    logic [31:0] value;
    int          most;
    longint      waits;
    longint      overruns;
    bring_up(ok);
    if (!ok) return;
    for (int p = 0; p < env.num_ports; p += 2) env.endpoints[p].credit_limit = LIMIT;
    block_round(0);
    block_round(1);

    most     = 0;
    waits    = 0;
    overruns = 0;
    for (int p = 0; p < env.num_ports; p += 2) begin
      if (env.endpoints[p].most_in_flight > most) most = env.endpoints[p].most_in_flight;
      waits += env.endpoints[p].credit_waits;
    end
    void'(check(most <= LIMIT && waits > 0,
                $sformatf("limited endpoints kept at most %0d replies in flight, waited %0d times", most, waits)));

    // No count drifted: the same endpoints use their whole window again
    for (int p = 0; p < env.num_ports; p += 2) env.endpoints[p].credit_limit = 0;
    block_round(2);
    most = 0;
    for (int p = 0; p < env.num_ports; p += 2) begin
      if (env.endpoints[p].most_in_flight > most) most = env.endpoints[p].most_in_flight;
    end
    foreach (env.endpoints[p]) overruns += env.endpoints[p].grant_overruns;
    void'(check(most > LIMIT && most <= env.reply_window,
                $sformatf("endpoints back on every credit kept up to %0d replies in flight", most)));
    void'(check(overruns == 0, $sformatf("%0d grants more than a window ahead", overruns)));
    read_reg(SC_REG_TIMEOUTS, value);
    void'(check(value[15:0] == 16'h0, $sformatf("SC_TIMEOUTS %0d", value[15:0])));
    read_reg(SC_REG_LINK_DOWNS, value);
    void'(check(value[15:0] == 16'h0, $sformatf("SC_LINK_DOWNS %0d", value[15:0])));
    read_reg(SC_REG_STALE, value);
    void'(check(value[15:0] == 16'h0, $sformatf("SC_STALE %0d", value[15:0])));
    final_report();
  endtask

endclass

// =============================================================================
// SC-1: reserved and shared use of the parent and the hub never drift
// =============================================================================

class nsk_sc_reserve_drift extends nsk_sc_base;

  localparam int SLOW_FRAMES = 1500;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_reserve_drift");
  endfunction

  task wait_done(nsk_sc_expect item, bit at_parent, string what);
    longint waited;
    waited = 0;
    while (!(at_parent ? env.parent.requests[item.index].done : item.done) && waited < 40000) begin
      env.wait_cycles(1);
      waited++;
    end
    void'(check(waited < 40000, what));
  endtask

  task rejects(output int count);
    logic [31:0] value;
    read_reg(SC_REG_REJECTS, value);
    count = int'(value[15:0]);
  endtask

  // Domain 2 fills every shared tag the parent allows on one slow port
  task fill_domain(int port, int domain, output int sent);
    nsk_sc_expect item;
    int           index;
    sent = 0;
    forever begin
      item = new(-1, $sformatf("fill read %0d of domain %0d", sent, domain));
      item.add(SC_ST_OK, endpoint_value(port, 32'h0500_0000 + 32'(4 * sent)), 1);
      index = env.parent.send_request(6'(port), 6'(SC_HOP_HUB), 3'(domain), 4'(OP_READ),
                                      32'h0500_0000 + 32'(4 * sent), 0);
      if (index < 0) break;
      item.index  = index;
      item.tag    = int'(env.parent.requests[index].request.tag);
      item.gen    = int'(env.parent.requests[index].request.gen);
      item.issued = core_cycle;
      item.sent_status = item.status;
      item.sent_data   = item.data;
      item.sent_known  = item.data_known;
      item.model_request = new(domain, port, item.tag, item.gen, core_cycle / 2);
      item.model_request.add_reply(SC_ST_OK, item.data[0], 1);
      model.expect_request(item.model_request);
      open_requests.push_back(item);
      all_requests.push_back(item);
      by_index[index] = item;
      sent++;
    end
  endtask

  // Random requests of every domain, with the parent's tag release late by
  // up to the given frames after the final reply reaches it
  task random_phase(int frames, int delay);
    nsk_sc_expect item;
    longint       stop_at;
    int           port;
    env.parent.release_delay = delay;
    stop_at = core_cycle + 2 * longint'(frames);
    while (core_cycle < stop_at && !stalled) begin
      port = $urandom_range(env.num_ports - 1, 0);
      if ($urandom_range(3, 0) == 0) block_port(port, 32'($urandom) & 32'h00FF_FFF0, 4, item);
      else read_port(port, 32'($urandom) & 32'h00FF_FFFC, item);
      env.wait_cycles($urandom_range(6, 1));
    end
    wait_all(60000, $sformatf("random phase, release up to %0d frames late", delay));
    env.parent.release_delay = 0;
  endtask

  virtual task run();
    bit           ok;
    nsk_sc_expect first;
    nsk_sc_expect second;
    nsk_sc_expect third;
    int           rejects_before;
    int           rejects_after;
    int           filled;
    int           shared_limit;
    tx_fiber[env.up_lane].set_length(100.0, 0.0);
    rx_fiber[env.up_lane].set_length(100.0, 0.0);
    bring_up(ok);
    if (!ok) return;
    rejects(rejects_before);

    // V, then W while V's final reply is on the uplink, then Z once V has
    // reached the parent
    read_port(1, 32'h0510_0000, first);
    wait_done(first, 0, "V answered at the hub's upstream pins");
    void'(check(!env.parent.requests[first.index].done, "V not yet at the parent when W is sent"));
    read_port(1, 32'h0510_0004, second);
    wait_done(first, 1, "V reached the parent");
    env.endpoints[1].reply_delay = SLOW_FRAMES;
    read_port(1, 32'h0510_0008, third);
    wait_done(second, 1, "W completed");

    // Domain 2 takes its reserved tag and every shared one the parent has
    env.endpoints[2].reply_delay = SLOW_FRAMES;
    set_port(2, 1, 0, 16);
    fill_domain(2, 2, filled);
    shared_limit = 16 - env.num_domains;
    void'(check(filled == shared_limit + 1,
                $sformatf("domain 2 sent %0d requests beside Z, expected its reserved one and %0d shared", filled,
                          shared_limit)));
    wait_all(8 * SLOW_FRAMES, "Z and the fill of domain 2");
    env.endpoints[1].reply_delay = 4;
    env.endpoints[2].reply_delay = 4;
    set_port(2, 1, 0, 4);
    rejects(rejects_after);
    void'(check(rejects_after == rejects_before,
                $sformatf("SC_REJECTS rose by %0d in the drift case", rejects_after - rejects_before)));

    random_phase(plusarg_int("frames", 20000), 40);
    rejects(rejects_after);
    void'(check(rejects_after == rejects_before,
                $sformatf("SC_REJECTS rose by %0d with late releases at the parent", rejects_after - rejects_before)));
    void'(check(env.parent.requests_held_most <= 16,
                $sformatf("parent held %0d requests toward the hub at most", env.parent.requests_held_most)));
    final_report();
  endtask

endclass

// =============================================================================
// SC-3: credit reset from the parent with 16 orphans sent downstream
// =============================================================================

// Reply bodies arriving at the hub from the endpoints
class nsk_sc_arrivals extends nsk_tb_listener;
  int     num_ports;
  longint last_body_cycle;
  longint bodies;

  function new(int ports);
    num_ports       = ports;
    last_body_cycle = -1;
    bodies          = 0;
  endfunction

  virtual function void rx_frame(int lane, logic [79:0] frame, realtime r);
    tb_up_t fields;
    if (lane >= num_ports) return;
    fields = up_decode(frame);
    if (!is_reply_body(fields.kind)) return;
    last_body_cycle = core_cycle;
    bodies++;
  endfunction
endclass

class nsk_sc_parent_orphans extends nsk_sc_base;

  localparam int TIMEOUT_CYCLES = 3000;
  localparam int SLOW_FRAMES    = 700;
  localparam int BOUND_CYCLES   = TIMEOUT_CYCLES + 40;

  nsk_sc_arrivals arrivals;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_parent_orphans");
    arrivals = new(env.num_ports);
    monitor.add(arrivals);
  endfunction

  virtual task run();
    bit           ok;
    nsk_sc_expect item;
    int           port;
    int           rejects_before;
    logic [31:0]  value;
    longint       seen_before;
    longint       reset_cycle;
    longint       ack_cycle;
    longint       bodies_before;
    longint       messages_before;
    longint       waited;
    int           acks_before;
    int           round_trip;
    bring_up(ok);
    if (!ok) return;
    write_reg(SC_REG_TIMEOUT, 32'(TIMEOUT_CYCLES));
    read_reg(SC_REG_REJECTS, value);
    rejects_before = int'(value[15:0]);
    env.parent.keep_words = 1;
    parent_view           = 1;

    // Sixteen reads, four per domain, all held by slow endpoints
    seen_before = 0;
    foreach (env.endpoints[p]) begin
      env.endpoints[p].reply_delay = SLOW_FRAMES;
      seen_before += env.endpoints[p].requests_seen;
    end
    for (int n = 0; n < 16; n++) begin
      port = (n % env.num_domains) + env.num_domains * ((n / env.num_domains) % 2);
      item = new(-1, $sformatf("orphan read %0d of port %0d", n, port));
      item.add(SC_ST_OK, endpoint_value(port, 32'h0600_0000 + 32'(4 * n)), 1);
      item.hub_may_end = 1;
      send(port, SC_HOP_HUB, port % env.num_domains, OP_READ, 32'h0600_0000 + 32'(4 * n), 0, item);
    end
    waited = 0;
    do begin
      longint seen;
      seen = 0;
      foreach (env.endpoints[p]) seen += env.endpoints[p].requests_seen;
      if (seen - seen_before >= 16) break;
      env.wait_cycles(10);
      waited += 10;
    end while (waited < 20000);
    void'(check(waited < 20000, "all 16 requests reached their endpoints"));

    // The parent loses its lane from the hub, ends the 16 with
    // ST_LINK_DOWN and sends CREDIT_RESET until it is answered
    acks_before     = int'(replies.acks);
    bodies_before   = arrivals.bodies;
    messages_before = env.parent.reset_messages;
    tx_fiber[env.up_lane].inject(12);
    waited = 0;
    while (env.parent.counting && waited < 4000) begin
      env.wait_cycles(2);
      waited += 2;
    end
    reset_cycle = core_cycle;
    void'(check(!env.parent.counting, "parent started its credit reset"));
    waited = 0;
    while (!env.parent.counting && waited < 4 * BOUND_CYCLES) begin
      env.wait_cycles(2);
      waited += 2;
    end
    void'(check(env.parent.counting, "parent credit reset acknowledged"));
    ack_cycle = replies.acks > acks_before ? replies.ack_cycles[acks_before] : -1;

    // The last orphan leaves when its reply reaches the hub
    round_trip = int'((tx_fiber[env.up_lane].delay + rx_fiber[env.up_lane].delay) / T_CORE) + 16;
    note($sformatf("%s: reset at cycle %0d, last orphan reply at the hub at %0d, first ack at %0d, %0d CREDIT_RESET messages",
                   name, reset_cycle, arrivals.last_body_cycle, ack_cycle, env.parent.reset_messages - messages_before));
    void'(check(arrivals.bodies - bodies_before >= 16 && ack_cycle > arrivals.last_body_cycle,
                $sformatf("first CREDIT_ACK at cycle %0d, last orphan reply at the hub at cycle %0d, %0d replies",
                          ack_cycle, arrivals.last_body_cycle, arrivals.bodies - bodies_before)));
    void'(check(ack_cycle >= 0 && ack_cycle - reset_cycle <= BOUND_CYCLES + round_trip,
                $sformatf("CREDIT_ACK %0d cycles after the reset, bound %0d plus a round trip of %0d",
                          ack_cycle - reset_cycle, BOUND_CYCLES, round_trip)));
    void'(check(env.parent.reset_messages - messages_before > 1,
                $sformatf("%0d CREDIT_RESET messages before the ack", env.parent.reset_messages - messages_before)));

    // A new request of domain 0 finds its reserved entry
    foreach (env.endpoints[p]) env.endpoints[p].reply_delay = 4;
    read_port(0, 32'h0610_0000, item);
    wait_all(20000, "request after the orphans");
    void'(check(item.final_status == SC_ST_OK, $sformatf("new request of domain 0 ended with status %0d",
                                                          item.final_status)));
    read_reg(SC_REG_REJECTS, value);
    void'(check(int'(value[15:0]) == rejects_before,
                $sformatf("SC_REJECTS rose by %0d", int'(value[15:0]) - rejects_before)));
    void'(check(model.final_check() == 0, "replies against the reference model"));
    void'(check(replies.link.final_check() == 0, "uplink grant counts and sequence numbers"));
    check_parent();
  endtask

endclass

`endif
