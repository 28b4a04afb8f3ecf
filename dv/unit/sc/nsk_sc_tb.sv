// =============================================================================
// nsk_sc_tb.sv : slow-control forwarder and merger testbench
// =============================================================================

`timescale 1ns / 1ps

module nsk_sc_tb;
  import nsk_pkg::*;

`ifdef NSK_SMALL_BUILD
  localparam int NUM_PORTS = SMALL_NUM_PORTS;
  localparam int NUM_DOMAINS = SMALL_NUM_DOMAINS;
  localparam int REPLY_WORDS = SMALL_REPLY_WORDS;
  localparam int REPLY_WINDOW = SMALL_REPLY_WINDOW;
`else
  localparam int NUM_PORTS = LARGE_NUM_PORTS;
  localparam int NUM_DOMAINS = LARGE_NUM_DOMAINS;
  localparam int REPLY_WORDS = LARGE_REPLY_WORDS;
  localparam int REPLY_WINDOW = LARGE_REPLY_WINDOW;
`endif

  localparam int CELL_W = $clog2(REPLY_WORDS / 2);
  localparam int UP_WINDOW = 32;
  localparam int NUM_TAGS = 16;

  // ===========================================================================
  // Clock, reset, frame timing
  // ===========================================================================

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;
  always #6.25 clk_core = !clk_core;

  longint unsigned cycle = 0;
  longint unsigned frame_no = 0;
  longint unsigned watchdog_limit = 4_000_000;
  logic            phase = 1'b0;

  always @(posedge clk_core) begin
    cycle <= cycle + 1;
    phase <= !phase;
    if (phase) frame_no <= frame_no + 1;
    if (cycle > watchdog_limit) begin
      $display("FAIL watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // ===========================================================================
  // Interfaces and units
  // ===========================================================================

  nsk_cfg_if #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) cfg ();
  nsk_lane_rx_if up_rx ();
  nsk_dn_rx_if #(.NUM_PORTS(NUM_PORTS)) dn_rx ();
  nsk_time_if ftime ();
  nsk_member_if #(.NUM_PORTS(NUM_PORTS)) member ();
  nsk_scdn_if #(.NUM_PORTS(NUM_PORTS)) scdn ();
  nsk_sc_alloc_if #(.NUM_PORTS(NUM_PORTS)) alloc ();
  nsk_inband_if inband ();
  nsk_upreply_if upreply ();
  nsk_credit_if #(.NUM_PORTS(NUM_PORTS)) credit ();
  nsk_stat_if #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) stat ();

  nsk_sc_fwd #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .CELL_W     (CELL_W)
  ) u_fwd (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .cfg       (cfg),
      .up_rx     (up_rx),
      .dn_rx     (dn_rx),
      .ftime     (ftime),
      .member    (member),
      .scdn      (scdn),
      .alloc     (alloc),
      .inband    (inband),
      .stat      (stat)
  );

  nsk_sc_merge #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .REPLY_WORDS (REPLY_WORDS),
      .REPLY_WINDOW(REPLY_WINDOW),
      .CELL_W      (CELL_W)
  ) u_merge (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .cfg       (cfg),
      .up_rx     (up_rx),
      .dn_rx     (dn_rx),
      .alloc     (alloc),
      .scdn      (scdn),
      .upreply   (upreply),
      .credit    (credit),
      .stat      (stat)
  );

  assign ftime.sel = phase;

  // ===========================================================================
  // Test knobs
  // ===========================================================================

  int errors = 0;
  int seed = 1;
  int take_pct = 100;  // arbiter takes an offered downstream frame
  int up_take_pct = 100;  // upstream lane takes an offered reply frame
  int dn_err_ppm = 0;  // frame errors toward the endpoints
  int up_err_ppm = 0;  // frame errors on reply lanes
  int parent_err_ppm = 0;  // frame errors toward the hub
  int ep_delay_max = 4;  // endpoint answer delay in frames
  bit errors_expected = 1'b0;  // any request may end in a hub-made status
  bit relock_req                                                          [NUM_PORTS];
  bit lost_req                                                            [NUM_PORTS];
  bit ep_silent                                                           [NUM_PORTS];
  bit ep_no_flush                                                         [NUM_PORTS];
  int ep_extra_delay                                                      [NUM_PORTS];
  int ep_drop                                                             [NUM_PORTS];
  int ep_lose_heads                                                       [NUM_PORTS];
  int ep_pass_heads                                                       [NUM_PORTS];
  int ep_lose_bodies                                                      [NUM_PORTS];
  int ep_lose_acks                                                        [NUM_PORTS];
  int ep_credit_cap                                                       [NUM_PORTS];
  int ep_wire_delay                                                       [NUM_PORTS];
  int parent_lose_frames = 0;  // upstream reply frames lost in a row
  bit parent_loss_expected = 1'b0;  // a lost reply or parent timeout is allowed
  int parent_repeat_frames = 600;  // CREDIT_RESET repeat of the parent
  int parent_timeout_frames = 12000;  // the parent's own request timer
  bit parent_orphans_left = 1'b0;  // the last parent reset gave up requests

  function automatic bit chance_ppm(int ppm);
    return ppm > 0 && ($urandom % 1_000_000) < ppm;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR %0t cycle %0d: %s", $time, cycle, msg);
  endtask

  // ===========================================================================
  // Reference data
  // ===========================================================================

  function automatic logic [31:0] ep_data(int port, logic [31:0] addr);
    return (32'(port) * 32'h9E37_79B1) ^ addr ^ 32'h5A5A_0000;
  endfunction

  function automatic logic [31:0] reg_data(logic [11:0] addr);
    return {20'hC0FFE, addr};
  endfunction

  // ===========================================================================
  // Register model on the in-band path
  // ===========================================================================

  logic [11:0] reg_q_addr   [$];
  logic        reg_q_write  [$];
  int          reg_wait = 0;

  assign inband.req_ready = (cycle % 3) != 0;

  always @(posedge clk_core) begin
    inband.resp_valid <= 1'b0;
    if (!rst_core_n) begin
      reg_q_addr.delete();
      reg_q_write.delete();
    end else begin
      if (inband.req_valid && inband.req_ready) begin
        reg_q_addr.push_back(inband.req.addr);
        reg_q_write.push_back(inband.req.write);
        reg_wait = 2 + $urandom % 3;
      end
      if (reg_q_addr.size() > 0) begin
        if (reg_wait > 0) begin
          reg_wait--;
        end else begin
          logic [11:0] a;
          logic        w;
          a = reg_q_addr.pop_front();
          w = reg_q_write.pop_front();
          inband.resp_valid <= 1'b1;
          inband.resp.error <= (a >= 12'hF00);
          inband.resp.rdata <= w ? 32'd0 : reg_data(a);
        end
      end
    end
  end

  // ===========================================================================
  // Endpoint models, one per port, written from the specification
  // ===========================================================================

  typedef struct {
    logic [TAG_W-1:0]     tag;
    logic [GEN_W-1:0]     gen;
    logic [DOM_IDX_W-1:0] domain;
    sc_op_e               op;
    logic [31:0]          addr;
    logic [31:0]          data;
    int                   words;
    int                   next_word;
    longint unsigned      ready_frame;
  } ep_req_t;

  typedef struct {
    up_kind_e        kind;
    logic [21:0]     payload;
    longint unsigned due_frame;
  } up_out_t;

  ep_req_t                  ep_pend            [NUM_PORTS] [$];
  up_out_t                  ep_out             [NUM_PORTS] [$];
  up_out_t                  ep_wire            [NUM_PORTS] [$];
  logic    [CREDIT_W-1:0]   ep_sent            [NUM_PORTS];
  logic    [CREDIT_W-1:0]   ep_seen            [NUM_PORTS];
  logic    [   SEQ_W-1:0]   ep_seq             [NUM_PORTS];
  logic                     ep_last_id         [NUM_PORTS];
  bit                       ep_synced          [NUM_PORTS];
  int                       ep_asm             [NUM_PORTS];
  sc_req_t                  ep_asm_req         [NUM_PORTS];
  int                       ep_replies         [NUM_PORTS];
  int                       ep_resets_seen     [NUM_PORTS];
  longint unsigned          ep_reset_cycle     [NUM_PORTS] [$];
  longint unsigned          ep_head_cycle      [NUM_PORTS];
  longint unsigned          ep_first_head      [NUM_PORTS];
  bit                       lane_up            [NUM_PORTS];
  longint unsigned          arrival            [logic [31:0]];

  // Arbiter: one downstream frame per port per frame. The take decisions are
  // made at the falling edge, so a test that changes a take rate at a rising
  // edge never races the units.
  int                       accept_roll        [NUM_PORTS];
  bit                       accept_now         [NUM_PORTS];

  always @(negedge clk_core) begin
    for (int p = 0; p < NUM_PORTS; p++) accept_now[p] <= accept_roll[p] < take_pct;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_take
    assign scdn.taken[p] = phase && scdn.valid[p] && accept_now[p];
  end

  // A far end holds no credit after its own reset until it takes a CREDIT_RESET
  task automatic ep_reset(int p);
    ep_pend[p].delete();
    ep_out[p].delete();
    ep_wire[p].delete();
    ep_sent[p]    = '0;
    ep_seen[p]    = '0;
    ep_seq[p]     = '0;
    ep_last_id[p] = 1'b0;
    ep_synced[p]  = 1'b0;
    ep_asm[p]     = 0;
  endtask

  function automatic int ep_credits(int p);
    return int'(CREDIT_W'(ep_seen[p] - ep_sent[p]));
  endfunction

  // Shared link tags in use at the far end: its requests less the domains of
  // the mask with one. The far end sees every request later and every release
  // earlier than the hub, so this never exceeds the hub's own count.
  function automatic int ep_shared_use(int p);
    bit held[NUM_DOMAINS];
    int n;
    n = ep_pend[p].size();
    foreach (held[d]) held[d] = 1'b0;
    foreach (ep_pend[p][k]) held[int'(ep_pend[p][k].domain)] = 1'b1;
    foreach (held[d]) if (held[d] && cfg.port[p].dmask[d]) n--;
    return n;
  endfunction

  function automatic int shared_limit_of(int p);
    int quota;
    int members;
    quota   = (cfg.port[p].quota == 0) ? 1 : int'(cfg.port[p].quota);
    members = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) members += cfg.port[p].dmask[d];
    return (quota > members) ? quota - members : 0;
  endfunction

  // A downstream frame that passed CRC reaches the endpoint
  task automatic ep_receive(int p, dn_kind_e kind, logic [DN_PAYLOAD_W-1:0] payload,
                            logic [CREDIT_W-1:0] count);
    ep_seen[p] = count;
    case (kind)
      DN_KIND_CREDIT_RESET: begin
        ep_resets_seen[p]++;
        ep_reset_cycle[p].push_back(cycle);
        if (payload[33:0] != '0) fail($sformatf("port %0d: CREDIT_RESET payload %h", p, payload));
        if (!ep_synced[p] || payload[34] != ep_last_id[p]) begin
          ep_last_id[p] = payload[34];
          ep_synced[p]  = 1'b1;
          if (!ep_no_flush[p]) ep_pend[p].delete();
          ep_sent[p] = count;
          ep_seq[p]  = '0;
        end
        if (ep_lose_acks[p] > 0) begin
          ep_lose_acks[p]--;
        end else begin
          ep_out[p].push_back('{kind: UP_KIND_CREDIT_ACK, payload: {payload[34], 21'd0},
                              due_frame: 0});
        end
      end
      DN_KIND_SC_HEAD: begin
        ep_asm[p]                 = 1;
        ep_head_cycle[p]          = cycle;
        if (ep_first_head[p] == 0) ep_first_head[p] = cycle;
        ep_asm_req[p].domain      = payload[22:20];
        ep_asm_req[p].tag         = payload[19:16];
        ep_asm_req[p].gen         = payload[15:14];
        ep_asm_req[p].op          = sc_op_e'(payload[13:10]);
        ep_asm_req[p].addr[31:22] = payload[9:0];
        // Route (hop1, 63) with hop1 = 63 in these tests
        if (payload[34:29] != 6'd63 || payload[28:23] != 6'd63) begin
          fail($sformatf("port %0d: forwarded route %0d,%0d", p, payload[34:29], payload[28:23]));
        end
      end
      DN_KIND_SC_BODY: begin
        if (ep_asm[p] == 1 && !payload[34]) begin
          ep_asm[p]                 = 2;
          ep_asm_req[p].addr[21:0]  = payload[33:12];
          ep_asm_req[p].data[31:20] = payload[11:0];
        end else if (ep_asm[p] == 2 && payload[34]) begin
          ep_req_t r;
          ep_asm[p] = 0;
          if (payload[13:0] != '0) fail($sformatf("port %0d: body 1 padding %h", p, payload[13:0]));
          r.tag         = ep_asm_req[p].tag;
          r.gen         = ep_asm_req[p].gen;
          r.domain      = ep_asm_req[p].domain;
          r.op          = ep_asm_req[p].op;
          r.addr        = ep_asm_req[p].addr;
          r.data        = {ep_asm_req[p].data[31:20], payload[33:14]};
          r.words       = (r.op == OP_READ_BLOCK) ? int'(r.data[3:0]) + 1 : 1;
          r.next_word   = 0;
          r.ready_frame = frame_no + 64'($urandom % (ep_delay_max + 1)) + 64'(ep_extra_delay[p]);
          arrival[r.addr] = frame_no;
          if (ep_drop[p] > 0) begin
            ep_drop[p]--;
          end else begin
            ep_pend[p].push_back(r);
            // A far end that keeps requests over a credit reset holds more
            // than the hub counts
            if (!ep_no_flush[p] && ep_shared_use(p) > shared_limit_of(p)) begin
              fail($sformatf("port %0d: %0d shared tags in use, limit %0d", p, ep_shared_use(p),
                             shared_limit_of(p)));
            end
          end
        end else begin
          ep_asm[p] = 0;
        end
      end
      default: ;
    endcase
  endtask

  // The endpoint starts one reply while (G - S) mod 64 lies between 1 and 32,
  // and a capped endpoint keeps fewer replies unreturned
  task automatic ep_start_reply(int p);
    int i;
    if (ep_silent[p] || !ep_synced[p] || ep_out[p].size() != 0) return;
    if (ep_credits(p) < 1 || ep_credits(p) > REPLY_WINDOW) return;
    if (REPLY_WINDOW - ep_credits(p) >= ep_credit_cap[p]) return;
    i = -1;
    foreach (ep_pend[p][k]) begin
      if (i < 0 && ep_pend[p][k].ready_frame <= frame_no) i = k;
    end
    if (i < 0) return;
    begin
      ep_req_t     r;
      logic [31:0] d;
      sc_status_e  st;
      r  = ep_pend[p][i];
      d  = (r.op == OP_WRITE) ? 32'd0 : ep_data(p, r.addr + 32'(4 * r.next_word));
      st = (r.next_word + 1 < r.words) ? ST_OK_MORE : ST_OK;
      ep_out[p].push_back('{kind: UP_KIND_REPLY_HEAD,
                          payload: {r.tag, r.gen, ep_seq[p], st, d[31:24]}, due_frame: 0});
      ep_out[p].push_back('{kind: up_kind_e'({1'b1, d[23:22]}), payload: d[21:0], due_frame: 0});
      ep_sent[p] = ep_sent[p] + 1'b1;
      ep_seq[p]  = ep_seq[p] + 1'b1;
      ep_replies[p]++;
      if (st == ST_OK) begin
        ep_pend[p].delete(i);
      end else begin
        ep_pend[p][i].next_word++;
      end
    end
  endtask

  // Port lanes: every frame each endpoint receives one downstream frame and
  // sends one upstream frame, through a wire of ep_wire_delay frames
  always @(posedge clk_core) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      dn_rx.eof[p]    <= 1'b0;
      dn_rx.sof[p]    <= 1'b0;
      dn_rx.relock[p] <= 1'b0;
      dn_rx.lost[p]   <= 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (relock_req[p]) dn_rx.relock[p] <= 1'b1;
      if (lost_req[p]) dn_rx.lost[p] <= 1'b1;
      relock_req[p] = 1'b0;
      lost_req[p]   = 1'b0;
    end
    if (rst_core_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (phase) begin
          accept_roll[p] <= $urandom % 100;
          if (lane_up[p] && !chance_ppm(dn_err_ppm)) begin
            if (scdn.taken[p]) begin
              ep_receive(p, scdn.frame[p].kind, scdn.frame[p].payload, credit.count[p]);
            end else begin
              ep_receive(p, DN_KIND_IDLE, '0, credit.count[p]);
            end
          end
          ep_start_reply(p);
        end else begin
          up_frame_t f;
          up_out_t   o;
          bit        lose;
          f    = '0;
          lose = chance_ppm(up_err_ppm);
          dn_rx.sof[p] <= lane_up[p];
          o = '{kind: UP_KIND_IDLE, payload: '0, due_frame: frame_no + 64'(ep_wire_delay[p])};
          if (ep_out[p].size() != 0) begin
            up_out_t e;
            e           = ep_out[p].pop_front();
            o.kind      = e.kind;
            o.payload   = e.payload;
          end
          ep_wire[p].push_back(o);
          if (ep_wire[p][0].due_frame <= frame_no) begin
            o         = ep_wire[p].pop_front();
            f.kind    = o.kind;
            f.payload = o.payload;
            // Bursts of lost reply frames
            if (o.kind == UP_KIND_REPLY_HEAD && ep_lose_heads[p] > 0) begin
              if (ep_pass_heads[p] > 0) begin
                ep_pass_heads[p]--;
              end else begin
                ep_lose_heads[p]--;
                lose = 1'b1;
              end
            end
            if (o.kind[UP_KIND_BODY_BIT] && ep_lose_bodies[p] > 0) begin
              ep_lose_bodies[p]--;
              lose = 1'b1;
            end
          end
          dn_rx.frame[p]  <= f;
          dn_rx.eof[p]    <= lane_up[p];
          dn_rx.crc_ok[p] <= !lose;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_up
    assign dn_rx.up[p] = lane_up[p];
  end

  // ===========================================================================
  // Parent model: requests, replies and credits of the upstream link
  // ===========================================================================

  typedef struct {
    bit               busy;
    logic [GEN_W-1:0] gen;
    int               domain;
    int               hop0;
    sc_op_e           op;
    logic [31:0]      addr;
    int               words;
    int               next_word;
    sc_status_e       expect_final;  // for completions made by the hub
    bit               expect_data;
    bit               any_final;     // timeout or link down allowed
    longint unsigned  issue_frame;
  } parent_req_t;

  parent_req_t                    ptag                  [   NUM_TAGS];
  logic            [   GEN_W-1:0] parent_gen = '0;
  logic            [CREDIT_W-1:0] parent_grant = '0;
  logic            [   SEQ_W-1:0] parent_expect_seq = '0;
  bit                             parent_counting = 1'b0;
  bit                             parent_reset_id = 1'b0;
  logic            [CREDIT_W-1:0] parent_base = '0;
  bit                             parent_head_held = 1'b0;
  logic            [        21:0] parent_head;
  int                             parent_done = 0;
  int                             parent_link_fails = 0;
  int                             parent_acks = 0;
  longint unsigned                parent_ack_cycle = 0;
  longint unsigned                parent_reset_frame = 0;
  sc_status_e                     final_status          [   NUM_TAGS];
  int                             hub_stale = 0;
  int                             hub_timeouts = 0;
  int                             hub_rejects = 0;
  longint unsigned                first_timeout_frame = 0;
  int                             parent_stale = 0;
  int                             dom_replies           [NUM_DOMAINS];
  longint unsigned                lat_hist              [          $];
  int                             lat_domain            [          $];
  longint unsigned                adm_hist              [          $];
  dn_shared_t                     parent_q              [          $];
  int                             parent_q_tag          [          $];

  function automatic int tags_busy();
    int n = 0;
    for (int t = 0; t < NUM_TAGS; t++) n += ptag[t].busy;
    return n;
  endfunction

  function automatic int domain_busy(int domain);
    int n = 0;
    for (int t = 0; t < NUM_TAGS; t++) n += (ptag[t].busy && ptag[t].domain == domain);
    return n;
  endfunction

  // The parent counts its tags toward the hub as the hub counts its pool: a
  // domain's first request takes its reserved tag, every further one a shared
  // tag, and 16 - NUM_DOMAINS are shared
  function automatic bit parent_may_send(int domain);
    int holders;
    holders = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) holders += (domain_busy(d) != 0);
    if (domain_busy(domain) == 0) return 1'b1;
    return tags_busy() - holders < NUM_TAGS - NUM_DOMAINS;
  endfunction

  function automatic int free_tag();
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (!ptag[t].busy) return t;
    end
    return -1;
  endfunction

  // Issue one request; returns the tag or -1. Nothing is sent while the parent
  // waits for CREDIT_ACK, except after a reset that left nothing outstanding.
  function automatic int issue(int domain, int hop0, sc_op_e op, logic [31:0] addr, int words = 1);
    int          t;
    logic [31:0] data;
    sc_req_t     r;
    if (!parent_counting && parent_orphans_left) return -1;
    if (domain < NUM_DOMAINS && !parent_may_send(domain)) return -1;
    t = free_tag();
    if (t < 0) return -1;
    data = (op == OP_READ_BLOCK) ? 32'(words - 1) : $urandom;
    ptag[t] = '{
        busy: 1'b1,
        gen: parent_gen,
        domain: domain,
        hop0: hop0,
        op: op,
        addr: addr,
        words: (op == OP_READ_BLOCK) ? words : 1,
        next_word: 0,
        expect_final: ST_OK,
        expect_data: 1'b1,
        any_final: errors_expected,
        issue_frame: frame_no
    };
    r = '{
        hop0: 6'(hop0),
        hop1: 6'd63,
        domain: 3'(domain),
        tag: 4'(t),
        gen: parent_gen,
        op: op,
        addr: addr,
        data: data
    };
    parent_q.push_back('{kind: DN_KIND_SC_HEAD,
                       payload: {r.hop0, r.hop1, r.domain, r.tag, r.gen, r.op, r.addr[31:22]}});
    parent_q.push_back('{kind: DN_KIND_SC_BODY, payload: {1'b0, r.addr[21:0], r.data[31:20]}});
    parent_q.push_back('{kind: DN_KIND_SC_BODY, payload: {1'b1, r.data[19:0], 14'd0}});
    parent_q_tag.push_back(t);
    return t;
  endfunction

  // Expected outcome of a request, from the specification
  function automatic void expect_outcome(int t);
    int p;
    p = ptag[t].hop0;
    if (p == 63) begin
      if (!(ptag[t].op inside {OP_READ, OP_WRITE, OP_READ_BLOCK})) begin
        ptag[t].expect_final = ST_BAD_OP;
        ptag[t].expect_data  = 1'b0;
        ptag[t].words        = 1;
      end
    end else if (p >= NUM_PORTS) begin
      ptag[t].expect_final = ST_BAD_ROUTE;
      ptag[t].expect_data  = 1'b0;
      ptag[t].words        = 1;
    end else if (!cfg.port[p].enable || cfg.port[p].fence || !lane_up[p]) begin
      ptag[t].expect_final = ST_PORT_DOWN;
      ptag[t].expect_data  = 1'b0;
      ptag[t].words        = 1;
    end else if (ep_silent[p]) begin
      ptag[t].expect_final = ST_TIMEOUT;
      ptag[t].expect_data  = 1'b0;
    end
  endfunction

  function automatic void finish_tag(int tag, sc_status_e st);
    ptag[tag].busy    = 1'b0;
    final_status[tag] = st;
    parent_done++;
    lat_hist.push_back(frame_no - ptag[tag].issue_frame);
    lat_domain.push_back(ptag[tag].domain);
    // Frames from the parent to the endpoint, the admission part of the latency
    adm_hist.push_back(arrival.exists(ptag[tag].addr) ?
                       arrival[ptag[tag].addr] - ptag[tag].issue_frame : 0);
  endfunction

  // One reply at the parent
  task automatic parent_reply(logic [21:0] head, logic [23:0] body);
    logic       [ 3:0] tag;
    logic       [ 1:0] gen;
    sc_status_e        st;
    logic       [31:0] data;
    logic       [31:0] want;
    int                w;
    tag  = head[21:18];
    gen  = head[17:16];
    st   = sc_status_e'(head[10:8]);
    data = {head[7:0], body};
    if (!ptag[tag].busy || gen != ptag[tag].gen) begin
      parent_stale++;
      if (parent_counting) fail($sformatf("reply for tag %0d gen %0d not outstanding", tag, gen));
      return;
    end
    w = ptag[tag].next_word;
    if (ptag[tag].any_final && st inside {ST_TIMEOUT, ST_LINK_DOWN, ST_PORT_DOWN}) begin
      ptag[tag].busy = 1'b0;
    end else if (ptag[tag].expect_data) begin
      if (ptag[tag].hop0 == 63) begin
        want = (ptag[tag].op == OP_WRITE) ? 32'd0 : reg_data(12'(ptag[tag].addr + 32'(4 * w)));
      end else begin
        want = (ptag[tag].op == OP_WRITE) ? 32'd0 :
            ep_data(ptag[tag].hop0, ptag[tag].addr + 32'(4 * w));
      end
      if (ptag[tag].hop0 == 63 && ptag[tag].addr[11:0] + 12'(4 * w) >= 12'hF00) begin
        if (st != ST_ADDR_ERROR)
          fail($sformatf("tag %0d: status %s, want ST_ADDR_ERROR", tag, st.name()));
        ptag[tag].busy = 1'b0;
      end else if (ptag[tag].any_final && st == ST_OK_MORE && w + 1 >= ptag[tag].words) begin
        fail($sformatf("tag %0d: more words than requested", tag));
      end else if (st inside {ST_OK, ST_OK_MORE} && data != want) begin
        fail($sformatf("tag %0d word %0d: %s data %h, want %h", tag, w, st.name(), data, want));
        ptag[tag].busy = (st == ST_OK_MORE);
        ptag[tag].next_word++;
      end else if (w + 1 < ptag[tag].words) begin
        if (st != ST_OK_MORE)
          fail($sformatf("tag %0d word %0d: status %s, want OK_MORE", tag, w, st.name()));
        ptag[tag].next_word++;
      end else begin
        if (st != ST_OK) fail($sformatf("tag %0d word %0d: status %s, want OK", tag, w, st.name()));
        ptag[tag].busy = 1'b0;
      end
    end else begin
      if (st != ptag[tag].expect_final) begin
        fail($sformatf("tag %0d: status %s, want %s", tag, st.name(), ptag[tag].expect_final.name()
             ));
      end
      ptag[tag].busy = 1'b0;
    end
    if (int'(ptag[tag].domain) < NUM_DOMAINS) dom_replies[ptag[tag].domain]++;
    if (!ptag[tag].busy) finish_tag(int'(tag), st);
  endtask

  // Upstream lane: the parent sends one frame per frame, with its grant count
  // or, during its credit reset, the base
  always @(posedge clk_core) begin
    up_rx.eof    <= 1'b0;
    up_rx.sof    <= 1'b0;
    up_rx.lost   <= 1'b0;
    up_rx.relock <= 1'b0;
    if (rst_core_n && !phase) begin
      dn_frame_t f;
      f = '0;
      f.credit = parent_counting ? parent_grant : parent_base;
      if (!parent_counting && frame_no >= parent_reset_frame + 64'(parent_repeat_frames)) begin
        parent_reset_frame = frame_no;
        parent_q.push_front('{kind: DN_KIND_CREDIT_RESET, payload: {parent_reset_id, 34'd0}});
      end
      if (parent_q.size() != 0) begin
        dn_shared_t s;
        s = parent_q.pop_front();
        f.kind    = s.kind;
        f.payload = s.payload;
        if (s.kind == DN_KIND_SC_BODY && s.payload[34]) begin
          ptag[parent_q_tag.pop_front()].issue_frame = frame_no;
        end
      end
      up_rx.sof    <= 1'b1;
      up_rx.eof    <= 1'b1;
      up_rx.dn     <= f;
      up_rx.crc_ok <= !chance_ppm(parent_err_ppm);
    end
  end

  always @(posedge clk_core) begin
    if (rst_core_n && stat.sc_stale_reply) hub_stale++;
    if (rst_core_n && stat.sc_reject) hub_rejects++;
    if (rst_core_n && stat.sc_timeout) begin
      if (hub_timeouts == 0) first_timeout_frame = frame_no;
      hub_timeouts++;
    end
  end

  // Parent credit reset: every outstanding request is given up
  task automatic parent_credit_reset();
    parent_orphans_left = tags_busy() != 0;
    for (int t = 0; t < NUM_TAGS; t++) ptag[t].busy = 1'b0;
    parent_gen         = parent_gen + 1'b1;
    parent_base        = parent_grant;
    parent_counting    = 1'b0;
    parent_reset_id    = !parent_reset_id;
    parent_head_held   = 1'b0;
    parent_reset_frame = frame_no;
    parent_q.delete();
    parent_q_tag.delete();
    parent_q.push_back('{kind: DN_KIND_CREDIT_RESET, payload: {parent_reset_id, 34'd0}});
  endtask

  // A lost reply fails the link as at a hub: every outstanding request ends
  // with ST_LINK_DOWN and a credit reset starts
  task automatic parent_link_fail(string why);
    bit gave_up;
    parent_link_fails++;
    if (!parent_loss_expected) fail($sformatf("parent: %s", why));
    gave_up = tags_busy() != 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (ptag[t].busy) finish_tag(t, ST_LINK_DOWN);
    end
    parent_credit_reset();
    parent_orphans_left = gave_up;
  endtask

  // Replies taken from the merger
  int   up_roll;
  bit   up_take_now;
  // The upstream lane takes a reply body in the frame right after its head
  logic last_take_head = 1'b0;
  assign upreply.taken = phase && upreply.valid && (up_take_now || last_take_head);

  always @(negedge clk_core) up_take_now <= up_roll < up_take_pct;

  always @(posedge clk_core) begin
    if (phase) last_take_head <= upreply.taken && upreply.frame.kind == UP_KIND_REPLY_HEAD;
  end

  always @(posedge clk_core) begin
    if (phase) up_roll <= $urandom % 100;
    if (rst_core_n && upreply.taken) begin
      logic [21:0] pl;
      up_kind_e    kind;
      bit          lost;
      pl   = upreply.frame.payload;
      kind = upreply.frame.kind;
      lost = 1'b0;
      if (parent_head_held && !kind[UP_KIND_BODY_BIT] && parent_lose_frames == 0) begin
        fail("reply body not in the frame after its head");
      end
      if (parent_lose_frames > 0 && (kind == UP_KIND_REPLY_HEAD || kind[UP_KIND_BODY_BIT])) begin
        parent_lose_frames--;
        lost = 1'b1;
      end
      if (!lost) begin
        if (kind == UP_KIND_REPLY_HEAD) begin
          if (parent_counting && parent_head_held) begin
            parent_link_fail("reply head without its body");
          end else if (parent_counting && pl[15:11] != parent_expect_seq) begin
            parent_link_fail($sformatf("sequence %0d, want %0d", pl[15:11], parent_expect_seq));
          end else begin
            parent_expect_seq = pl[15:11] + 1'b1;
            parent_head_held  = 1'b1;
            parent_head       = pl;
          end
        end else if (kind[UP_KIND_BODY_BIT]) begin
          if (parent_head_held) begin
            parent_head_held = 1'b0;
            parent_reply(parent_head, {kind[1:0], pl});
            // The parent frees its staging entry at once
            if (parent_counting) parent_grant = parent_grant + 1'b1;
          end
        end else if (kind == UP_KIND_CREDIT_ACK) begin
          if (!parent_counting && pl[21] == parent_reset_id) begin
            parent_counting     = 1'b1;
            parent_orphans_left = 1'b0;
            parent_grant        = parent_base + CREDIT_W'(UP_WINDOW);
            parent_expect_seq   = '0;
            parent_head_held    = 1'b0;
            parent_acks++;
            parent_ack_cycle    = cycle;
          end
        end else begin
          fail($sformatf("unexpected upstream kind %0d", kind));
        end
      end else if (parent_head_held && kind[UP_KIND_BODY_BIT]) begin
        parent_link_fail("reply body lost");
      end
    end
  end

  // A request the hub leaves unanswered fails the link at the parent's timer
  always @(posedge clk_core) begin
    if (rst_core_n && phase && parent_counting) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (ptag[t].busy && frame_no > ptag[t].issue_frame + 64'(parent_timeout_frames)) begin
          parent_link_fail($sformatf("tag %0d timed out", t));
          break;
        end
      end
    end
  end

  // ===========================================================================
  // Configuration and helpers
  // ===========================================================================

  task automatic config_default();
    cfg.glb = '0;
    cfg.glb.sc_timeout = 20'd4000;
    cfg.glb.pool_cells = 12'(REPLY_WORDS / 2 - NUM_DOMAINS - 8 * NUM_DOMAINS);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p]        = '0;
      cfg.port[p].enable = 1'b1;
      cfg.port[p].quota  = 5'd16;
      cfg.port[p].dmask  = 8'hFF;
      ep_silent[p]       = 1'b0;
      ep_no_flush[p]     = 1'b0;
      ep_extra_delay[p]  = 0;
      ep_drop[p]         = 0;
      ep_lose_heads[p]   = 0;
      ep_pass_heads[p]   = 0;
      ep_lose_bodies[p]  = 0;
      ep_lose_acks[p]    = 0;
      ep_credit_cap[p]   = REPLY_WINDOW;
      ep_wire_delay[p]   = 0;
      lane_up[p]         = 1'b1;
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      cfg.dom[d] = '0;
      cfg.dom[d].weight    = 4'd1;
      cfg.dom[d].min_cells = 10'd8;
      dom_replies[d] = 0;
    end
    cfg.up_cap_force = 1'b0;
    cfg.up_cap_force_fall = 1'b0;
    cfg.time_sync = 1'b0;
    cfg.tq_push = 1'b0;
    cfg.tq_entry = '0;
    cfg.cal_start = 1'b0;
    cfg.cal_ports = '0;
    cfg.eq_push = 1'b0;
    cfg.eq_port = '0;
    cfg.eq_frame = '0;
    cfg.eq_depth = '0;
    cfg.eq_parity = 1'b0;
    cfg.eq_fine = '0;
    cfg.cap_reselect = '0;
  endtask

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      member.active[p] = cfg.port[p].enable && !cfg.port[p].fence;
      member.dmask[p]  = member.active[p] ? cfg.port[p].dmask : '0;
    end
  end

  task automatic frames(int n);
    repeat (2 * n) @(posedge clk_core);
  endtask

  // Wait until every tag is free or the limit passes
  task automatic drain(int limit_frames, string what);
    int n = 0;
    while (tags_busy() != 0 && n < limit_frames) begin
      frames(1);
      n++;
    end
    if (tags_busy() != 0)
      fail($sformatf("%s: %0d requests without a final reply", what, tags_busy()));
  endtask

  task automatic issue_wait(int domain, int hop0, sc_op_e op, logic [31:0] addr, int words = 1);
    int t;
    t = issue(domain, hop0, op, addr, words);
    while (t < 0) begin
      frames(1);
      t = issue(domain, hop0, op, addr, words);
    end
    expect_outcome(t);
  endtask

  task automatic hub_reset();
    rst_core_n = 1'b0;
    repeat (4) @(posedge clk_core);
    // Endpoints keep their state over a reset of the hub
    for (int t = 0; t < NUM_TAGS; t++) ptag[t].busy = 1'b0;
    @(negedge clk_core);
    rst_core_n = 1'b1;
    // The hub sends no reply before a CREDIT_RESET from its parent
    parent_credit_reset();
  endtask

  // Credit reset of every port after the core reset, then the parent's
  task automatic start_links();
    for (int p = 0; p < NUM_PORTS; p++) relock_req[p] = 1'b1;
    parent_credit_reset();
  endtask

  // Every port idle and out of its credit reset: the far end holds the whole
  // window, (G - S) mod 64 = 32
  task automatic check_windows(string what);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (lane_up[p] && ep_synced[p] && ep_credits(p) != REPLY_WINDOW) begin
        fail($sformatf("%s: port %0d grants %0d credits when idle, want %0d", what, p,
                       ep_credits(p), REPLY_WINDOW));
      end
    end
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "nsk_sc_tests.svh"
  `include "nsk_sc_reader_tests.svh"

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    config_default();
    for (int p = 0; p < NUM_PORTS; p++) ep_reset(p);
    for (int p = 0; p < NUM_PORTS; p++) ep_replies[p] = 0;
    for (int t = 0; t < NUM_TAGS; t++)
    ptag[t] = '{default: 0, op: OP_NOP, expect_final: ST_OK, gen: '0, addr: '0};
    repeat (4) @(posedge clk_core);
    @(negedge clk_core);
    rst_core_n = 1'b1;
    start_links();
    run_test(test);
    frames(20);
    if (errors == 0) begin
      $display("PASS %s (%0d requests done, %0d stale, %0d rejected)", test, parent_done,
               parent_stale, hub_rejects);
    end else begin
      $display("FAIL %s (%0d errors)", test, errors);
    end
    $finish;
  end

endmodule
