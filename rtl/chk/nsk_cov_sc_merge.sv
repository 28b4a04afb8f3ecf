// =============================================================================
// nsk_cov_sc_merge.sv : reply buffer, fairness and credit cover points
// =============================================================================

module nsk_cov_sc_merge
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
    input logic                         clk_core,
    input logic                         rst_core_n,
    input logic                         up_valid,
    input logic                         up_taken,
    input up_shared_t                   up_frame,
    input logic                         parent_reset,
    input logic       [  NUM_PORTS-1:0] reset_start,
    input logic                         rsv_valid,
    input logic                         rsv_ready,
    input logic       [  DOM_IDX_W-1:0] rsv_domain,
    input logic       [            4:0] rsv_cells,
    input logic       [           11:0] dom_cells   [NUM_DOMAINS],
    input logic       [           11:0] pool_free,
    input dom_cfg_t                     dom_cfg     [NUM_DOMAINS],
    input logic       [NUM_DOMAINS-1:0] dom_replies,
    input logic                         write_now,
    input logic       [            2:0] queue_count,
    input logic                         map_empty
);

  // Import std explicitly. A covergroup parsed ahead of the testbench
  // otherwise hides std::mailbox from it in this Verilator release (5.052).
  import std::*;

  localparam int DOM_W = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1;

  // ===========================================================================
  // Reply status
  // ===========================================================================

  sc_status_e status;
  logic       reply_head;

  assign status     = sc_status_e'(up_frame.payload[10:8]);
  assign reply_head = up_valid && up_taken && up_frame.kind == UP_KIND_REPLY_HEAD;

  covergroup cg_sc_merge_status @(posedge clk_core iff (rst_core_n && reply_head));
    cp_status: coverpoint status {
      bins ok = {ST_OK};
      bins ok_more = {ST_OK_MORE};
      bins timeout = {ST_TIMEOUT};
      bins link_down = {ST_LINK_DOWN};
      bins port_down = {ST_PORT_DOWN};
      bins bad_route = {ST_BAD_ROUTE};
      bins addr_error = {ST_ADDR_ERROR};
      bins bad_op = {ST_BAD_OP};
    }
  endgroup

  // ===========================================================================
  // Credit resets
  // ===========================================================================

  covergroup cg_sc_merge_credit @(posedge clk_core iff (rst_core_n && (parent_reset || reset_start != '0)));
    cp_parent: coverpoint parent_reset {bins upstream = {1'b1};}
    cp_port: coverpoint (reset_start != '0) {bins downstream = {1'b1};}
  endgroup

  // ===========================================================================
  // Deficit round robin with every domain backlogged
  // ===========================================================================

  logic             all_backlogged;
  logic [DOM_W-1:0] reply_dom;

  always_comb begin
    all_backlogged = 1'b1;
    reply_dom      = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (dom_cells[d] == '0) all_backlogged = 1'b0;
      if (dom_replies[d]) reply_dom = DOM_W'(d);
    end
  end

  covergroup cg_sc_merge_drr @(posedge clk_core iff (rst_core_n && dom_replies != '0 && all_backlogged));
    cp_domain: coverpoint reply_dom {bins domain[] = {[0 : NUM_DOMAINS - 1]};}
  endgroup

  // ===========================================================================
  // Reserved minimum and pool exhaustion
  // ===========================================================================

  logic min_spent;
  logic pool_short;

  always_comb begin
    min_spent = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (rsv_ready && 32'(rsv_domain) == d && dom_cells[d] >= 12'(dom_cfg[d].min_cells)) begin
        min_spent = 1'b1;
      end
    end
  end

  assign pool_short = rsv_valid && !rsv_ready && pool_free < 12'(rsv_cells);

  covergroup cg_sc_merge_cells @(posedge clk_core iff (rst_core_n && rsv_valid));
    cp_min_spent: coverpoint min_spent {bins from_pool = {1'b1};}
    cp_pool_short: coverpoint pool_short {bins refused = {1'b1};}
  endgroup

  // ===========================================================================
  // Free-cell queue levels at a write
  // ===========================================================================

  covergroup cg_sc_merge_free @(posedge clk_core iff (rst_core_n && write_now));
    cp_queue: coverpoint queue_count {bins level[] = {[1 : 4]};}
    cp_map_empty: coverpoint map_empty {bins empty = {1'b1};}
  endgroup

  cg_sc_merge_status cov_status = new();
  cg_sc_merge_credit cov_credit = new();
  cg_sc_merge_drr    cov_drr    = new();
  cg_sc_merge_cells  cov_cells  = new();
  cg_sc_merge_free   cov_free   = new();

endmodule

bind nsk_sc_merge nsk_cov_sc_merge #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
) u_cov (
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .up_valid    (upreply.valid),
    .up_taken    (upreply.taken),
    .up_frame    (upreply.frame),
    .parent_reset(alloc.parent_reset),
    .reset_start (alloc.reset_start),
    .rsv_valid   (alloc.rsv_valid),
    .rsv_ready   (alloc.rsv_ready),
    .rsv_domain  (alloc.rsv_domain),
    .rsv_cells   (alloc.rsv_cells),
    .dom_cells   (stat.sc_dom_cells),
    .pool_free   (stat.sc_pool_free),
    .dom_cfg     (cfg.dom),
    .dom_replies (stat.sc_dom_replies),
    .write_now   (write_now),
    .queue_count (queue_count),
    .map_empty   (free_map == '0)
);
