// =============================================================================
// nsk_sc_merge_chk.sv : bound assertions of the reply buffer and merge
// =============================================================================

module nsk_sc_merge_chk
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter int NUM_CELLS   = 1024,
    parameter int CELL_W      = 10
) (
    input logic                     clk_core,
    input logic                     rst_core_n,
    input logic     [NUM_PORTS-1:0] stage_overflow,
    input logic                     write_now,
    input logic                     rd_issue,
    input logic                     rd_pend,
    input logic     [NUM_CELLS-1:0] free_map,
    input logic     [   CELL_W-1:0] free_cell,
    input logic     [         11:0] list_count    [NUM_DOMAINS],
    input logic     [         11:0] min_used      [NUM_DOMAINS],
    input logic     [         11:0] pool_used     [NUM_DOMAINS],
    input logic     [         11:0] pool_total,
    input dom_cfg_t                 dom_cfg       [NUM_DOMAINS],
    input logic     [         11:0] pool_cells,
    input logic     [          3:0] up_sent,
    input logic     [          3:0] up_seen,
    input logic                     head_taken,
    input logic                     body_offer,
    input logic                     up_valid,
    input logic                     up_taken
);

  default clocking cb @(posedge clk_core);
  endclocking

  default disable iff (!rst_core_n);

  // ===========================================================================
  // Staging and credits
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_no_overflow :
    assert property (!stage_overflow[p]);
  end

  a_up_credit :
  assert property (head_taken |-> 4'(up_sent - up_seen) < 4'd8);
  a_up_taken_valid :
  assert property (up_taken |-> up_valid);
  a_body_offered :
  assert property (head_taken |=> body_offer);

  // ===========================================================================
  // Cells: nothing lost or duplicated, reservations cover held replies
  // ===========================================================================

  a_free_cell :
  assert property (write_now |-> free_map[free_cell]);
  a_one_access :
  assert property (!(write_now && rd_issue));

  logic [31:0] cells_seen;
  logic [31:0] cells_held;
  logic [31:0] cells_reserved;

  always_comb begin
    cells_seen     = 32'($countones(free_map)) + 32'(NUM_DOMAINS) + 32'(rd_pend);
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

endmodule

bind nsk_sc_merge nsk_sc_merge_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS),
    .NUM_CELLS  (NUM_CELLS),
    .CELL_W     (CELL_W)
) u_chk (
    .clk_core      (clk_core),
    .rst_core_n    (rst_core_n),
    .stage_overflow(stage_overflow),
    .write_now     (write_now),
    .rd_issue      (rd_issue),
    .rd_pend       (rd_pend),
    .free_map      (free_map),
    .free_cell     (free_cell),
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
    .up_valid      (upreply.valid),
    .up_taken      (upreply.taken)
);
