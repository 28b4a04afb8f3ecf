// =============================================================================
// nsk_sc_merge.sv : reply buffer, fair merge and credits
// =============================================================================

module nsk_sc_merge
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS    = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS  = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter int REPLY_WORDS  = nsk_pkg::LARGE_REPLY_WORDS,
    parameter int REPLY_WINDOW = nsk_pkg::LARGE_REPLY_WINDOW,
    parameter int CELL_W       = 10,
    parameter int RATE_CAP     = 255
) (
    input logic                 clk_core,
    input logic                 rst_core_n,
          nsk_cfg_if.unit       cfg,
          nsk_lane_rx_if.core   up_rx,
          nsk_dn_rx_if.user     dn_rx,
          nsk_sc_alloc_if.merge alloc,
          nsk_scdn_if.mon       scdn,
          nsk_upreply_if.merge  upreply,
          nsk_credit_if.merge   credit,
          nsk_stat_if.sc_merge  stat
);

  localparam int NUM_CELLS = REPLY_WORDS / 2;
  localparam int WORDS_W = 5;
  localparam int DOM_W = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1;
  localparam int OCC_W = $clog2(REPLY_WINDOW) + 1;
  localparam int CELLS_W = 12;
  localparam int DEFICIT_W = 7;
  localparam int GROUP_PORTS = 6;
  localparam int MEMBER_W = 3;
  localparam int NUM_GROUPS = (NUM_PORTS + GROUP_PORTS - 1) / GROUP_PORTS;
  localparam int STAGE_ROW_W = $clog2(REPLY_WINDOW) + MEMBER_W;

  // Deficit round robin, a reply costs 16 and a refill adds four times the weight
  localparam logic [DEFICIT_W-1:0] REPLY_COST = 7'd16;

  // ===========================================================================
  // Reply receive and staging
  // ===========================================================================

  logic                         wr_valid;  // write stage register
  logic                         wr_drop;
  logic       [      DOM_W-1:0] wr_dom;
  logic       [    WORDS_W-1:0] wr_release;
  logic       [           31:0] wr_word0;
  logic       [            9:0] wr_meta;  // tag, generation and status

  logic                         rd_want;
  logic                         select_hold;
  logic       [    CELLS_W-1:0] list_count                             [NUM_DOMAINS];
  logic       [NUM_DOMAINS-1:0] list_empty;
  sc_staged_t                   picked;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [  NUM_PORTS-1:0] stage_pop;
  logic       [  NUM_PORTS-1:0] push;
  logic       [  NUM_PORTS-1:0] resetting;
  logic       [      OCC_W-1:0] stage_occ                              [  NUM_PORTS];
  logic       [  NUM_PORTS-1:0] stage_overflow;
  logic       [  NUM_PORTS-1:0] loss_found;
  logic       [   CREDIT_W-1:0] lost_count                             [  NUM_PORTS];
  logic       [  NUM_PORTS-1:0] hold_valid;
  logic       [  NUM_PORTS-1:0] hold_write;
  logic       [ NUM_GROUPS-1:0] read_issue;
  logic       [STAGE_ROW_W-1:0] read_row                               [ NUM_GROUPS];
  logic       [STAGE_ROW_W-1:0] write_row_a                            [ NUM_GROUPS];
  logic       [ NUM_GROUPS-1:0] write_a;
  logic       [ NUM_GROUPS-1:0] write_b;
  logic       [ NUM_GROUPS-1:0] group_valid;
  logic       [ NUM_GROUPS-1:0] group_first;
  logic       [ NUM_GROUPS-1:0] group_take;
  /* verilator lint_on UNUSEDSIGNAL */

  // The select stage gives up one cycle to a read that waits for the RAM
  assign select_hold = rd_want && wr_valid;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_empty
    assign list_empty[d] = list_count[d] == '0;
  end

  nsk_sc_merge_receive #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .REPLY_WINDOW(REPLY_WINDOW),
      .GROUP_PORTS (GROUP_PORTS),
      .MEMBER_W    (MEMBER_W)
  ) u_receive (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .dn_rx         (dn_rx),
      .scdn          (scdn),
      .credit        (credit),
      .reset_start   (alloc.reset_start),
      .list_empty    (list_empty),
      .select_open   (!select_hold && !alloc.complete_valid),
      .lookup_valid  (alloc.lookup_valid),
      .lookup_port   (alloc.lookup_port),
      .lookup_entry  (picked),
      .reply_lost    (alloc.reply_lost),
      .fail_wait     (alloc.fail_wait),
      .resetting     (resetting),
      .reset_id      (alloc.reset_id),
      .upset         (stat.sc_merge_upset),
      .upset_fatal   (stat.sc_merge_upset_fatal),
      .stage_pop     (stage_pop),
      .push          (push),
      .stage_occ     (stage_occ),
      .stage_overflow(stage_overflow),
      .loss_found    (loss_found),
      .lost_count    (lost_count),
      .hold_valid    (hold_valid),
      .hold_write    (hold_write),
      .read_issue    (read_issue),
      .read_row      (read_row),
      .write_row_a   (write_row_a),
      .write_a       (write_a),
      .write_b       (write_b),
      .group_valid   (group_valid),
      .group_first   (group_first),
      .group_take    (group_take)
  );

  assign alloc.reset_busy     = resetting;
  assign alloc.complete_ready = alloc.complete_valid && !select_hold;
  assign alloc.lookup_tag     = picked.tag;
  assign alloc.lookup_gen     = picked.gen;
  assign alloc.lookup_status  = picked.status;

  // Next write
  logic                     nw_valid;
  logic                     nw_drop;
  logic       [  DOM_W-1:0] nw_dom;
  logic       [WORDS_W-1:0] nw_release;
  logic       [       31:0] nw_word0;
  logic       [  TAG_W-1:0] nw_tag;
  logic       [  GEN_W-1:0] nw_gen;
  sc_status_e               nw_status;

  always_comb begin
    nw_valid   = 1'b0;
    nw_drop    = 1'b0;
    nw_dom     = '0;
    nw_release = '0;
    nw_word0   = '0;
    nw_tag     = '0;
    nw_gen     = '0;
    nw_status  = ST_OK;
    if (alloc.complete_ready) begin
      nw_valid   = 1'b1;
      nw_drop    = alloc.complete_drop;
      nw_dom     = DOM_W'(alloc.complete_domain);
      nw_release = alloc.complete_release;
      nw_word0   = alloc.complete_data;
      nw_tag     = alloc.complete_tag;
      nw_gen     = alloc.complete_gen;
      nw_status  = alloc.complete_status;
    end else if (alloc.lookup_valid && alloc.lookup_hit) begin
      nw_valid   = 1'b1;
      nw_drop    = alloc.lookup_drop;
      nw_dom     = DOM_W'(alloc.lookup_domain);
      nw_release = alloc.lookup_release;
      nw_word0   = picked.data;
      nw_tag     = alloc.lookup_up_tag;
      nw_gen     = alloc.lookup_up_gen;
      nw_status  = alloc.lookup_up_status;
    end
  end

  // ===========================================================================
  // Lists, free cells and the RAM
  // ===========================================================================

  logic [ CELL_W-1:0] list_head     [NUM_DOMAINS];
  logic [ CELL_W-1:0] list_tail     [NUM_DOMAINS];
  logic [CELLS_W-1:0] stale         [NUM_DOMAINS];
  logic [ CELL_W-1:0] free_cell;

  logic               ram_en;
  logic               ram_we;
  logic [ CELL_W-1:0] ram_cell;
  logic [       31:0] ram_wdata0;
  logic [       31:0] ram_wdata1;
  logic [       31:0] ram_rdata0;
  logic [       31:0] ram_rdata1;

  logic               rd_issue;
  logic               rd_pend;
  logic               rd_stale;
  logic               rd_reset_drop;
  logic [  DOM_W-1:0] rd_dom;
  logic [ CELL_W-1:0] rd_cell;
  logic [ CELL_W-1:0] rd_next;

  logic               write_now;
  assign write_now = wr_valid && !wr_drop;

  always_comb begin
    ram_en     = write_now || rd_issue;
    ram_we     = write_now;
    ram_cell   = write_now ? list_tail[wr_dom] : list_head[rd_dom];
    ram_wdata0 = wr_word0;
    ram_wdata1 = {wr_meta, 10'(free_cell), 12'd0};
  end

  if (REPLY_WORDS == LARGE_REPLY_WORDS) begin : g_ram_sp
    nsk_ram_sp #(
        .DEPTH(NUM_CELLS),
        .WIDTH(32)
    ) u_ram_word0 (
        .clk  (clk_core),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_cell),
        .wdata(ram_wdata0),
        .rdata(ram_rdata0)
    );

    nsk_ram_sp #(
        .DEPTH(NUM_CELLS),
        .WIDTH(32)
    ) u_ram_word1 (
        .clk  (clk_core),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_cell),
        .wdata(ram_wdata1),
        .rdata(ram_rdata1)
    );
  end else begin : g_ram_dp
    nsk_ram_dp #(
        .DEPTH(REPLY_WORDS),
        .WIDTH(32)
    ) u_ram (
        .clk    (clk_core),
        .a_en   (ram_en),
        .a_we   (ram_we),
        .a_addr ({ram_cell, 1'b0}),
        .a_wdata(ram_wdata0),
        .a_rdata(ram_rdata0),
        .b_en   (ram_en),
        .b_we   (ram_we),
        .b_addr ({ram_cell, 1'b1}),
        .b_wdata(ram_wdata1),
        .b_rdata(ram_rdata1)
    );
  end

  assign rd_next = ram_rdata1[12+:CELL_W];

  // Free cells, taken by every write and given back by every read
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int GROUP_W = (CELL_W + 1) / 2;

  // Read only by the bound checker and the formal harness
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     NUM_CELLS-1:0] free_map;
  logic [        CELL_W-1:0] free_queue   [QUEUE_DEPTH];
  logic [ QUEUE_COUNT_W-1:0] queue_count;
  logic                      search_valid;
  logic [CELL_W-GROUP_W-1:0] search_group;
  /* verilator lint_on UNUSEDSIGNAL */

  nsk_sc_merge_free #(
      .NUM_CELLS  (NUM_CELLS),
      .CELL_W     (CELL_W),
      .NUM_TAILS  (NUM_DOMAINS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_free (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .take        (write_now),
      .give        (rd_pend),
      .give_cell   (rd_cell),
      .free_cell   (free_cell),
      .free_map    (free_map),
      .free_queue  (free_queue),
      .queue_count (queue_count),
      .search_valid(search_valid),
      .search_group(search_group)
  );

  // ===========================================================================
  // Reader and deficit round robin
  // ===========================================================================

  localparam int ROUNDS = 4;
  localparam int ROUND_W = 3;
  localparam int SUM_W = DEFICIT_W + 2;

  logic [  DEFICIT_W-1:0] deficit    [NUM_DOMAINS];
  logic [            3:0] weight     [NUM_DOMAINS];
  logic [  DEFICIT_W-1:0] refill_gain[NUM_DOMAINS];
  logic [      SUM_W-1:0] round_gain [NUM_DOMAINS] [ROUNDS+1];
  logic [      SUM_W-1:0] triple_gain[NUM_DOMAINS];
  logic [      DOM_W-1:0] rr_dom;
  logic [NUM_DOMAINS-1:0] backlog;
  logic [NUM_DOMAINS-1:0] reach      [   ROUNDS+1];
  logic [       ROUNDS:0] reach_any;
  logic [    ROUND_W-1:0] rounds;
  logic [NUM_DOMAINS-1:0] eligible;
  logic                   dom_found;
  logic [      DOM_W-1:0] dom_pick;

  // Reply register toward the upstream lane
  logic                   nxt_valid;
  logic [      DOM_W-1:0] nxt_dom;
  logic [           31:0] nxt_word0;
  logic [           31:0] nxt_word1;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_weight
    assign weight[d] = cfg.dom[d].weight;
  end

  nsk_sc_weight #(
      .NUM_DOMAINS(NUM_DOMAINS),
      .DEFICIT_W  (DEFICIT_W)
  ) u_weight (
      .weight(weight),
      .gain  (refill_gain)
  );

  // Gain of 0 to 4 rounds, the odd multiple registered from the weight
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      triple_gain <= '{default: '0};
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        triple_gain[d] <= SUM_W'(refill_gain[d]) + SUM_W'({refill_gain[d], 1'b0});
      end
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_round
    assign round_gain[d][0] = '0;
    assign round_gain[d][1] = SUM_W'(refill_gain[d]);
    assign round_gain[d][2] = SUM_W'({refill_gain[d], 1'b0});
    assign round_gain[d][3] = triple_gain[d];
    assign round_gain[d][4] = SUM_W'({refill_gain[d], 2'b00});
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_elig
    assign backlog[d] = list_count[d] != '0 && !(rd_want && 32'(rd_dom) == d);
    for (genvar k = 0; k <= ROUNDS; k++) begin : g_reach
      assign reach[k][d] = backlog[d]
          && SUM_W'(deficit[d]) + round_gain[d][k] >= SUM_W'(REPLY_COST);
    end
  end

  // Fewest gain rounds that give a domain with replies a whole reply
  always_comb begin
    for (int k = 0; k <= ROUNDS; k++) reach_any[k] = |reach[k];
    rounds = ROUND_W'(ROUNDS);
    for (int k = ROUNDS - 1; k >= 0; k--) begin
      if (reach_any[k]) rounds = ROUND_W'(k);
    end
    eligible = reach[rounds];
  end

  always_comb begin
    dom_found = 1'b0;
    dom_pick  = '0;
    for (int k = NUM_DOMAINS; k >= 1; k--) begin
      logic [DOM_W:0] d;
      d = DOM_W'(rr_dom) + (DOM_W + 1)'(k);
      if (d >= (DOM_W + 1)'(NUM_DOMAINS)) begin
        d = d - (DOM_W + 1)'(NUM_DOMAINS);
      end
      if (eligible[DOM_W'(d)]) begin
        dom_found = 1'b1;
        dom_pick  = DOM_W'(d);
      end
    end
  end

  // Rate credits, served ahead of the deficits
  localparam int RATE_W = 10;
  localparam int HOLD_W = 7;

  logic                   head_taken;
  logic                   pick_done;
  logic [    CELLS_W-1:0] count_next_of [NUM_DOMAINS];
  logic [            3:0] share_weight  [NUM_DOMAINS];
  logic [NUM_DOMAINS-1:0] hold_next;
  logic [NUM_DOMAINS-1:0] rate_ready;
  logic [NUM_DOMAINS-1:0] rate_eligible;
  logic [     HOLD_W-1:0] hold_weight;
  logic [      DOM_W-1:0] rate_rr;
  logic                   rate_found;
  logic [      DOM_W-1:0] rate_pick;
  logic                   pick_rate;
  logic [     HOLD_W-1:0] pick_cost;
  logic                   charge;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_DOMAINS-1:0] holding;
  logic [     RATE_W-1:0] rate_credit   [NUM_DOMAINS];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_share
    assign share_weight[d] = refill_gain[d][5:2];
    assign hold_next[d]    = count_next_of[d] != '0;
  end

  nsk_sc_merge_rate #(
      .NUM_DOMAINS(NUM_DOMAINS),
      .RATE_W     (RATE_W),
      .RATE_CAP   (RATE_CAP),
      .HOLD_W     (HOLD_W)
  ) u_rate (
      .clk_core   (clk_core),
      .rst_core_n (rst_core_n),
      .weight     (share_weight),
      .hold_next  (hold_next),
      .head_taken (head_taken),
      .charge     (charge),
      .charge_dom (rd_dom),
      .charge_cost(pick_cost),
      .ready      (rate_ready),
      .hold_weight(hold_weight),
      .holding    (holding),
      .credit     (rate_credit)
  );

  assign rate_eligible = backlog & rate_ready;

  always_comb begin
    rate_found = 1'b0;
    rate_pick  = '0;
    for (int k = NUM_DOMAINS; k >= 1; k--) begin
      logic [DOM_W:0] d;
      d = DOM_W'(rate_rr) + (DOM_W + 1)'(k);
      if (d >= (DOM_W + 1)'(NUM_DOMAINS)) begin
        d = d - (DOM_W + 1)'(NUM_DOMAINS);
      end
      if (rate_eligible[DOM_W'(d)]) begin
        rate_found = 1'b1;
        rate_pick  = DOM_W'(d);
      end
    end
  end

  logic                   pick_now;
  logic                   nxt_take;
  logic [    ROUND_W-1:0] pick_rounds;
  logic [NUM_DOMAINS-1:0] pick_backlog;
  logic [      DOM_W-1:0] pick_dom;

  // Pick in the cycle in which the sender takes the reply register, so that
  // a read held back by a write still meets the next body
  assign pick_now = (!nxt_valid || nxt_take) && !rd_want && !rd_pend && (rate_found || dom_found);
  assign pick_dom = rate_found ? rate_pick : dom_pick;
  assign rd_issue = rd_want && !wr_valid;

  // A reply skipped after a reset from the parent costs no credit
  assign charge   = pick_done && stale[rd_dom] == '0;

  // Credits and deficits of a pick are settled in the next cycle
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      pick_done    <= 1'b0;
      pick_rate    <= 1'b0;
      pick_cost    <= '0;
      pick_rounds  <= '0;
      pick_backlog <= '0;
    end else begin
      pick_done    <= pick_now;
      pick_rate    <= rate_found;
      pick_cost    <= hold_weight;
      pick_rounds  <= rounds;
      pick_backlog <= backlog;
    end
  end

  // ===========================================================================
  // Upstream sender
  // ===========================================================================

  logic                parent_reset;
  logic [   DOM_W-1:0] cur_dom;

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                body_offer;
  logic                ack_offer;
  logic [CREDIT_W-1:0] up_sent;
  logic [CREDIT_W-1:0] up_seen;
  /* verilator lint_on UNUSEDSIGNAL */

  nsk_sc_merge_send #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_send (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .up_eof      (up_rx.eof),
      .up_crc_ok   (up_rx.crc_ok),
      .up_dn       (up_rx.dn),
      .orphans_held(alloc.orphans_held),
      .nxt_valid   (nxt_valid),
      .nxt_dom     (nxt_dom),
      .nxt_word0   (nxt_word0),
      .nxt_word1   (nxt_word1),
      .nxt_take    (nxt_take),
      .parent_reset(parent_reset),
      .up_valid    (upreply.valid),
      .up_frame    (upreply.frame),
      .up_taken    (upreply.taken),
      .head_taken  (head_taken),
      .body_offer  (body_offer),
      .ack_offer   (ack_offer),
      .cur_dom     (cur_dom),
      .up_sent     (up_sent),
      .up_seen     (up_seen)
  );

  assign alloc.parent_reset = parent_reset;

  // ===========================================================================
  // Lists and reader state
  // ===========================================================================

  logic [NUM_DOMAINS-1:0] dom_write;
  logic [NUM_DOMAINS-1:0] dom_read;
  logic [NUM_DOMAINS-1:0] dom_load;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_list
    assign dom_write[d] = write_now && 32'(wr_dom) == d;
    assign dom_read[d]  = rd_issue && 32'(rd_dom) == d;
    assign dom_load[d]  = rd_pend && 32'(rd_dom) == d;

    logic [CELLS_W-1:0] count_next;
    assign count_next       = list_count[d] + CELLS_W'(dom_write[d]) - CELLS_W'(dom_read[d]);
    assign count_next_of[d] = count_next;

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        list_head[d]  <= CELL_W'(d);
        list_tail[d]  <= CELL_W'(d);
        list_count[d] <= '0;
        stale[d]      <= '0;
        deficit[d]    <= REPLY_COST;
      end else begin
        list_count[d] <= count_next;
        if (dom_write[d]) begin
          list_tail[d] <= free_cell;
        end
        if (dom_load[d]) begin
          list_head[d] <= rd_next;
        end

        // Replies written before a reset from the parent are never sent
        if (parent_reset) begin
          stale[d] <= count_next + CELLS_W'(nw_valid && !nw_drop && 32'(nw_dom) == d);
        end else if (dom_load[d] && rd_stale) begin
          stale[d] <= stale[d] - 1'b1;
        end

        // A list that goes from empty to non-empty starts with one reply's worth
        if (list_count[d] == '0 && !(rd_want && 32'(rd_dom) == d)) begin
          deficit[d] <= REPLY_COST;
        end else if (pick_done && !pick_rate && pick_backlog[d]) begin
          deficit[d] <= DEFICIT_W'(SUM_W'(deficit[d]) + round_gain[d][pick_rounds]
              - ((rd_dom == DOM_W'(d)) ? SUM_W'(REPLY_COST) : '0));
        end
      end
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      rd_want       <= 1'b0;
      rd_pend       <= 1'b0;
      rd_stale      <= 1'b0;
      rd_reset_drop <= 1'b0;
      rd_dom        <= '0;
      rd_cell       <= '0;
      rr_dom        <= DOM_W'(NUM_DOMAINS - 1);
      rate_rr       <= DOM_W'(NUM_DOMAINS - 1);
      nxt_valid     <= 1'b0;
      nxt_dom       <= '0;
      nxt_word0     <= '0;
      nxt_word1     <= '0;
    end else begin

      if (pick_now) begin
        rd_want <= 1'b1;
        rd_dom  <= pick_dom;
        if (rate_found) begin
          rate_rr <= rate_pick;
        end else begin
          rr_dom <= dom_pick;
        end
      end else if (rd_issue) begin
        rd_want <= 1'b0;
      end

      rd_pend <= rd_issue;
      if (rd_issue) begin
        rd_cell       <= list_head[rd_dom];
        rd_stale      <= stale[rd_dom] != '0 && !parent_reset;
        rd_reset_drop <= parent_reset;
      end

      // Load the reply register, unless the reply is stale
      if (rd_pend && !rd_stale && !rd_reset_drop && !parent_reset) begin
        nxt_valid <= 1'b1;
        nxt_dom   <= rd_dom;
        nxt_word0 <= ram_rdata0;
        nxt_word1 <= ram_rdata1;
      end else if (nxt_take || parent_reset) begin
        nxt_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Write stage and accounting
  // ===========================================================================

  logic [CELLS_W-1:0] pool_free;

  // Read only by the bound checker and the formal harness
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CELLS_W-1:0] min_used[NUM_DOMAINS];
  logic [CELLS_W-1:0] pool_used[NUM_DOMAINS];
  logic [CELLS_W-1:0] pool_total;
  /* verilator lint_on UNUSEDSIGNAL */

  nsk_sc_merge_acct #(
      .NUM_DOMAINS(NUM_DOMAINS),
      .WORDS_W    (WORDS_W),
      .CELLS_W    (CELLS_W)
  ) u_acct (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .dom_cfg   (cfg.dom),
      .pool_cells(cfg.glb.pool_cells),
      .rsv_valid (alloc.rsv_valid),
      .rsv_domain(alloc.rsv_domain),
      .rsv_cells (alloc.rsv_cells),
      .rsv_ready (alloc.rsv_ready),
      .wr_valid  (wr_valid),
      .wr_drop   (wr_drop),
      .wr_dom    (wr_dom),
      .wr_release(wr_release),
      .dom_load  (dom_load),
      .min_used  (min_used),
      .pool_used (pool_used),
      .pool_total(pool_total),
      .pool_free (pool_free),
      .dom_cells (stat.sc_dom_cells)
  );

  // Write stage register
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      wr_valid   <= 1'b0;
      wr_drop    <= 1'b0;
      wr_dom     <= '0;
      wr_release <= '0;
      wr_word0   <= '0;
      wr_meta    <= '0;
    end else begin
      wr_valid   <= nw_valid;
      wr_drop    <= nw_drop;
      wr_dom     <= nw_dom;
      wr_release <= nw_release;
      wr_word0   <= nw_word0;
      wr_meta    <= {nw_tag, nw_gen, 1'b0, nw_status};
    end
  end

  // ===========================================================================
  // Status
  // ===========================================================================

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      stat.sc_stale_reply <= 1'b0;
      stat.sc_dom_replies <= '0;
    end else begin
      stat.sc_stale_reply <= alloc.lookup_valid && !alloc.lookup_hit;
      stat.sc_dom_replies <= '0;
      if (head_taken) begin
        stat.sc_dom_replies[cur_dom] <= 1'b1;
      end
    end
  end

  assign stat.sc_pool_free = pool_free;

  logic unused;
  assign unused = ^{alloc.complete_domain, alloc.lookup_domain, up_rx.sof, dn_rx.sof, dn_rx.up,
                    dn_rx.relock, ram_rdata1[11:0], ram_rdata1[31:22]};

endmodule
