// =============================================================================
// nsk_sc_merge_fv.sv : reply buffer properties and list invariants
// =============================================================================

module nsk_sc_merge_fv
  import nsk_pkg::*;
#(
    parameter int NUM_DOMAINS = 2,
    parameter int NUM_CELLS   = 8,
    parameter int CELL_W      = 3,
    parameter int QUEUE_DEPTH = 4,
    parameter int COUNT_W     = $clog2(QUEUE_DEPTH + 1),
    parameter int GROUP_W     = (CELL_W + 1) / 2,
    parameter int INDEX_W     = CELL_W - GROUP_W,
    parameter int DOM_W       = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1
) (
    input logic                     clk_core,
    input logic                     rst_core_n,
    input logic                     write_now,
    input logic                     rd_want,
    input logic                     rd_pend,
    input logic     [    DOM_W-1:0] rd_dom,
    input logic     [   CELL_W-1:0] rd_cell,
    input logic     [   CELL_W-1:0] rd_next,
    input logic     [   CELL_W-1:0] free_cell,
    input logic     [NUM_CELLS-1:0] free_map,
    input logic     [   CELL_W-1:0] free_queue  [QUEUE_DEPTH],
    input logic     [  COUNT_W-1:0] queue_count,
    input logic                     search_valid,
    input logic     [  INDEX_W-1:0] search_group,
    input logic     [   CELL_W-1:0] list_head   [NUM_DOMAINS],
    input logic     [   CELL_W-1:0] list_tail   [NUM_DOMAINS],
    input logic     [         11:0] list_count  [NUM_DOMAINS],
    input logic     [         31:0] ram_word    [2*NUM_CELLS],
    input logic     [         11:0] min_used    [NUM_DOMAINS],
    input logic     [         11:0] pool_used   [NUM_DOMAINS],
    input logic     [         11:0] pool_total,
    input dom_cfg_t                 dom_cfg     [NUM_DOMAINS],
    input logic     [         11:0] pool_cells
);

  localparam int GROUP_SIZE = 1 << GROUP_W;

  logic [         31:0] cells_seen;
  logic [         31:0] cells_held;
  logic [         31:0] cells_reserved;
  logic [         31:0] pool_sum;
  logic                 min_kept;
  logic [NUM_CELLS-1:0] queued;

  always_comb begin
    queued = '0;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (32'(i) < 32'(queue_count)) queued[free_queue[i]] = 1'b1;
    end
    cells_seen     = 32'($countones(free_map)) + 32'(queue_count) + 32'(NUM_DOMAINS) + 32'(rd_pend);
    cells_held     = 32'(rd_pend);
    cells_reserved = '0;
    pool_sum       = '0;
    min_kept       = 1'b1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      cells_seen     = cells_seen + 32'(list_count[d]);
      cells_held     = cells_held + 32'(list_count[d]);
      cells_reserved = cells_reserved + 32'(min_used[d]) + 32'(pool_used[d]);
      pool_sum       = pool_sum + 32'(pool_used[d]);
      min_kept       = min_kept && (min_used[d] <= 12'(dom_cfg[d].min_cells));
    end
  end

  // ===========================================================================
  // Lists walked through the next pointers in the RAM
  // ===========================================================================

  logic [CELL_W-1:0] next_of     [  NUM_CELLS];
  logic [CELL_W-1:0] walk        [NUM_DOMAINS] [NUM_CELLS];
  logic [      31:0] length      [NUM_DOMAINS];
  logic [      31:0] owners      [  NUM_CELLS];
  logic              owned_once;
  logic              tails_found;
  logic              lengths_fit;

  // The head cell of a read in flight stays on its list until the read
  // completes, so it is walked as position 0 of that list.
  always_comb begin
    for (int c = 0; c < NUM_CELLS; c++) next_of[c] = ram_word[2*c+1][12+:CELL_W];
    lengths_fit = 1'b1;
    tails_found = 1'b1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      length[d]  = 32'(list_count[d]) + 32'(rd_pend && 32'(rd_dom) == d);
      walk[d][0] = list_head[d];
      for (int k = 1; k < NUM_CELLS; k++) walk[d][k] = next_of[walk[d][k-1]];
      lengths_fit = lengths_fit && length[d] < NUM_CELLS;
      for (int k = 0; k < NUM_CELLS; k++) begin
        if (32'(k) == length[d]) tails_found = tails_found && walk[d][k] == list_tail[d];
      end
    end
    owned_once = 1'b1;
    for (int c = 0; c < NUM_CELLS; c++) begin
      owners[c] = 32'(free_map[c]);
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        owners[c] = owners[c] + 32'(32'(i) < 32'(queue_count) && 32'(free_queue[i]) == c);
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        for (int k = 0; k < NUM_CELLS; k++) begin
          owners[c] = owners[c] + 32'(32'(k) <= length[d] && 32'(walk[d][k]) == c);
        end
      end
      owned_once = owned_once && owners[c] == 1;
    end
  end

  // ===========================================================================
  // Free-cell supply
  // ===========================================================================

  logic search_group_any;

  always_comb begin
    search_group_any = 1'b0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      if (c / GROUP_SIZE == 32'(search_group)) search_group_any = search_group_any || free_map[c];
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk_core) begin
    if (rst_core_n) begin
      a_cells_conserved : assert (cells_seen == 32'(NUM_CELLS));
      a_queue_apart :
      assert ((queued & free_map) == '0 && 32'($countones(queued)) == 32'(queue_count));
      a_free_cell : assert (!write_now || queue_count != '0);
      a_return_held : assert (!rd_pend || !(queued[rd_cell] || free_map[rd_cell]));
      a_cells_reserved : assert (cells_held <= cells_reserved);
      a_write_room : assert (!write_now || cells_held < cells_reserved);
      a_pool_bound : assert (pool_sum <= 32'(pool_cells));
      a_min_kept : assert (min_kept);

      // List invariants
      a_owned_once : assert (owned_once);
      a_list_length : assert (lengths_fit);
      a_list_tail : assert (tails_found);
      a_read_head :
      assert (!rd_pend || (rd_cell == list_head[rd_dom] && rd_next == next_of[rd_cell]));
      a_read_alone : assert (!(rd_pend && rd_want));
      a_read_backlog : assert (!rd_want || list_count[rd_dom] != '0);

      // Supply and accounting invariants
      a_take_head : assert (free_cell == free_queue[0]);
      a_queue_bound : assert (32'(queue_count) + 32'(search_valid) <= QUEUE_DEPTH);
      a_search_group : assert (!search_valid || search_group_any);
      a_queue_ahead :
      assert (!(free_map != '0 || search_valid) || 32'(queue_count) + 32'(search_valid) >= 2);
      a_pool_total : assert (pool_sum == 32'(pool_total));
    end
  end

`ifndef FORMAL
  // Same properties as concurrent SVA, for the simulation twin
  default clocking cb @(posedge clk_core);
  endclocking

  default disable iff (!rst_core_n); s_cells_conserved :
  assert property (cells_seen == 32'(NUM_CELLS));
  s_queue_apart :
  assert property ((queued & free_map) == '0 && 32'($countones(queued)) == 32'(queue_count));
  s_free_cell :
  assert property (write_now |-> queue_count != '0);
  s_return_held :
  assert property (rd_pend |-> !(queued[rd_cell] || free_map[rd_cell]));
  s_cells_reserved :
  assert property (cells_held <= cells_reserved);
  s_write_room :
  assert property (write_now |-> cells_held < cells_reserved);
  s_pool_bound :
  assert property (pool_sum <= 32'(pool_cells));
  s_min_kept :
  assert property (min_kept);
  s_owned_once :
  assert property (owned_once);
  s_list_length :
  assert property (lengths_fit);
  s_list_tail :
  assert property (tails_found);
  s_read_head :
  assert property (rd_pend |-> rd_cell == list_head[rd_dom] && rd_next == next_of[rd_cell]);
  s_read_alone :
  assert property (!(rd_pend && rd_want));
  s_read_backlog :
  assert property (rd_want |-> list_count[rd_dom] != '0);
  s_take_head :
  assert property (free_cell == free_queue[0]);
  s_queue_bound :
  assert property (32'(queue_count) + 32'(search_valid) <= QUEUE_DEPTH);
  s_search_group :
  assert property (search_valid |-> search_group_any);
  s_queue_ahead :
  assert property (free_map != '0 || search_valid |-> 32'(queue_count) + 32'(search_valid) >= 2);
  s_pool_total :
  assert property (pool_sum == 32'(pool_total));
`endif

endmodule

bind nsk_sc_merge nsk_sc_merge_fv #(
    .NUM_DOMAINS(NUM_DOMAINS),
    .NUM_CELLS  (NUM_CELLS),
    .CELL_W     (CELL_W)
) u_fv (
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .write_now   (write_now),
    .rd_want     (rd_want),
    .rd_pend     (rd_pend),
    .rd_dom      (rd_dom),
    .rd_cell     (rd_cell),
    .rd_next     (rd_next),
    .free_cell   (free_cell),
    .free_map    (free_map),
    .free_queue  (free_queue),
    .queue_count (queue_count),
    .search_valid(search_valid),
    .search_group(search_group),
    .list_head   (list_head),
    .list_tail   (list_tail),
    .list_count  (list_count),
    .ram_word    (g_ram_dp.u_ram.mem),
    .min_used    (min_used),
    .pool_used   (pool_used),
    .pool_total  (pool_total),
    .dom_cfg     (cfg.dom),
    .pool_cells  (cfg.glb.pool_cells)
);
