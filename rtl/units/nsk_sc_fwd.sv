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
  localparam int TIMER_W = 20;
  localparam int DEFICIT_W = 7;

  typedef enum logic [1:0] {
    ASM_IDLE = 2'd0,
    ASM_HEAD = 2'd1,
    ASM_BODY = 2'd2
  } asm_state_e;

  // ===========================================================================
  // Request assembly from the upstream lane
  // ===========================================================================

  asm_state_e                    asm_state;
  sc_req_t                       asm_req;
  logic                          new_valid;
  sc_req_t                       new_req;

  // Input stage
  logic                          in_ok;
  logic                          in_bad;
  logic                          in_lost;
  dn_kind_e                      in_kind;
  logic       [DN_PAYLOAD_W-1:0] in_payload;

  // The CRC result ends a long path from the lane, so it and the frame are
  // registered before they enable the request registers. A request reaches
  // the pool one cycle later.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      in_ok      <= 1'b0;
      in_bad     <= 1'b0;
      in_lost    <= 1'b0;
      in_kind    <= DN_KIND_IDLE;
      in_payload <= '0;
    end else begin
      in_ok      <= up_rx.eof && up_rx.crc_ok;
      in_bad     <= up_rx.eof && !up_rx.crc_ok;
      in_lost    <= up_rx.lost;
      in_kind    <= up_rx.dn.kind;
      in_payload <= up_rx.dn.payload;
    end
  end

  // Assembly
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      asm_state <= ASM_IDLE;
      asm_req   <= '0;
      new_valid <= 1'b0;
      new_req   <= '0;
    end else begin
      new_valid <= 1'b0;

      // A failed frame may have been a part of the request, and the parts of
      // two requests must never be joined
      if (in_lost || in_bad) begin
        asm_state <= ASM_IDLE;
      end else if (in_ok && in_kind == DN_KIND_SC_HEAD) begin
        asm_state           <= ASM_HEAD;
        asm_req.hop0        <= in_payload[34:29];
        asm_req.hop1        <= in_payload[28:23];
        asm_req.domain      <= in_payload[22:20];
        asm_req.tag         <= in_payload[19:16];
        asm_req.gen         <= in_payload[15:14];
        asm_req.op          <= sc_op_e'(in_payload[13:10]);
        asm_req.addr[31:22] <= in_payload[9:0];
      end else if (in_ok && in_kind == DN_KIND_SC_BODY) begin
        if (asm_state == ASM_HEAD && !in_payload[34]) begin
          asm_state           <= ASM_BODY;
          asm_req.addr[21:0]  <= in_payload[33:12];
          asm_req.data[31:20] <= in_payload[11:0];
        end else if (asm_state == ASM_BODY && in_payload[34]) begin
          asm_state          <= ASM_IDLE;
          new_valid          <= 1'b1;
          new_req            <= asm_req;
          new_req.data[19:0] <= in_payload[33:14];
        end else begin
          asm_state <= ASM_IDLE;
        end
      end
    end
  end

  // ===========================================================================
  // Pool and admission
  // ===========================================================================

  logic    [  NUM_PORTS-1:0] port_ready;
  logic    [  NUM_PORTS-1:0] port_fail;
  logic    [  NUM_PORTS-1:0] fail_timeout;
  logic    [      GEN_W-1:0] port_gen       [  NUM_PORTS];
  logic    [  NUM_PORTS-1:0] reset_start;
  logic    [  NUM_PORTS-1:0] admit;
  logic    [      IDX_W-1:0] admit_idx;
  sc_req_t                   admit_req;
  logic                      reject;
  logic    [  NUM_PORTS-1:0] expired;
  logic                      done_timeout;
  logic                      done_link_down;

  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker and cover points only
  logic    [  NUM_PORTS-1:0] ser_busy;
  logic                      accept;
  logic                      admit_shared;
  logic                      never_done;
  logic                      drop_done;
  logic    [   REQ_POOL-1:0] pool_busy;
  logic    [   REQ_POOL-1:0] pool_sent;
  logic    [   REQ_POOL-1:0] pool_orphan;
  logic    [ROUTE_HOP_W-1:0] pool_hop0      [   REQ_POOL];
  logic    [  DOM_IDX_W-1:0] pool_dom       [   REQ_POOL];
  logic    [  DEFICIT_W-1:0] deficit        [NUM_DOMAINS];
  logic    [            4:0] shared_limit   [  NUM_PORTS];
  logic    [            4:0] port_out       [  NUM_PORTS];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_out[p] = '0;
      for (int e = 0; e < REQ_POOL; e++) begin
        port_out[p] = port_out[p] + 5'(pool_sent[e] && 32'(pool_hop0[e]) == p);
      end
    end
  end

  logic [3:0] dom_weight[NUM_DOMAINS];
  logic [9:0] min_cells [NUM_DOMAINS];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    assign dom_weight[d] = cfg.dom[d].weight;
    assign min_cells[d]  = cfg.dom[d].min_cells;
  end

  nsk_sc_fwd_pool #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .IDX_W      (IDX_W),
      .WORDS_W    (WORDS_W),
      .COUNT_W    (5),
      .TIMER_W    (TIMER_W),
      .DEFICIT_W  (DEFICIT_W)
  ) u_pool (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .new_valid     (new_valid),
      .new_req       (new_req),
      .sc_timeout    (cfg.glb.sc_timeout),
      .port_cfg      (cfg.port),
      .dom_weight    (dom_weight),
      .min_cells     (min_cells),
      .pool_cells    (cfg.glb.pool_cells),
      .lane_up       (dn_rx.up),
      .port_active   (member.active),
      .port_ready    (port_ready),
      .port_fail     (port_fail),
      .fail_timeout  (fail_timeout),
      .port_gen      (port_gen),
      .reset_start   (reset_start),
      .admit         (admit),
      .admit_idx     (admit_idx),
      .admit_req     (admit_req),
      .expired       (expired),
      .done_timeout  (done_timeout),
      .done_link_down(done_link_down),
      .reject        (reject),
      .accept        (accept),
      .admit_shared  (admit_shared),
      .never_done    (never_done),
      .drop_done     (drop_done),
      .pool_busy     (pool_busy),
      .pool_sent     (pool_sent),
      .pool_orphan   (pool_orphan),
      .pool_hop0     (pool_hop0),
      .pool_dom      (pool_dom),
      .deficit       (deficit),
      .shared_limit  (shared_limit),
      .alloc         (alloc),
      .inband        (inband)
  );

  // ===========================================================================
  // Ports
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    nsk_sc_fwd_port #(
        .IDX_W  (IDX_W),
        .TIMER_W(TIMER_W)
    ) u_port (
        .clk_core    (clk_core),
        .rst_core_n  (rst_core_n),
        .sc_timeout  (cfg.glb.sc_timeout),
        .lane_up     (dn_rx.up[p]),
        .lane_lost   (dn_rx.lost[p]),
        .lane_relock (dn_rx.relock[p]),
        .reply_lost  (alloc.reply_lost[p]),
        .fail_wait   (alloc.fail_wait[p]),
        .reset_busy  (alloc.reset_busy[p]),
        .reset_id    (alloc.reset_id[p]),
        .admit       (admit[p]),
        .admit_idx   (admit_idx),
        .admit_req   (admit_req),
        .expired     (expired[p]),
        .taken       (scdn.taken[p]),
        .ser_busy    (ser_busy[p]),
        .gen         (port_gen[p]),
        .ready       (port_ready[p]),
        .fail        (port_fail[p]),
        .fail_timeout(fail_timeout[p]),
        .reset_start (reset_start[p]),
        .offer_valid (scdn.valid[p]),
        .offer_frame (scdn.frame[p]),
        .upset       (stat.sc_fwd_upset[p]),
        .upset_fatal (stat.sc_fwd_upset_fatal[p])
    );
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  // Counts are of requests, one per completion taken by the merger
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      stat.sc_timeout   <= 1'b0;
      stat.sc_link_down <= 1'b0;
      stat.sc_reject    <= 1'b0;
    end else begin
      stat.sc_timeout   <= done_timeout;
      stat.sc_link_down <= done_link_down;
      stat.sc_reject    <= reject;
    end
  end

  // Unused inputs of this unit
  logic unused;
  assign unused = ^{ftime.sel, up_rx.sof, dn_rx.sof, dn_rx.eof, dn_rx.crc_ok};

endmodule
