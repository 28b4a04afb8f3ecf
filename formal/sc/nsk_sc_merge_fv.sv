// =============================================================================
// nsk_sc_merge_fv.sv : reply buffer properties as one-expression assertions
// =============================================================================

module nsk_sc_merge_fv
  import nsk_pkg::*;
#(
    parameter int NUM_DOMAINS = 2,
    parameter int NUM_CELLS   = 8,
    parameter int CELL_W      = 3,
    parameter int QUEUE_DEPTH = 4,
    parameter int COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                     clk_core,
    input logic                     rst_core_n,
    input logic                     write_now,
    input logic                     rd_pend,
    input logic     [   CELL_W-1:0] rd_cell,
    input logic     [NUM_CELLS-1:0] free_map,
    input logic     [   CELL_W-1:0] free_queue [QUEUE_DEPTH],
    input logic     [  COUNT_W-1:0] queue_count,
    input logic     [         11:0] list_count [NUM_DOMAINS],
    input logic     [         11:0] min_used   [NUM_DOMAINS],
    input logic     [         11:0] pool_used  [NUM_DOMAINS],
    input dom_cfg_t                 dom_cfg    [NUM_DOMAINS],
    input logic     [         11:0] pool_cells
);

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

  // Nothing lost or duplicated, a write always finds a cell, a read gives back
  // a held cell, every held reply reserved, minimums kept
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
    end
  end

endmodule

bind nsk_sc_merge nsk_sc_merge_fv #(
    .NUM_DOMAINS(NUM_DOMAINS),
    .NUM_CELLS  (NUM_CELLS),
    .CELL_W     (CELL_W)
) u_fv (
    .clk_core   (clk_core),
    .rst_core_n (rst_core_n),
    .write_now  (write_now),
    .rd_pend    (rd_pend),
    .rd_cell    (rd_cell),
    .free_map   (free_map),
    .free_queue (free_queue),
    .queue_count(queue_count),
    .list_count (list_count),
    .min_used   (min_used),
    .pool_used  (pool_used),
    .dom_cfg    (cfg.dom),
    .pool_cells (cfg.glb.pool_cells)
);
