// =============================================================================
// nsk_sc_tests.svh : slow-control tests at the top level
// =============================================================================

`ifndef NSK_SC_TESTS_SVH
`define NSK_SC_TESTS_SVH

// =============================================================================
// Writes read back, errors made at once, and unpaced replies
// =============================================================================

class nsk_sc_writes extends nsk_sc_base;

  // A reply takes two frames, so back-to-back heads are four cycles apart
  localparam int LINE_RATE_GAP = 4;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_writes");
  endfunction

  // Writes to every endpoint and to the hub, then reads of the same places
  task write_round(int round);
    nsk_sc_expect item;
    logic [31:0]  addr;
    logic [31:0]  value;
    for (int p = 0; p < env.num_ports; p++) begin
      addr = 32'h0030_0000 * 32'(round + 1) + 32'h100 * 32'(p);
      write_port(p, addr, $urandom, item);
      write_port(p, addr + 32'h1, $urandom, item);
    end
    value = 32'h0000_0400 | 32'(round);
    item  = new(-1, "hub write of IRQ_ENABLE");
    item.add(SC_ST_OK, 32'h0, 0);
    send(SC_HOP_HUB, SC_HOP_HUB, env.num_domains - 1, OP_WRITE, 32'(SC_REG_IRQ_ENABLE), value, item);
    wait_all(40000, "writes");

    for (int p = 0; p < env.num_ports; p++) begin
      addr = 32'h0030_0000 * 32'(round + 1) + 32'h100 * 32'(p);
      block_port(p, addr, 2, item);
    end
    item = new(-1, "hub read of IRQ_ENABLE");
    item.add(SC_ST_OK, value, 1);
    send(SC_HOP_HUB, SC_HOP_HUB, env.num_domains - 1, OP_READ, 32'(SC_REG_IRQ_ENABLE), 0, item);
    wait_all(40000, "reads after the writes");
    read_reg(SC_REG_IRQ_ENABLE, value);
    void'(check(value == (32'h0000_0400 | 32'(round)), $sformatf("IRQ_ENABLE reads %08h over APB", value)));
  endtask

  virtual task run();
    bit           ok;
    nsk_sc_expect item;
    logic [31:0]  value;
    int           rejects;
    bring_up(ok);
    if (!ok) return;
    write_round(0);

    // Errors made by the hub at once: operations the registers do not have,
    // the last bad hop, a disabled port and a fenced one
    rejects = 0;
    for (int op = 4; op < 16; op += 5) begin
      status_request(SC_HOP_HUB, SC_HOP_HUB, 0, op, 32'(REG_ID), 0, SC_ST_BAD_OP,
                     $sformatf("hub request with operation %0d", op), item);
    end
    status_request(62, SC_HOP_HUB, 0, OP_READ, 32'h10, 0, SC_ST_BAD_ROUTE, "request to hop 62", item);
    rejects++;
    set_port(3, 0, 0, 4);
    status_request(3, SC_HOP_HUB, 3 % env.num_domains, OP_READ, 32'h30, 0, SC_ST_PORT_DOWN,
                   "read of disabled port 3", item);
    rejects++;
    set_port(5, 1, 1, 4);
    status_request(5, SC_HOP_HUB, 5 % env.num_domains, OP_WRITE, 32'h30, 1, SC_ST_PORT_DOWN,
                   "write to fenced port 5", item);
    rejects++;
    wait_all(20000, "errors made at once");
    void'(check(!written[5].exists(32'h30) && !env.endpoints[5].registers.exists(32'h30),
                "the write to the fenced port never reached it"));
    set_port(3, 1, 0, 4);
    set_port(5, 1, 0, 4);
    read_port(3, 32'h31, item);
    read_port(5, 32'h30, item);
    wait_all(20000, "ports back");
    read_reg(SC_REG_REJECTS, value);
    void'(check(value[15:0] >= 16'(rejects), $sformatf("SC_REJECTS %0d after %0d rejected routes and ports",
                                                        value[15:0], rejects)));

    // The former pace register is unmapped, over APB and in band
    env.apb.read(SC_REG_OLD_PACE, value, ok);
    void'(check(!ok, "APB read of the former REPLY_PACE offset raises PSLVERR"));
    status_request(SC_HOP_HUB, SC_HOP_HUB, 0, OP_READ, 32'(SC_REG_OLD_PACE), 0, SC_ST_ADDR_ERROR,
                   "hub read of the former REPLY_PACE offset", item);
    wait_all(20000, "read of the unmapped offset");

    // Block reads fill the buffer, and the heads leave at line rate
    replies.min_head_gap = 1 << 30;
    replies.last_head_cycle = -1;
    for (int p = 0; p < env.num_ports; p++) block_port(p, 32'h0050_0000 + 32'h100 * 32'(p), 8, item);
    wait_all(80000, "unpaced block reads");
    void'(check(replies.min_head_gap == LINE_RATE_GAP,
                $sformatf("reply heads at least %0d cycles apart under a backlog, line rate is %0d",
                          replies.min_head_gap, LINE_RATE_GAP)));
    write_round(1);
    read_reg(SC_REG_TIMEOUTS, value);
    void'(check(value[15:0] == 16'h0, $sformatf("SC_TIMEOUTS %0d", value[15:0])));
    read_reg(SC_REG_STALE, value);
    void'(check(value[15:0] == 16'h0, $sformatf("SC_STALE %0d", value[15:0])));
    final_report();
  endtask

endclass

// =============================================================================
// Timeouts, a late reply on quota 1, link loss and the credit reset after it
// =============================================================================

class nsk_sc_timeout extends nsk_sc_base;

  localparam int TIMEOUT_CYCLES = 3000;
  localparam int BOUND_CYCLES   = TIMEOUT_CYCLES + 40;

  // The bound runs from admission to the write into the reply buffer. The
  // pins add the request's assembly and admission before it and the reader
  // and upstream lane after it, which on an otherwise quiet hub stay well
  // within this margin.
  localparam int PIN_MARGIN     = 64;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_timeout");
  endfunction

  task counter(logic [11:0] addr, output int value);
    logic [31:0] data;
    read_reg(addr, data);
    value = int'(data[15:0]);
  endtask

  function int finals_with(int status, int first);
    int count;
    count = 0;
    for (int i = first; i < all_requests.size(); i++) if (all_requests[i].final_status == status) count++;
    return count;
  endfunction

  // Cycles from the last request frame at the hub's input to its final
  // reply head at up_tx_word
  function real completion_cycles(nsk_sc_expect item);
    realtime arrival;
    arrival = env.parent.requests[item.index].t_last_frame + rx_fiber[env.up_lane].delay + T_CORE +
              40.0 * T_UI + D_DES;
    return (item.final_time - arrival) / T_CORE;
  endfunction

  function void check_bounds(int first);
    real cycles;
    for (int i = first; i < all_requests.size(); i++) begin
      if (!all_requests[i].done) continue;
      cycles = completion_cycles(all_requests[i]);
      void'(check(cycles <= real'(BOUND_CYCLES + PIN_MARGIN),
                  $sformatf("%s ended with status %0d after %0.0f cycles, bound %0d plus %0d at the pins",
                            all_requests[i].what, all_requests[i].final_status, cycles, BOUND_CYCLES,
                            PIN_MARGIN)));
    end
  endfunction

  // A silent port: every request ends with ST_TIMEOUT, counted per request
  task silent_port(int port);
    nsk_sc_expect first;
    nsk_sc_expect second;
    logic [31:0]  irq_status;
    int           timeouts_before;
    int           timeouts_after;
    int           start;
    counter(SC_REG_TIMEOUTS, timeouts_before);
    start = all_requests.size();
    env.endpoints[port].mode = EP_SILENT;
    status_request(port, SC_HOP_HUB, port % env.num_domains, OP_READ, 32'h40, 0, SC_ST_TIMEOUT,
                   $sformatf("read of silent port %0d", port), first);
    status_request(port, SC_HOP_HUB, port % env.num_domains, OP_READ, 32'h44, 0, SC_ST_TIMEOUT,
                   $sformatf("second read of silent port %0d", port), second);
    wait_all(4 * TIMEOUT_CYCLES, "silent port");
    check_bounds(start);
    counter(SC_REG_TIMEOUTS, timeouts_after);
    void'(check(timeouts_after - timeouts_before == 2,
                $sformatf("SC_TIMEOUTS rose by %0d for two timed-out requests", timeouts_after - timeouts_before)));
    read_reg(SC_REG_IRQ_STATUS, irq_status);
    void'(check(irq_status[SC_IRQ_TIMEOUT], $sformatf("SC_TIMEOUT raised, IRQ_STATUS %08h", irq_status)));
    write_reg(SC_REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // The port answers again after its credit reset
    env.endpoints[port].mode = EP_NORMAL;
    read_port(port, 32'h48, first);
    wait_all(4 * TIMEOUT_CYCLES, "silent port back");
    void'(check(env.endpoints[port].ack_sent, $sformatf("port %0d endpoint got CREDIT_RESET", port)));
  endtask

  // A port that keeps answering other reads must not hold off the timeout of
  // the one it dropped
  task dropped_request(int port);
    nsk_sc_expect dropped;
    nsk_sc_expect item;
    int           timeouts_before;
    int           timeouts_after;
    int           start;
    longint       waited;
    counter(SC_REG_TIMEOUTS, timeouts_before);
    start = all_requests.size();
    env.endpoints[port].ignore_requests = 1;
    status_request(port, SC_HOP_HUB, port % env.num_domains, OP_READ, 32'h80, 0, SC_ST_TIMEOUT,
                   $sformatf("read of port %0d that its endpoint drops", port), dropped);
    waited = 0;
    while (!dropped.done && waited < 3 * BOUND_CYCLES && !stalled) begin
      env.wait_cycles(200);
      waited += 200;
      read_port(port, 32'h84 + 32'(4 * (waited / 200)), item);
      item.hub_may_end = 1;
    end
    wait_all(4 * TIMEOUT_CYCLES, "dropped request");
    void'(check(dropped.final_status == SC_ST_TIMEOUT,
                $sformatf("dropped read ended with status %0d under traffic", dropped.final_status)));
    check_bounds(start);
    counter(SC_REG_TIMEOUTS, timeouts_after);
    void'(check(timeouts_after - timeouts_before == finals_with(SC_ST_TIMEOUT, start),
                $sformatf("SC_TIMEOUTS rose by %0d for %0d requests ended with ST_TIMEOUT",
                          timeouts_after - timeouts_before, finals_with(SC_ST_TIMEOUT, start))));
    read_port(port, 32'hC0, item);
    wait_all(4 * TIMEOUT_CYCLES, "port answers after the dropped request");
  endtask

  // Quota 1: a reply that comes after its request timed out must not be
  // taken for the next request on the port (DR-4). The port has a 100 m
  // fiber, and the endpoint starts its reply about 8 frames after the hub's
  // timer expires, so the reply is on its way before the CREDIT_RESET that
  // follows the timeout reaches the endpoint.
  task late_reply(int port);
    nsk_sc_expect late;
    nsk_sc_expect next;
    int           stale_before;
    int           stale_after;
    int           timeouts_before;
    int           timeouts_after;
    int           fiber_frames;
    int           start;
    counter(SC_REG_STALE, stale_before);
    counter(SC_REG_TIMEOUTS, timeouts_before);
    start = all_requests.size();
    set_port(port, 1, 0, 1);
    fiber_frames = int'(tx_fiber[port].delay / (2.0 * T_CORE)) + 2;
    env.endpoints[port].reply_delay = TIMEOUT_CYCLES / 2 + 8 - (fiber_frames + 6);
    status_request(port, SC_HOP_HUB, port % env.num_domains, OP_READ, 32'h50, 0, SC_ST_TIMEOUT,
                   $sformatf("read of port %0d answered after the timeout", port), late);
    wait_all(2 * TIMEOUT_CYCLES, "late reply timeout");
    env.endpoints[port].reply_delay = 4;
    read_port(port, 32'h54, next);
    wait_all(4 * TIMEOUT_CYCLES, "request after the late reply");
    check_bounds(start);
    counter(SC_REG_STALE, stale_after);
    counter(SC_REG_TIMEOUTS, timeouts_after);
    void'(check(stale_after - stale_before == 1, $sformatf("SC_STALE rose by %0d for the late reply",
                                                           stale_after - stale_before)));
    void'(check(timeouts_after - timeouts_before == 1,
                $sformatf("SC_TIMEOUTS rose by %0d for one timed-out request", timeouts_after - timeouts_before)));
    set_port(port, 1, 0, 4);
  endtask

  // Link loss with requests outstanding, then relock and full credit
  task link_loss(int port);
    nsk_sc_expect item;
    int           link_downs_before;
    int           link_downs_after;
    int           start;
    bit           ok;
    counter(SC_REG_LINK_DOWNS, link_downs_before);
    start = all_requests.size();
    env.endpoints[port].reply_delay = 400;
    for (int n = 0; n < 3; n++) begin
      status_request(port, SC_HOP_HUB, port % env.num_domains, OP_READ, 32'h60 + 32'(4 * n), 0,
                     SC_ST_LINK_DOWN, $sformatf("read %0d of port %0d before its link loss", n, port), item);
    end
    env.wait_cycles(200);
    serdes[port].drop_lock();
    wait_all(2000, "link loss");
    check_bounds(start);
    counter(SC_REG_LINK_DOWNS, link_downs_after);
    void'(check(link_downs_after - link_downs_before == 3,
                $sformatf("SC_LINK_DOWNS rose by %0d for three requests", link_downs_after - link_downs_before)));
    env.wait_cycles(100);
    serdes[port].restore_lock();
    env.endpoints[port].reply_delay = 4;
    env.wait_lanes_up(60000, ok);
    void'(check(ok, $sformatf("port %0d up after its relock", port)));

    // Twice the window of reads in a row, which needs every credit back (R-2)
    start = all_requests.size();
    for (int n = 0; n < 2 * env.reply_window; n++) read_port(port, 32'h70 + 32'(4 * n), item);
    wait_all(4 * TIMEOUT_CYCLES, "after the relock");
    check_bounds(start);
  endtask

  virtual task run();
    bit ok;
    tx_fiber[4].set_length(100.0, 0.0);
    rx_fiber[4].set_length(100.0, 0.0);
    bring_up(ok);
    if (!ok) return;
    write_reg(SC_REG_TIMEOUT, 32'(TIMEOUT_CYCLES));
    write_reg(SC_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    silent_port(2);
    dropped_request(8);
    late_reply(4);
    link_loss(6);
    final_report();
  endtask

endclass

// =============================================================================
// Bit errors on every link under request load, with relocks and equalization
// changes (DR-3)
// =============================================================================

class nsk_sc_errors extends nsk_sc_base;

  localparam real LINK_BER = 1.25e-4;

  bit errors_on;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_errors");
  endfunction

  // Scheduled update of one port, 200 frames ahead of the hub's count
  task eq_update(int port, int depth);
    logic [31:0] count_lo;
    logic [31:0] count_hi;
    longint      at_frame;
    read_reg(12'h028, count_lo);
    read_reg(12'h02C, count_hi);
    at_frame = {count_hi[15:0], count_lo} + 200;
    write_reg(12'h080, 32'(port));
    write_reg(12'h084, at_frame[31:0]);
    write_reg(12'h088, {16'h0, at_frame[47:32]});
    write_reg(12'h08C, {1'b1, 23'h0, 2'b0, 6'(depth)});
  endtask

  // Relocks and equalization changes while replies are in flight
  task disturb(longint window);
    env.wait_cycles(window / 10);
    eq_update(7, 8);
    env.wait_cycles(window / 5);
    env.relock(3, 100);
    env.wait_cycles(window / 5);
    eq_update(7, 2);
    env.wait_cycles(window / 5);
    env.relock(9, 60);
    env.wait_cycles(window / 10);
    // A reply lost on the uplink makes the parent reset the credits, and a
    // reset taken just before the relock leaves the hub no credit for all of
    // it. The uplink therefore runs without errors up to the relock.
    if (plusarg_int("reset_in_relock", 0) != 0) begin
      uplink_errors(0);
      wait_hub_credit(20000);
      slow_replies(5);
    end
    env.relock(env.up_lane, 80);
    if (plusarg_int("reset_in_relock", 0) != 0) begin
      if (errors_on) uplink_errors(1);
      reset_in_relock();
    end
  endtask

  // Bit errors on both directions of the uplink
  function void uplink_errors(bit on);
    tx_fiber[env.up_lane].ber = on ? LINK_BER : 0.0;
    rx_fiber[env.up_lane].ber = on ? LINK_BER : 0.0;
  endfunction

  // The hub counts after its last CREDIT_ACK and holds a credit of the
  // parent's latest grant
  task wait_hub_credit(longint timeout);
    longint start;
    bit     ready;
    start = core_cycle;
    ready = 0;
    while (!ready && core_cycle < start + timeout) begin
      ready = replies.link.counting &&
              nsk_ref_pkg::nsk_ref_link::credits(replies.link.grant, replies.link.sent) > 0;
      if (!ready) env.wait_cycles(10);
    end
    void'(check(ready, "hub counting with a credit before the upstream relock"));
  endtask

  // Reads whose replies come back 400 frames later, so that the hub has
  // replies to send while its upstream lane relocks
  task slow_replies(int port);
    nsk_sc_expect item;
    int           delay;
    int           seen;
    longint       start;
    delay = env.endpoints[port].reply_delay;
    seen  = env.endpoints[port].requests_seen;
    start = core_cycle;
    env.endpoints[port].reply_delay = 400;
    for (int n = 0; n < 4; n++) begin
      read_port(port, 32'h0B00_0000 + 32'(4 * n), item);
      item.hub_may_end = 1;
    end
    while (env.endpoints[port].requests_seen < seen + 4 && core_cycle < start + 4000) env.wait_cycles(10);
    env.endpoints[port].reply_delay = delay;
  endtask

  // CREDIT_RESET from the parent every 200 cycles until the hub's upstream
  // lane is UP again. The frames pass CRC at the pins, but a lane in ALIGN,
  // PHASE or CHECK passes nothing to the core, so the hub takes only those
  // that arrive once it is UP and goes on sending replies before.
  task reset_in_relock();
    logic [31:0] status;
    bit          ok;
    longint      start;
    longint      last_reset;
    longint      pins_before;
    longint      core_before;
    longint      heads_before;
    int          sent;
    start        = core_cycle;
    last_reset   = -1;
    sent         = 0;
    pins_before  = replies.pin_resets;
    core_before  = replies.core_resets;
    heads_before = replies.heads;
    status       = '0;
    while (core_cycle < start + 40000) begin
      env.apb.read(lane_reg(env.up_lane, env.num_ports, PORT_STATUS), status, ok);
      if (ok && status[2:0] == 3'(LANE_UP_STATE)) break;
      if (last_reset < 0 || core_cycle - last_reset >= 200) begin
        env.parent.credit_reset_pending = 1;
        last_reset = core_cycle;
        sent++;
      end
      env.wait_cycles(20);
    end
    note($sformatf("%s: %0d CREDIT_RESET sent in the upstream relock, %0d good at the pins, %0d taken, %0d reply heads",
                   name, sent, replies.pin_resets - pins_before, replies.core_resets - core_before,
                   replies.heads - heads_before));
    void'(check(ok && status[2:0] == 3'(LANE_UP_STATE), "upstream lane UP again after its relock"));
    void'(check(replies.pin_resets - pins_before > replies.core_resets - core_before,
                "a CREDIT_RESET passed CRC at the upstream pins while the upstream lane was not UP"));
    void'(check(replies.heads > heads_before, "reply heads sent while the upstream lane was not UP"));
  endtask

  virtual task run();
    bit           ok;
    int           frames;
    longint       stop_at;
    int           port;
    nsk_sc_expect item;
    logic [31:0]  value;
    bring_up(ok);
    if (!ok) return;
    frames = plusarg_int("frames", 50000);

    // Short timeouts free the tags of lost requests sooner. The parent's
    // must exceed the hub's plus the drain of the reply buffer.
    write_reg(SC_REG_TIMEOUT, 32'd1500);
    env.parent.timeout_frames = 3000;
    env.parent.keep_words     = 1;
    parent_view               = 1;

    // About one frame in 200 corrupted in each direction of every link
    for (int lane = 0; lane <= env.num_ports; lane++) begin
      tx_fiber[lane].ber = LINK_BER;
      rx_fiber[lane].ber = LINK_BER;
    end
    errors_on = 1;
    note($sformatf("%s: bit errors on every link for %0d frames", name, frames));

    // Reads and block reads to random ports; each may also end in a timeout
    // or a link loss made by the hub
    stop_at = core_cycle + 2 * longint'(frames);
    fork
      disturb(2 * longint'(frames));
    join_none
    while (core_cycle < stop_at && !stalled) begin
      port = $urandom_range(env.num_ports - 1, 0);
      if ($urandom_range(3, 0) == 0) block_port(port, 32'($urandom) & 32'h00FF_FFF0, 3, item);
      else read_port(port, 32'($urandom) & 32'h00FF_FFFF, item);
      item.hub_may_end = 1;
      env.wait_cycles($urandom_range(12, 4));
    end
    errors_on = 0;
    for (int lane = 0; lane <= env.num_ports; lane++) begin
      tx_fiber[lane].ber = 0.0;
      rx_fiber[lane].ber = 0.0;
    end
    wait_all(60000, "after the errors");

    // Throughput recovers: every port answers a full window again
    env.wait_lanes_up(60000, ok);
    void'(check(ok, "every lane up after the errors"));
    for (int p = 0; p < env.num_ports; p++) begin
      for (int n = 0; n < env.reply_window; n++) read_port(p, 32'h0A00_0000 + 32'h10 * 32'(p) + 32'(n), item);
    end
    wait_all(40000, "recovery");
    read_reg(SC_REG_TIMEOUTS, value);
    note($sformatf("%s: %0d requests completed by timeout, %0d flipped bits on port 0, %0d on the uplink", name,
                   value[15:0], tx_fiber[0].flips + rx_fiber[0].flips,
                   tx_fiber[env.up_lane].flips + rx_fiber[env.up_lane].flips));
    read_reg(lane_reg(7, env.num_ports, CAL_PORT_EQ), value);
    void'(check(value[5:0] == 6'd2, $sformatf("port 7 PORT_EQ %08h after the decrease", value)));
    wait_parent(2000);
    final_report_errors();
  endtask

  // Under errors a request may end early with a status made by the hub, so
  // only its final reply and the data of the words that came are checked
  function void final_report_errors();
    void'(check(unmatched == 0 && wrong == 0,
                $sformatf("%0d replies matched no request, %0d were wrong", unmatched, wrong)));
    void'(check(replies.orphan_bodies == 0 && replies.lost_heads == 0 && replies.split_replies == 0,
                $sformatf("%0d reply bodies without a head, %0d heads without a body, %0d split",
                          replies.orphan_bodies, replies.lost_heads, replies.split_replies)));
    void'(check(env.parent.window_overruns == 0,
                $sformatf("parent: %0d replies beyond its window", env.parent.window_overruns)));
    void'(check(model.final_check() == 0, "replies against the reference model"));
    void'(check(replies.link.final_check() == 0, "uplink grant counts and sequence numbers"));
    check_parent();
    $display("%s: %0d requests, %0d replies matched", name, all_requests.size(), matched);
  endfunction

endclass

`include "nsk_sc_lost_burst.svh"
`include "nsk_sc_follow_pair.svh"
`include "nsk_sc_admit.svh"

`endif
