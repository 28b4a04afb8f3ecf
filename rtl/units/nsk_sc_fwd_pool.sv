// =============================================================================
// nsk_sc_fwd_pool.sv : request pool, admission and completions
// =============================================================================

module nsk_sc_fwd_pool
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter int IDX_W       = 4,
    parameter int WORDS_W     = 5,
    parameter int COUNT_W     = 5,
    parameter int TIMER_W     = 20,
    parameter int DEFICIT_W   = 7
) (
    input  logic                                 clk_core,
    input  logic                                 rst_core_n,
    input  logic                                 new_valid,
    input  sc_req_t                              new_req,
    input  logic               [    TIMER_W-1:0] sc_timeout,
    input  port_cfg_t                            port_cfg      [  NUM_PORTS],
    input  logic               [            3:0] dom_weight    [NUM_DOMAINS],
    input  logic               [            9:0] min_cells     [NUM_DOMAINS],
    input  logic               [           11:0] pool_cells,
    input  logic               [  NUM_PORTS-1:0] lane_up,
    input  logic               [  NUM_PORTS-1:0] port_active,
    input  logic               [  NUM_PORTS-1:0] port_ready,
    input  logic               [  NUM_PORTS-1:0] port_fail,
    input  logic               [  NUM_PORTS-1:0] fail_timeout,
    input  logic               [      GEN_W-1:0] port_gen      [  NUM_PORTS],
    input  logic               [  NUM_PORTS-1:0] reset_start,
    output logic               [  NUM_PORTS-1:0] admit,
    output logic               [      IDX_W-1:0] admit_idx,
    output sc_req_t                              admit_req,
    output logic               [  NUM_PORTS-1:0] expired,
    output logic                                 done_timeout,
    output logic                                 done_link_down,
    output logic                                 reject,
    output logic                                 accept,
    output logic                                 admit_shared,
    output logic                                 never_done,
    output logic                                 drop_done,
    output logic               [   REQ_POOL-1:0] pool_busy,
    output logic               [   REQ_POOL-1:0] pool_sent,
    output logic               [   REQ_POOL-1:0] pool_orphan,
    output logic               [ROUTE_HOP_W-1:0] pool_hop0     [   REQ_POOL],
    output logic               [  DOM_IDX_W-1:0] pool_dom      [   REQ_POOL],
    output logic               [  DEFICIT_W-1:0] deficit       [NUM_DOMAINS],
    output logic               [            4:0] shared_limit  [  NUM_PORTS],
           nsk_sc_alloc_if.fwd                   alloc,
           nsk_inband_if.sc                      inband
);

  localparam int POOL = REQ_POOL;
  localparam int DOM_W = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1;
  localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  typedef enum logic [2:0] {
    ENT_FREE = 3'd0,
    ENT_WAIT = 3'd1,  // in its domain FIFO
    ENT_SENT = 3'd2,  // outstanding on a port
    ENT_SELF = 3'd3,  // register access in progress
    ENT_DONE = 3'd4   // completion by the hub pending
  } ent_state_e;

  typedef enum logic [1:0] {
    ACT_NONE     = 2'd0,
    ACT_FORWARD  = 2'd1,
    ACT_SELF     = 2'd2,
    ACT_COMPLETE = 2'd3
  } action_e;

  // ===========================================================================
  // Request pool
  // ===========================================================================

  ent_state_e                   ent_state  [POOL];
  logic       [ROUTE_HOP_W-1:0] ent_hop0   [POOL];
  logic       [ROUTE_HOP_W-1:0] ent_hop1   [POOL];
  logic       [  DOM_IDX_W-1:0] ent_dom    [POOL];
  logic       [      TAG_W-1:0] ent_tag    [POOL];
  logic       [      GEN_W-1:0] ent_gen    [POOL];
  sc_op_e                       ent_op     [POOL];
  logic       [  SC_ADDR_W-1:0] ent_addr   [POOL];
  logic       [  SC_DATA_W-1:0] ent_data   [POOL];
  logic       [    WORDS_W-1:0] ent_words  [POOL];
  sc_status_e                   ent_status [POOL];
  logic       [       POOL-1:0] ent_orphan;

  // ===========================================================================
  // Free entry for a new request
  // ===========================================================================

  logic                         free_found;
  logic       [      IDX_W-1:0] free_idx;

  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int e = POOL - 1; e >= 0; e--) begin
      if (ent_state[e] == ENT_FREE) begin
        free_found = 1'b1;
        free_idx   = IDX_W'(e);
      end
    end
  end

  logic [NUM_DOMAINS-1:0] pool_take;
  logic                   new_domain_ok;
  logic                   new_accept;

  assign new_domain_ok = 32'(new_req.domain) < NUM_DOMAINS;
  assign new_accept = new_valid && new_domain_ok && pool_take[DOM_W'(new_req.domain)] && free_found;

  // ===========================================================================
  // Domain queues of pool indices
  // ===========================================================================

  logic [      IDX_W-1:0] fifo_head    [NUM_DOMAINS];
  logic [    COUNT_W-1:0] fifo_count   [NUM_DOMAINS];
  logic                   fifo_pop;
  logic [      DOM_W-1:0] pop_dom;
  logic [NUM_DOMAINS-1:0] head_present;
  logic [NUM_DOMAINS-1:0] head_change;
  logic [NUM_DOMAINS-1:0] fifo_start;

  nsk_sc_fwd_queue #(
      .NUM_DOMAINS(NUM_DOMAINS),
      .IDX_W      (IDX_W),
      .COUNT_W    (COUNT_W)
  ) u_queue (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .push        (new_accept),
      .push_dom    (DOM_W'(new_req.domain)),
      .push_idx    (free_idx),
      .pop         (fifo_pop),
      .pop_dom     (pop_dom),
      .head        (fifo_head),
      .count       (fifo_count),
      .head_present(head_present),
      .head_change (head_change),
      .fifo_start  (fifo_start)
  );

  // ===========================================================================
  // Heads that can never be admitted
  // ===========================================================================

  // Judged per domain head from the registered entries and settings, so the
  // decision only selects a flag. The tag test is made with the tag counts.
  logic [NUM_DOMAINS-1:0] cells_never;
  logic [NUM_DOMAINS-1:0] tag_never;
  logic [NUM_DOMAINS-1:0] no_cells;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      cells_never <= '0;
      no_cells    <= '0;
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        logic [  IDX_W-1:0] idx;
        logic [WORDS_W-1:0] words;
        logic [       12:0] room;

        idx   = fifo_head[d];
        words = (ent_op[idx] == OP_READ_BLOCK) ? WORDS_W'(ent_data[idx][3:0]) + 1'b1 : WORDS_W'(1);
        room  = 13'(min_cells[d]) + 13'(pool_cells);

        cells_never[d] <= head_present[d] && !head_change[d] && 13'(words) > room;
        no_cells[d]    <= room == '0;
      end
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================

  // A candidate domain is registered in one cycle and decided in the next,
  // which keeps the reservation off the domain search path.
  logic             cand_valid;
  logic [DOM_W-1:0] cand_dom;
  logic [DOM_W-1:0] rr_dom;

  logic             pick_found;
  logic [DOM_W-1:0] pick_dom;

  always_comb begin
    pick_found = 1'b0;
    pick_dom   = '0;
    for (int k = NUM_DOMAINS; k >= 1; k--) begin
      int d;
      d = (int'(rr_dom) + k) % NUM_DOMAINS;
      if (fifo_count[d] != '0 && !(cand_valid && int'(cand_dom) == d)) begin
        pick_found = 1'b1;
        pick_dom   = DOM_W'(d);
      end
    end
  end

  logic       [NUM_DOMAINS-1:0] tag_grant;
  logic       [NUM_DOMAINS-1:0] tag_shared;
  logic                         cand_refused;

  // Decision for the candidate's head entry
  logic       [      IDX_W-1:0] head_idx;
  logic       [ROUTE_HOP_W-1:0] head_hop0;
  logic       [ PORT_IDX_W-1:0] head_port;
  logic       [    WORDS_W-1:0] head_words;
  logic                         head_self;
  logic                         head_bad_route;
  logic                         head_port_down;
  logic                         head_orphan;
  logic                         head_never;
  logic                         head_drop;
  action_e                      action;
  sc_status_e                   action_status;
  logic                         action_go;

  assign head_idx = fifo_head[cand_dom];
  assign head_hop0 = ent_hop0[head_idx];
  assign head_port = PORT_IDX_W'(head_hop0);
  assign head_words     = (ent_op[head_idx] == OP_READ_BLOCK)
                          ? WORDS_W'(ent_data[head_idx][3:0]) + 1'b1 : WORDS_W'(1);
  assign head_self = (head_hop0 == ROUTE_SELF);
  assign head_bad_route = !head_self && (32'(head_hop0) >= NUM_PORTS);
  assign head_orphan = ent_orphan[head_idx];
  assign head_never = cells_never[cand_dom] || tag_never[cand_dom];

  // Not even a completion fits a domain without cells, so the head is dropped
  assign head_drop = no_cells[cand_dom];

  always_comb begin
    head_port_down = 1'b0;
    if (!head_self && !head_bad_route) begin
      head_port_down = !port_active[PORT_W'(head_port)] || !lane_up[PORT_W'(head_port)];
    end
  end

  logic self_busy;

  always_comb begin
    action           = ACT_NONE;
    action_status    = ST_OK;
    alloc.rsv_valid  = 1'b0;
    alloc.rsv_domain = DOM_IDX_W'(cand_dom);
    alloc.rsv_cells  = WORDS_W'(1);
    action_go        = 1'b0;

    if (cand_valid) begin
      if (head_orphan || head_drop) begin
        action_go = 1'b1;
      end else if (head_bad_route || (head_never && !head_port_down)) begin
        action          = ACT_COMPLETE;
        action_status   = ST_BAD_ROUTE;
        alloc.rsv_valid = 1'b1;
      end else if (head_self) begin
        if (!self_busy) begin
          action          = ACT_SELF;
          alloc.rsv_valid = 1'b1;
          alloc.rsv_cells = head_words;
        end
      end else if (head_port_down) begin
        action          = ACT_COMPLETE;
        action_status   = ST_PORT_DOWN;
        alloc.rsv_valid = 1'b1;
      end else if (port_ready[PORT_W'(head_port)] && tag_grant[cand_dom]) begin
        action          = ACT_FORWARD;
        alloc.rsv_valid = 1'b1;
        alloc.rsv_cells = head_words;
      end

      if (alloc.rsv_valid && alloc.rsv_ready) begin
        action_go = 1'b1;
      end
    end
  end

  assign fifo_pop = action_go;
  assign pop_dom = cand_dom;

  // ===========================================================================
  // Reservation of pool entries and link tags
  // ===========================================================================

  assign admit_shared = action_go && !head_orphan && action == ACT_FORWARD && tag_shared[cand_dom];
  assign cand_refused = alloc.rsv_valid && !alloc.rsv_ready;

  for (genvar e = 0; e < POOL; e++) begin : g_entry
    assign pool_busy[e] = ent_state[e] != ENT_FREE;
    assign pool_sent[e] = ent_state[e] == ENT_SENT;
    assign pool_hop0[e] = ent_hop0[e];
    assign pool_dom[e]  = ent_dom[e];
  end

  assign pool_orphan = ent_orphan & pool_busy;

  nsk_sc_fwd_reserve #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .IDX_W      (IDX_W),
      .DEFICIT_W  (DEFICIT_W)
  ) u_reserve (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .port_cfg    (port_cfg),
      .dom_weight  (dom_weight),
      .ent_busy    (pool_busy),
      .ent_sent    (pool_sent),
      .ent_hop0    (pool_hop0),
      .ent_dom     (pool_dom),
      .head_idx    (fifo_head),
      .head_present(head_present),
      .head_change (head_change),
      .fifo_start  (fifo_start),
      .port_ready  (port_ready),
      .port_active (port_active),
      .cand_valid  (cand_valid),
      .cand_dom    (cand_dom),
      .cand_spend  (admit_shared),
      .cand_refused(cand_refused),
      .pool_take   (pool_take),
      .tag_grant   (tag_grant),
      .tag_shared  (tag_shared),
      .tag_never   (tag_never),
      .deficit     (deficit),
      .shared_limit(shared_limit)
  );

  // An orphan keeps the CREDIT_ACK to the parent back while it holds an entry.
  // The reset cycle itself counts, because the orphan flags land one edge later.
  assign alloc.orphans_held = (pool_orphan != '0) || (alloc.parent_reset && pool_busy != '0);

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      cand_valid <= 1'b0;
      cand_dom   <= '0;
      rr_dom     <= DOM_W'(NUM_DOMAINS - 1);
    end else begin
      cand_valid <= pick_found;
      if (pick_found) begin
        cand_dom <= pick_dom;
        rr_dom   <= pick_dom;
      end
    end
  end

  // ===========================================================================
  // Register accesses for requests to the hub
  // ===========================================================================

  logic [     IDX_W-1:0] self_idx;
  logic                  self_issued;
  logic [REG_ADDR_W-1:0] self_addr;

  assign inband.req_valid = self_busy && !self_issued && ent_state[self_idx] == ENT_SELF;
  assign inband.req.write = (ent_op[self_idx] == OP_WRITE);
  assign inband.req.addr  = self_addr;
  assign inband.req.wdata = ent_data[self_idx];

  // ===========================================================================
  // Completion by the hub
  // ===========================================================================

  logic             done_found;
  logic [IDX_W-1:0] done_idx;
  logic             done_final;

  logic [IDX_W-1:0] done_next;
  logic             complete_take;
  logic             done_no_data;

  // Statuses made by the hub carry zero data. The entry keeps the request
  // data, so a port failure, whose path starts at a lane's CRC result, loads
  // no data register.
  assign done_no_data = ent_status[done_idx] inside {ST_TIMEOUT, ST_LINK_DOWN, ST_PORT_DOWN,
                                                     ST_BAD_ROUTE};

  // Round robin from the entry after the last one taken, so a completion
  // waits for at most one turn of every other entry. The index wraps by its
  // width, which holds because REQ_POOL is a power of two.
  always_comb begin
    done_found = 1'b0;
    done_idx   = '0;
    for (int k = POOL - 1; k >= 0; k--) begin
      if (ent_state[done_next+IDX_W'(k)] == ENT_DONE) begin
        done_found = 1'b1;
        done_idx   = done_next + IDX_W'(k);
      end
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      done_next <= '0;
    end else if (complete_take) begin
      done_next <= done_idx + 1'b1;
    end
  end

  assign done_final             = (ent_status[done_idx] != ST_OK_MORE);
  assign alloc.complete_valid   = done_found;
  assign alloc.complete_domain  = ent_dom[done_idx];
  assign alloc.complete_tag     = ent_tag[done_idx];
  assign alloc.complete_gen     = ent_gen[done_idx];
  assign alloc.complete_status  = ent_status[done_idx];
  assign alloc.complete_data    = done_no_data ? '0 : ent_data[done_idx];
  assign alloc.complete_release = done_final ? ent_words[done_idx] - 1'b1 : '0;
  assign alloc.complete_drop    = ent_orphan[done_idx];

  assign complete_take          = done_found && alloc.complete_ready;

  // ===========================================================================
  // Tag lookup of a staged reply
  // ===========================================================================

  logic             lookup_last;
  logic [IDX_W-1:0] lookup_idx;

  assign lookup_idx = IDX_W'(alloc.lookup_tag);

  assign alloc.lookup_hit = alloc.lookup_valid
                            && ent_state[lookup_idx] == ENT_SENT
                            && ent_hop0[lookup_idx] == ROUTE_HOP_W'(alloc.lookup_port)
                            && alloc.lookup_gen == port_gen[PORT_W'(alloc.lookup_port)];

  assign lookup_last            = (alloc.lookup_status != ST_OK_MORE)
                                  || (ent_words[lookup_idx] == WORDS_W'(1));
  assign alloc.lookup_domain = ent_dom[lookup_idx];
  assign alloc.lookup_up_tag = ent_tag[lookup_idx];
  assign alloc.lookup_up_gen = ent_gen[lookup_idx];
  assign alloc.lookup_drop = ent_orphan[lookup_idx];
  assign alloc.lookup_release = lookup_last ? ent_words[lookup_idx] - 1'b1 : '0;

  // A last word still marked as more is closed here, so the parent frees its tag
  assign alloc.lookup_up_status = (lookup_last && alloc.lookup_status == ST_OK_MORE)
                                  ? ST_OK : alloc.lookup_status;

  // ===========================================================================
  // Request ages
  // ===========================================================================

  nsk_sc_fwd_age #(
      .NUM_PORTS(NUM_PORTS),
      .TIMER_W  (TIMER_W)
  ) u_age (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .sc_timeout(sc_timeout),
      .ent_sent  (pool_sent),
      .ent_hop0  (ent_hop0),
      .expired   (expired)
  );

  // ===========================================================================
  // Pool update
  // ===========================================================================

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      for (int e = 0; e < POOL; e++) begin
        ent_state[e]  <= ENT_FREE;
        ent_hop0[e]   <= '0;
        ent_hop1[e]   <= '0;
        ent_dom[e]    <= '0;
        ent_tag[e]    <= '0;
        ent_gen[e]    <= '0;
        ent_op[e]     <= OP_NOP;
        ent_addr[e]   <= '0;
        ent_data[e]   <= '0;
        ent_words[e]  <= '0;
        ent_status[e] <= ST_OK;
      end
      ent_orphan  <= '0;
      self_busy   <= 1'b0;
      self_idx    <= '0;
      self_issued <= 1'b0;
      self_addr   <= '0;
    end else begin

      // New request
      if (new_accept) begin
        ent_state[free_idx]  <= ENT_WAIT;
        ent_hop0[free_idx]   <= new_req.hop0;
        ent_hop1[free_idx]   <= new_req.hop1;
        ent_dom[free_idx]    <= new_req.domain;
        ent_tag[free_idx]    <= new_req.tag;
        ent_gen[free_idx]    <= new_req.gen;
        ent_op[free_idx]     <= new_req.op;
        ent_addr[free_idx]   <= new_req.addr;
        ent_data[free_idx]   <= new_req.data;
        ent_orphan[free_idx] <= 1'b0;
      end

      // Admission
      if (action_go) begin
        if (head_orphan || head_drop) begin
          ent_state[head_idx] <= ENT_FREE;
        end else begin
          ent_words[head_idx] <= head_words;
          case (action)
            ACT_FORWARD: ent_state[head_idx] <= ENT_SENT;
            ACT_SELF: begin
              self_busy   <= 1'b1;
              self_idx    <= head_idx;
              self_issued <= 1'b0;
              self_addr   <= ent_addr[head_idx][REG_ADDR_W-1:0];
              if (ent_op[head_idx] == OP_READ || ent_op[head_idx] == OP_WRITE
                  || ent_op[head_idx] == OP_READ_BLOCK) begin
                ent_state[head_idx] <= ENT_SELF;
              end else begin
                ent_state[head_idx]  <= ENT_DONE;
                ent_status[head_idx] <= ST_BAD_OP;
                ent_words[head_idx]  <= WORDS_W'(1);
              end
            end
            default: begin
              ent_state[head_idx]  <= ENT_DONE;
              ent_status[head_idx] <= action_status;
              ent_words[head_idx]  <= WORDS_W'(1);
            end
          endcase
        end
      end

      // Register access
      if (inband.req_valid && inband.req_ready) begin
        self_issued <= 1'b1;
      end
      if (inband.resp_valid && self_busy) begin
        self_issued <= 1'b0;
        ent_state[self_idx] <= ENT_DONE;
        ent_data[self_idx] <= inband.resp.rdata;
        if (inband.resp.error) begin
          ent_status[self_idx] <= ST_ADDR_ERROR;
        end else if (ent_words[self_idx] > WORDS_W'(1)) begin
          ent_status[self_idx] <= ST_OK_MORE;
        end else begin
          ent_status[self_idx] <= ST_OK;
        end
      end

      // Reply looked up
      if (alloc.lookup_hit) begin
        if (lookup_last) begin
          ent_state[lookup_idx] <= ENT_FREE;
        end else begin
          ent_words[lookup_idx] <= ent_words[lookup_idx] - 1'b1;
        end
      end

      // Completion taken, a block read to the hub goes on with its next word
      if (complete_take) begin
        if (done_final) begin
          ent_state[done_idx] <= ENT_FREE;
          if (self_busy && self_idx == done_idx) begin
            self_busy <= 1'b0;
          end
        end else begin
          ent_state[done_idx] <= ENT_SELF;
          ent_words[done_idx] <= ent_words[done_idx] - 1'b1;
          self_addr           <= self_addr + REG_ADDR_W'(4);
        end
      end

      // Port failure completes every request still outstanding on the port
      for (int e = 0; e < POOL; e++) begin
        if (ent_state[e] == ENT_SENT && 32'(ent_hop0[e]) < NUM_PORTS
            && !(alloc.lookup_hit && lookup_last && lookup_idx == IDX_W'(e))) begin
          if (port_fail[PORT_W'(ent_hop0[e])]) begin
            ent_state[e]  <= ENT_DONE;
            ent_status[e] <= fail_timeout[PORT_W'(ent_hop0[e])] ? ST_TIMEOUT : ST_LINK_DOWN;
          end
        end
      end

      // Credit reset from the parent, nothing old is answered any more
      if (alloc.parent_reset) begin
        for (int e = 0; e < POOL; e++) begin
          if (ent_state[e] != ENT_FREE) begin
            ent_orphan[e] <= 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Events per port
  // ===========================================================================

  assign admit_idx = head_idx;
  assign accept = new_accept;
  assign reject = (new_valid && !new_accept) || drop_done
                  || (action_go && !head_orphan && action == ACT_COMPLETE);
  assign never_done = action_go && !head_orphan && !head_drop && action == ACT_COMPLETE
                      && action_status == ST_BAD_ROUTE && !head_bad_route;
  assign drop_done = action_go && !head_orphan && head_drop;
  assign alloc.reset_start = reset_start;
  assign done_timeout = complete_take && ent_status[done_idx] == ST_TIMEOUT;
  assign done_link_down = complete_take && ent_status[done_idx] == ST_LINK_DOWN;

  // Head entry read once, the admitted port copies it into its serializer
  assign admit_req = '{
          hop0: head_hop0,
          hop1: ent_hop1[head_idx],
          domain: ent_dom[head_idx],
          tag: ent_tag[head_idx],
          gen: ent_gen[head_idx],
          op: ent_op[head_idx],
          addr: ent_addr[head_idx],
          data: ent_data[head_idx]
      };

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign admit[p] = action_go && !head_orphan && action == ACT_FORWARD && 32'(head_port) == p;
  end

endmodule
