// =============================================================================
// nsk_sc_fwd.sv : slow-control request admission and forwarding
// =============================================================================

module nsk_sc_fwd
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS,
    /* verilator lint_off UNUSEDPARAM */
    // Kept for the top-level instance, the forwarder holds no cell indices
    parameter int CELL_W      = 10
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic               clk_core,
    input logic               rst_core_n,
          nsk_cfg_if.unit     cfg,
          nsk_lane_rx_if.core up_rx,
          nsk_dn_rx_if.user   dn_rx,
          nsk_time_if.user    ftime,
          nsk_member_if.user  member,
          nsk_scdn_if.fwd     scdn,
          nsk_sc_alloc_if.fwd alloc,
          nsk_inband_if.sc    inband,
          nsk_stat_if.sc_fwd  stat
);

  localparam int POOL = REQ_POOL;
  localparam int IDX_W = $clog2(POOL);
  localparam int WORDS_W = 5;
  localparam int COUNT_W = 5;
  localparam int TIMER_W = 20;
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
    ASM_IDLE = 2'd0,
    ASM_HEAD = 2'd1,
    ASM_BODY = 2'd2
  } asm_state_e;

  typedef enum logic [1:0] {
    ACT_NONE     = 2'd0,
    ACT_FORWARD  = 2'd1,
    ACT_SELF     = 2'd2,
    ACT_COMPLETE = 2'd3
  } action_e;

  // ===========================================================================
  // Request pool
  // ===========================================================================

  ent_state_e                   ent_state   [POOL];
  logic       [ROUTE_HOP_W-1:0] ent_hop0    [POOL];
  logic       [ROUTE_HOP_W-1:0] ent_hop1    [POOL];
  logic       [  DOM_IDX_W-1:0] ent_dom     [POOL];
  logic       [      TAG_W-1:0] ent_tag     [POOL];
  logic       [      GEN_W-1:0] ent_gen     [POOL];
  sc_op_e                       ent_op      [POOL];
  logic       [  SC_ADDR_W-1:0] ent_addr    [POOL];
  logic       [  SC_DATA_W-1:0] ent_data    [POOL];
  logic       [    WORDS_W-1:0] ent_words   [POOL];
  sc_status_e                   ent_status  [POOL];
  logic       [       POOL-1:0] ent_orphan;

  // ===========================================================================
  // Request assembly from the upstream lane
  // ===========================================================================

  asm_state_e                   asm_state;
  sc_req_t                      asm_req;
  logic                         new_valid;
  sc_req_t                      new_req;

  logic                         up_frame_ok;
  assign up_frame_ok = up_rx.eof && up_rx.crc_ok;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      asm_state <= ASM_IDLE;
      asm_req   <= '0;
      new_valid <= 1'b0;
      new_req   <= '0;
    end else begin
      new_valid <= 1'b0;

      if (up_rx.lost) begin
        asm_state <= ASM_IDLE;
      end else if (up_frame_ok && up_rx.dn.kind == DN_KIND_SC_HEAD) begin
        asm_state           <= ASM_HEAD;
        asm_req.hop0        <= up_rx.dn.payload[36:31];
        asm_req.hop1        <= up_rx.dn.payload[30:25];
        asm_req.domain      <= up_rx.dn.payload[24:22];
        asm_req.tag         <= up_rx.dn.payload[21:18];
        asm_req.gen         <= up_rx.dn.payload[17:16];
        asm_req.op          <= sc_op_e'(up_rx.dn.payload[15:12]);
        asm_req.addr[31:20] <= up_rx.dn.payload[11:0];
      end else if (up_frame_ok && up_rx.dn.kind == DN_KIND_SC_BODY) begin
        if (asm_state == ASM_HEAD && !up_rx.dn.payload[36]) begin
          asm_state           <= ASM_BODY;
          asm_req.addr[19:0]  <= up_rx.dn.payload[35:16];
          asm_req.data[31:16] <= up_rx.dn.payload[15:0];
        end else if (asm_state == ASM_BODY && up_rx.dn.payload[36]) begin
          asm_state          <= ASM_IDLE;
          new_valid          <= 1'b1;
          new_req            <= asm_req;
          new_req.data[15:0] <= up_rx.dn.payload[35:20];
        end else begin
          asm_state <= ASM_IDLE;
        end
      end
    end
  end

  // ===========================================================================
  // Free entry for a new request
  // ===========================================================================

  logic             free_found;
  logic [IDX_W-1:0] free_idx;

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

  logic new_accept;
  assign new_accept = new_valid && free_found && (32'(new_req.domain) < NUM_DOMAINS);

  // ===========================================================================
  // Domain FIFOs of pool indices
  // ===========================================================================

  logic [  IDX_W-1:0] fifo_mem  [NUM_DOMAINS] [POOL];
  logic [  IDX_W-1:0] fifo_rd   [NUM_DOMAINS];
  logic [  IDX_W-1:0] fifo_wr   [NUM_DOMAINS];
  logic [COUNT_W-1:0] fifo_count[NUM_DOMAINS];
  logic [  IDX_W-1:0] fifo_head [NUM_DOMAINS];
  logic               fifo_pop;
  logic [  DOM_W-1:0] pop_dom;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_fifo
    assign fifo_head[d] = fifo_mem[d][fifo_rd[d]];

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        fifo_rd[d]    <= '0;
        fifo_wr[d]    <= '0;
        fifo_count[d] <= '0;
      end else begin
        if (new_accept && 32'(new_req.domain) == d) begin
          fifo_wr[d] <= fifo_wr[d] + 1'b1;
        end
        if (fifo_pop && 32'(pop_dom) == d) begin
          fifo_rd[d] <= fifo_rd[d] + 1'b1;
        end
        fifo_count[d] <= fifo_count[d]
                         + COUNT_W'(new_accept && 32'(new_req.domain) == d)
                         - COUNT_W'(fifo_pop && 32'(pop_dom) == d);
      end
    end

    // Index storage needs no reset, an index is read only after it is written
    always_ff @(posedge clk_core) begin
      if (new_accept && 32'(new_req.domain) == d) begin
        fifo_mem[d][fifo_wr[d]] <= free_idx;
      end
    end
  end

  // ===========================================================================
  // Per-port state
  // ===========================================================================

  logic [    GEN_W-1:0] port_gen                                            [NUM_PORTS];
  logic [  COUNT_W-1:0] port_out                                            [NUM_PORTS];
  logic [  TIMER_W-1:0] port_timer                                          [NUM_PORTS];
  logic [NUM_PORTS-1:0] ser_busy;
  logic [    IDX_W-1:0] ser_idx                                             [NUM_PORTS];
  logic [          1:0] ser_frame                                           [NUM_PORTS];
  logic [NUM_PORTS-1:0] rst_send;
  logic [NUM_PORTS-1:0] sent_id;

  logic [NUM_PORTS-1:0] port_fail;  // complete outstanding requests now
  logic [NUM_PORTS-1:0] fail_timeout;  // with ST_TIMEOUT, else ST_LINK_DOWN
  logic [NUM_PORTS-1:0] timer_expired;
  logic [NUM_PORTS-1:0] timer_run;
  logic [NUM_PORTS-1:0] port_ready;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_cond
    logic [COUNT_W-1:0] quota;
    assign quota = (cfg.port[p].quota == '0) ? COUNT_W'(1) : cfg.port[p].quota;

    assign timer_run[p] = (cfg.glb.sc_timeout != '0) && (port_out[p] != '0 || alloc.reset_busy[p]);
    assign timer_expired[p] = timer_run[p] && (port_timer[p] >= cfg.glb.sc_timeout);
    // A lost reply fails the port like a link loss, because the words of a
    // block read that follow it would take the wrong places. A relock fails
    // it too, because the credit reset makes the far end drop its requests.
    assign port_fail[p]     = dn_rx.lost[p] || dn_rx.relock[p] || alloc.reply_lost[p]
                              || (timer_expired[p] && port_out[p] != '0);
    assign fail_timeout[p] = !dn_rx.lost[p] && !dn_rx.relock[p] && !alloc.reply_lost[p];
    assign port_ready[p]    = dn_rx.up[p] && !alloc.reset_busy[p] && !ser_busy[p]
                              && !port_fail[p] && (port_out[p] < quota);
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

  // Decision for the candidate's head entry
  logic       [      IDX_W-1:0] head_idx;
  logic       [ROUTE_HOP_W-1:0] head_hop0;
  logic       [ PORT_IDX_W-1:0] head_port;
  logic       [    WORDS_W-1:0] head_words;
  logic                         head_self;
  logic                         head_bad_route;
  logic                         head_port_down;
  logic                         head_orphan;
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

  always_comb begin
    head_port_down = 1'b0;
    if (!head_self && !head_bad_route) begin
      head_port_down = !member.active[PORT_W'(head_port)] || !dn_rx.up[PORT_W'(head_port)];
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
      if (head_orphan) begin
        action_go = 1'b1;
      end else if (head_bad_route) begin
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
      end else if (port_ready[PORT_W'(head_port)]) begin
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
  assign pop_dom  = cand_dom;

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

  always_comb begin
    done_found = 1'b0;
    done_idx   = '0;
    for (int e = POOL - 1; e >= 0; e--) begin
      if (ent_state[e] == ENT_DONE) begin
        done_found = 1'b1;
        done_idx   = IDX_W'(e);
      end
    end
  end

  assign done_final             = (ent_status[done_idx] != ST_OK_MORE);
  assign alloc.complete_valid   = done_found;
  assign alloc.complete_domain  = ent_dom[done_idx];
  assign alloc.complete_tag     = ent_tag[done_idx];
  assign alloc.complete_gen     = ent_gen[done_idx];
  assign alloc.complete_status  = ent_status[done_idx];
  assign alloc.complete_data    = ent_data[done_idx];
  assign alloc.complete_release = done_final ? ent_words[done_idx] - 1'b1 : '0;
  assign alloc.complete_drop    = ent_orphan[done_idx];

  logic complete_take;
  assign complete_take = done_found && alloc.complete_ready;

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
        if (head_orphan) begin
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
              ent_data[head_idx]   <= '0;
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
            ent_data[e]   <= '0;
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
  // Ports
  // ===========================================================================

  logic [NUM_PORTS-1:0] timeout_pulse;
  logic [NUM_PORTS-1:0] reset_start;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic admit_here;
    logic reply_here;
    logic reply_last_here;

    assign admit_here = action_go && !head_orphan && action == ACT_FORWARD && 32'(head_port) == p;
    assign reply_here = alloc.lookup_hit && 32'(alloc.lookup_port) == p;
    assign reply_last_here = reply_here && lookup_last;
    assign timeout_pulse[p] = timer_expired[p] && port_out[p] != '0 && fail_timeout[p];
    assign reset_start[p] = dn_rx.relock[p] || alloc.reply_lost[p] || timeout_pulse[p];


    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        port_gen[p]   <= '0;
        port_out[p]   <= '0;
        port_timer[p] <= '0;
        ser_busy[p]   <= 1'b0;
        ser_idx[p]    <= '0;
        ser_frame[p]  <= '0;
        rst_send[p]   <= 1'b0;
        sent_id[p]    <= 1'b1;
      end else begin

        // Outstanding requests and generation
        if (port_fail[p]) begin
          port_out[p] <= '0;
          port_gen[p] <= port_gen[p] + 1'b1;
        end else begin
          port_out[p] <= port_out[p] + COUNT_W'(admit_here) - COUNT_W'(reply_last_here);
        end

        // Timer
        if (!timer_run[p] || timer_expired[p] || admit_here || reply_here || reset_start[p]) begin
          port_timer[p] <= '0;
        end else begin
          port_timer[p] <= port_timer[p] + 1'b1;
        end

        // CREDIT_RESET to send, again on every expiry and new identifier
        // during the reset
        sent_id[p] <= alloc.reset_id[p];
        if (reset_start[p] || (timer_expired[p] && port_out[p] == '0)
            || (alloc.reset_busy[p] && alloc.reset_id[p] != sent_id[p] && !rst_send[p])) begin
          rst_send[p] <= 1'b1;
        end else if (scdn.taken[p] && rst_send[p]) begin
          rst_send[p] <= 1'b0;
        end

        // Serializer: head, body 0, body 1
        if (port_fail[p]) begin
          ser_busy[p] <= 1'b0;
        end else if (admit_here) begin
          ser_busy[p]  <= 1'b1;
          ser_idx[p]   <= head_idx;
          ser_frame[p] <= '0;
        end else if (scdn.taken[p] && !rst_send[p] && ser_busy[p]) begin
          ser_frame[p] <= ser_frame[p] + 1'b1;
          if (ser_frame[p] == 2'd2) begin
            ser_busy[p] <= 1'b0;
          end
        end
      end
    end

    // Offered frame
    logic [IDX_W-1:0] idx;
    assign idx = ser_idx[p];

    always_comb begin
      scdn.valid[p]         = 1'b0;
      scdn.frame[p].kind    = DN_KIND_IDLE;
      scdn.frame[p].payload = '0;
      if (rst_send[p]) begin
        scdn.valid[p]         = 1'b1;
        scdn.frame[p].kind    = DN_KIND_CREDIT_RESET;
        scdn.frame[p].payload = {alloc.reset_id[p], 36'd0};
      end else if (ser_busy[p]) begin
        scdn.valid[p] = 1'b1;
        case (ser_frame[p])
          2'd0: begin
            scdn.frame[p].kind = DN_KIND_SC_HEAD;
            scdn.frame[p].payload = {
              ent_hop1[idx],
              ROUTE_SELF,
              ent_dom[idx],
              idx,
              port_gen[p],
              ent_op[idx],
              ent_addr[idx][31:20]
            };
          end
          2'd1: begin
            scdn.frame[p].kind    = DN_KIND_SC_BODY;
            scdn.frame[p].payload = {1'b0, ent_addr[idx][19:0], ent_data[idx][31:16]};
          end
          default: begin
            scdn.frame[p].kind    = DN_KIND_SC_BODY;
            scdn.frame[p].payload = {1'b1, ent_data[idx][15:0], 20'd0};
          end
        endcase
      end
    end
  end

  assign alloc.reset_start = reset_start;

  // ===========================================================================
  // Status
  // ===========================================================================

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      stat.sc_timeout   <= 1'b0;
      stat.sc_link_down <= 1'b0;
      stat.sc_reject    <= 1'b0;
    end else begin
      stat.sc_timeout <= |timeout_pulse;
      stat.sc_link_down <= |(dn_rx.lost & port_busy_mask());
      stat.sc_reject    <= (new_valid && !new_accept)
                           || (action_go && !head_orphan && action == ACT_COMPLETE);
    end
  end

  function automatic logic [NUM_PORTS-1:0] port_busy_mask();
    logic [NUM_PORTS-1:0] mask;
    for (int p = 0; p < NUM_PORTS; p++) begin
      mask[p] = (port_out[p] != '0);
    end
    return mask;
  endfunction

  // Unused inputs of this unit
  logic unused;
  assign unused = ^{ftime.sel, up_rx.sof, dn_rx.sof, dn_rx.eof, dn_rx.crc_ok};

endmodule
