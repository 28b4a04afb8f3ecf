// =============================================================================
// nsk_sc_merge_chk.sv : bound assertions of the reply buffer and merge
// =============================================================================

module nsk_sc_merge_chk
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS    = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS  = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter int NUM_CELLS    = 1024,
    parameter int CELL_W       = 10,
    parameter int REPLY_WINDOW = nsk_pkg::LARGE_REPLY_WINDOW,
    parameter int OCC_W        = $clog2(REPLY_WINDOW) + 1,
    parameter int QUEUE_DEPTH  = 4,
    parameter int COUNT_W      = $clog2(QUEUE_DEPTH + 1),
    parameter int GROUP_W      = (CELL_W + 1) / 2,
    parameter int INDEX_W      = CELL_W - GROUP_W,
    parameter int NUM_GROUPS   = 8,
    parameter int ROW_W        = 8,
    parameter int DOM_W        = 3,
    parameter int RATE_W       = 10,
    parameter int RATE_CAP     = 255,
    parameter int HOLD_W       = 7,
    parameter int DOM_MASK_W   = NUM_DOMAINS
) (
    input logic                        clk_core,
    input logic                        rst_core_n,
    input logic       [ NUM_PORTS-1:0] stage_overflow,
    input logic       [     OCC_W-1:0] stage_occ     [  NUM_PORTS],
    input logic       [ NUM_PORTS-1:0] stage_pop,
    input logic       [ NUM_PORTS-1:0] push,
    input logic       [  CREDIT_W-1:0] lost_count    [  NUM_PORTS],
    input logic       [  CREDIT_W-1:0] credit_count  [  NUM_PORTS],
    input logic       [ NUM_PORTS-1:0] hold_valid,
    input logic       [ NUM_PORTS-1:0] hold_write,
    input logic       [NUM_GROUPS-1:0] read_issue,
    input logic       [     ROW_W-1:0] read_row      [ NUM_GROUPS],
    input logic       [     ROW_W-1:0] write_row_a   [ NUM_GROUPS],
    input logic       [NUM_GROUPS-1:0] write_a,
    input logic       [NUM_GROUPS-1:0] write_b,
    input logic       [NUM_GROUPS-1:0] group_valid,
    input logic       [NUM_GROUPS-1:0] group_first,
    input logic       [NUM_GROUPS-1:0] group_take,
    input logic       [ NUM_PORTS-1:0] resetting,
    input logic       [ NUM_PORTS-1:0] loss_found,
    input logic       [ NUM_PORTS-1:0] reply_lost,
    input logic       [ NUM_PORTS-1:0] reset_start,
    input logic       [ NUM_PORTS-1:0] dn_eof,
    input logic       [ NUM_PORTS-1:0] dn_crc_ok,
    input up_frame_t                   dn_frame      [  NUM_PORTS],
    input logic                        write_now,
    input logic                        rd_issue,
    input logic                        rd_pend,
    input logic       [    CELL_W-1:0] rd_cell,
    input logic       [ NUM_CELLS-1:0] free_map,
    input logic       [    CELL_W-1:0] free_cell,
    input logic       [    CELL_W-1:0] free_queue    [QUEUE_DEPTH],
    input logic       [   COUNT_W-1:0] queue_count,
    input logic                        search_valid,
    input logic       [   INDEX_W-1:0] search_group,
    input logic       [          11:0] list_count    [NUM_DOMAINS],
    input logic       [          11:0] min_used      [NUM_DOMAINS],
    input logic       [          11:0] pool_used     [NUM_DOMAINS],
    input logic       [          11:0] pool_total,
    input dom_cfg_t                    dom_cfg       [NUM_DOMAINS],
    input logic       [          11:0] pool_cells,
    input logic       [  CREDIT_W-1:0] up_sent,
    input logic       [  CREDIT_W-1:0] up_seen,
    input logic                        head_taken,
    input logic                        body_offer,
    input logic                        ack_offer,
    input logic                        orphans_held,
    input logic                        up_valid,
    input up_shared_t                  up_frame,
    input logic                        up_taken,
    input logic                        parent_reset,
    input logic                        nxt_valid,
    input logic                        nxt_take,
    input logic       [DOM_MASK_W-1:0] backlog,
    input logic                        dom_found,
    input logic                        pick_now,
    input logic                        rd_want,
    input logic       [           6:0] deficit       [NUM_DOMAINS],
    input logic       [     DOM_W-1:0] rd_dom,
    input logic                        charge,
    input logic       [DOM_MASK_W-1:0] rate_ready,
    input logic       [DOM_MASK_W-1:0] holding,
    input logic       [    HOLD_W-1:0] hold_weight,
    input logic       [    RATE_W-1:0] rate_credit   [NUM_DOMAINS]
);

  default clocking cb @(posedge clk_core);
  endclocking

  default disable iff (!rst_core_n);

  // ===========================================================================
  // Staging and credits
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [SEQ_W-1:0] expect_seq;
    logic             is_head;
    logic [SEQ_W-1:0] head_seq;

    assign is_head  = dn_eof[p] && dn_crc_ok[p] && dn_frame[p].kind == UP_KIND_REPLY_HEAD;
    assign head_seq = dn_frame[p].payload[15:11];

    // Own count of the sequence, cleared while the port is in a credit reset
    always_ff @(posedge clk_core) begin
      if (!rst_core_n || resetting[p]) begin
        expect_seq <= '0;
      end else if (is_head) begin
        expect_seq <= head_seq + 1'b1;
      end
    end

    a_seq_gap_fails :
    assert property (is_head && !resetting[p] && head_seq != expect_seq |-> loss_found[p]);
    a_stage_bound :
    assert property (stage_occ[p] <= OCC_W'(REPLY_WINDOW));
    a_overflow_fails :
    assert property (stage_overflow[p] && !resetting[p] |-> loss_found[p]);

    // Replies staged and looked up in all, and the staged count at the loss
    int unsigned staged;
    int unsigned looked_up;
    int unsigned staged_at_loss;
    logic        waiting;
    logic        ahead_done;

    assign ahead_done = waiting && looked_up == staged_at_loss;

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        staged         <= 0;
        looked_up      <= 0;
        staged_at_loss <= 0;
        waiting        <= 1'b0;
      end else begin
        staged    <= staged + 32'(push[p]);
        looked_up <= looked_up + 32'(stage_pop[p]);
        if (reply_lost[p] || reset_start[p]) begin
          waiting <= 1'b0;
        end else if (loss_found[p] && !waiting) begin
          waiting        <= 1'b1;
          staged_at_loss <= staged;
        end
      end
    end

    // A loss fails the port once the replies staged ahead of it are taken,
    // and no later reply is taken before the failure
    a_loss_waits :
    assert property (reply_lost[p] |-> ahead_done
                     || (loss_found[p] && !waiting && staged == looked_up + 32'(stage_pop[p])));
    a_loss_fails :
    assert property (ahead_done |-> reply_lost[p]);
    a_loss_in_order :
    assert property (waiting && stage_pop[p] |-> looked_up != staged_at_loss);

    // The far ends of the testbenches keep to the window. A far end that kept
    // its counts over a core reset of the hub may overrun it during the credit
    // reset, where the reply is dropped and joins the reset.
    a_no_overflow :
    assert property (!resetting[p] |-> !stage_overflow[p]);

    // A holding register is written out before the port's next reply
    a_hold_empty :
    assert property (push[p] |-> !hold_valid[p] || hold_write[p]);
    a_pop_taken :
    assert property (stage_pop[p] |-> stage_occ[p] != '0);

    // Replies the far end has sent since the ack, started from the base
    logic [CREDIT_W-1:0] far_sent;
    logic                synced;

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        far_sent <= '0;
        synced   <= 1'b0;
      end else if (resetting[p]) begin
        far_sent <= credit_count[p];
      end else begin
        far_sent <= far_sent + CREDIT_W'(push[p]) + lost_count[p];
        synced   <= synced || $past(resetting[p]);
      end
    end

    a_credits_free :
    assert property (synced && !resetting[p] |->
                     CREDIT_W'(credit_count[p] - far_sent) == CREDIT_W'(REPLY_WINDOW - 32'(stage_occ[p])));
  end

  // ===========================================================================
  // Staging groups and select stage
  // ===========================================================================

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    a_row_apart :
    assert property (read_issue[g] && write_a[g] |-> read_row[g] != write_row_a[g]);
    a_port_b_once :
    assert property (!(read_issue[g] && write_b[g]));
    a_take_full :
    assert property (group_take[g] |-> group_valid[g]);
    a_first_taken :
    assert property (group_take[g] && group_first != '0 |-> group_first[g]);
  end

  a_one_group :
  assert property ($onehot0(group_take));

  // ===========================================================================
  // Upstream sender
  // ===========================================================================

  logic [CREDIT_W-1:0] up_credit;
  assign up_credit = up_seen - up_sent;

  a_up_credit :
  assert property (head_taken |-> up_credit != '0 && up_credit <= CREDIT_W'(32));
  a_ack_no_orphans :
  assert property (up_taken && ack_offer |-> !orphans_held);
  a_up_taken_valid :
  assert property (up_taken |-> up_valid);
  a_body_offered :
  assert property (head_taken |=> body_offer);

  // Upstream sequence, restarted by every reset from the parent
  logic [SEQ_W-1:0] up_expect_seq;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n || parent_reset) begin
      up_expect_seq <= '0;
    end else if (head_taken) begin
      up_expect_seq <= up_expect_seq + 1'b1;
    end
  end

  a_up_seq :
  assert property (head_taken |-> up_frame.payload[15:11] == up_expect_seq);
  a_up_no_head_at_reset :
  assert property (parent_reset |-> !(up_valid && up_frame.kind == UP_KIND_REPLY_HEAD));
  a_up_register_dropped :
  assert property (parent_reset |=> !nxt_valid);

  // ===========================================================================
  // Cells: nothing lost or duplicated, reservations cover held replies
  // ===========================================================================

  a_one_access :
  assert property (!(write_now && rd_issue));

  // ===========================================================================
  // Free cells: map and queue disjoint, the queue never lags the map
  // ===========================================================================

  localparam int GROUP_SIZE = 1 << GROUP_W;

  logic [NUM_CELLS-1:0] queued;
  logic                 queue_unique;
  logic                 search_group_any;

  always_comb begin
    queued       = '0;
    queue_unique = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (32'(i) < 32'(queue_count)) begin
        queue_unique = queue_unique && !queued[free_queue[i]] && !free_map[free_queue[i]]
                       && 32'(free_queue[i]) < NUM_CELLS;
        queued[free_queue[i]] = 1'b1;
      end
    end
    search_group_any = 1'b0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      if (c / GROUP_SIZE == 32'(search_group)) search_group_any = search_group_any || free_map[c];
    end
  end

  a_free_cell :
  assert property (write_now |-> queue_count != '0 && free_cell == free_queue[0]);
  a_queue_bound :
  assert property (32'(queue_count) + 32'(search_valid) <= QUEUE_DEPTH);
  a_queue_unique :
  assert property (queue_unique);
  a_search_group :
  assert property (search_valid |-> search_group_any);
  a_queue_ahead :
  assert property (free_map != '0 || search_valid |-> 32'(queue_count) + 32'(search_valid) >= 2);
  a_return_held :
  assert property (rd_pend |-> !queued[rd_cell] && !free_map[rd_cell]);

  logic [31:0] cells_seen;
  logic [31:0] cells_held;
  logic [31:0] cells_reserved;

  always_comb begin
    cells_seen     = 32'($countones(free_map)) + 32'(queue_count) + 32'(NUM_DOMAINS) + 32'(rd_pend);
    cells_held     = 32'(rd_pend);
    cells_reserved = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      cells_seen     = cells_seen + 32'(list_count[d]);
      cells_held     = cells_held + 32'(list_count[d]);
      cells_reserved = cells_reserved + 32'(min_used[d]) + 32'(pool_used[d]);
    end
  end

  a_cells_conserved :
  assert property (cells_seen == 32'(NUM_CELLS));
  a_cells_reserved :
  assert property (cells_held <= cells_reserved);

  // The cell being written is still reserved, so with the configured limits
  // at least one cell is free
  a_write_room :
  assert property (write_now |-> cells_held < cells_reserved);

  logic [11:0] pool_sum;
  always_comb begin
    pool_sum = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) pool_sum = pool_sum + pool_used[d];
  end

  a_pool_total :
  assert property (pool_sum == pool_total);

  // Reserved minimums and the pool, while the configuration holds
  logic [9:0] min_cells[NUM_DOMAINS];
  logic [9:0] min_cells_q[NUM_DOMAINS];
  logic [11:0] pool_cells_q;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) min_cells[d] = dom_cfg[d].min_cells;
  end

  always_ff @(posedge clk_core) begin
    min_cells_q  <= min_cells;
    pool_cells_q <= pool_cells;
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    a_min_kept :
    assert property (min_cells_q[d] == min_cells[d] |-> min_used[d] <= 12'(min_cells[d]));
  end

  a_pool_kept :
  assert property (pool_cells_q == pool_cells |-> pool_total <= pool_cells);

  // ===========================================================================
  // Reader: a pick whenever the reply register is free, line rate
  // ===========================================================================

  a_rounds_suffice :
  assert property (backlog != '0 |-> dom_found);
  a_pick_when_free :
  assert property ((!nxt_valid || nxt_take) && !rd_want && !rd_pend && backlog != '0 |-> pick_now);
  a_read_in_time :
  assert property (rd_pend |-> $past(pick_now, 2) || $past(pick_now, 3));

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_deficit
    a_deficit_bound :
    assert property (backlog[d] |-> deficit[d] < 7'd76);
  end

  // ===========================================================================
  // Reader: rate credits ahead of the deficits
  // ===========================================================================

  logic [NUM_DOMAINS-1:0] rate_first;
  logic                   picked;
  logic [     HOLD_W-1:0] hold_sum;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      rate_first <= '0;
      picked     <= 1'b0;
    end else begin
      rate_first <= backlog & rate_ready;
      picked     <= pick_now;
    end
  end

  always_comb begin
    hold_sum = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (list_count[d] != '0) begin
        hold_sum = hold_sum + HOLD_W'((dom_cfg[d].weight == '0) ? 4'd1 : dom_cfg[d].weight);
      end
    end
  end

  a_rate_first :
  assert property (picked && rate_first != '0 |-> rate_first[rd_dom]);
  a_hold_weight :
  assert property (hold_weight == hold_sum);

  localparam logic signed [RATE_W-1:0] CAP = RATE_W'(RATE_CAP);
  localparam logic signed [RATE_W-1:0] ONE = 1;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_rate
    logic signed [RATE_W-1:0] credit_now;
    logic signed [RATE_W-1:0] cost_now;
    logic                     charged;

    assign credit_now = rate_credit[d];
    assign cost_now   = RATE_W'(hold_weight);
    assign charged    = charge && rd_dom == DOM_W'(d);

    a_rate_range :
    assert property (credit_now <= CAP && credit_now >= -CAP);
    // Last cycle's credit and whether it could change
    logic signed [RATE_W-1:0] credit_last;
    logic                     still_last;
    logic                     store_last;

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        credit_last <= '0;
        still_last  <= 1'b0;
        store_last  <= 1'b0;
      end else begin
        credit_last <= credit_now;
        still_last  <= !head_taken && !charged;
        store_last  <= head_taken && holding[d] && credit_now >= cost_now - ONE && !charged;
      end
    end

    a_rate_gain :
    assert property (still_last |-> credit_now == credit_last);
    a_rate_holder_store :
    assert property (store_last |-> credit_now == credit_last);
    a_rate_holding :
    assert property (holding[d] == (list_count[d] != '0));
  end

endmodule

bind nsk_sc_merge nsk_sc_merge_chk #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_DOMAINS (NUM_DOMAINS),
    .NUM_CELLS   (NUM_CELLS),
    .CELL_W      (CELL_W),
    .REPLY_WINDOW(REPLY_WINDOW),
    .NUM_GROUPS  (NUM_GROUPS),
    .ROW_W       (STAGE_ROW_W),
    .DOM_W       (DOM_W),
    .RATE_W      (RATE_W),
    .RATE_CAP    (RATE_CAP),
    .HOLD_W      (HOLD_W)
) u_chk (
    .clk_core      (clk_core),
    .rst_core_n    (rst_core_n),
    .stage_overflow(stage_overflow),
    .stage_occ     (stage_occ),
    .stage_pop     (stage_pop),
    .push          (push),
    .lost_count    (lost_count),
    .credit_count  (credit.count),
    .hold_valid    (hold_valid),
    .hold_write    (hold_write),
    .read_issue    (read_issue),
    .read_row      (read_row),
    .write_row_a   (write_row_a),
    .write_a       (write_a),
    .write_b       (write_b),
    .group_valid   (group_valid),
    .group_first   (group_first),
    .group_take    (group_take),
    .resetting     (resetting),
    .loss_found    (loss_found),
    .reply_lost    (alloc.reply_lost),
    .reset_start   (alloc.reset_start),
    .dn_eof        (dn_rx.eof),
    .dn_crc_ok     (dn_rx.crc_ok),
    .dn_frame      (dn_rx.frame),
    .write_now     (write_now),
    .rd_issue      (rd_issue),
    .rd_pend       (rd_pend),
    .rd_cell       (rd_cell),
    .free_map      (free_map),
    .free_cell     (free_cell),
    .free_queue    (free_queue),
    .queue_count   (queue_count),
    .search_valid  (search_valid),
    .search_group  (search_group),
    .list_count    (list_count),
    .min_used      (min_used),
    .pool_used     (pool_used),
    .pool_total    (pool_total),
    .dom_cfg       (cfg.dom),
    .pool_cells    (cfg.glb.pool_cells),
    .up_sent       (up_sent),
    .up_seen       (up_seen),
    .head_taken    (head_taken),
    .body_offer    (body_offer),
    .ack_offer     (ack_offer),
    .orphans_held  (alloc.orphans_held),
    .up_valid      (upreply.valid),
    .up_frame      (upreply.frame),
    .up_taken      (upreply.taken),
    .parent_reset  (parent_reset),
    .nxt_valid     (nxt_valid),
    .nxt_take      (nxt_take),
    .backlog       (backlog),
    .dom_found     (dom_found),
    .pick_now      (pick_now),
    .rd_want       (rd_want),
    .deficit       (deficit),
    .rd_dom        (rd_dom),
    .charge        (charge),
    .rate_ready    (rate_ready),
    .holding       (holding),
    .hold_weight   (hold_weight),
    .rate_credit   (rate_credit)
);
