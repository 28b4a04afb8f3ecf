// =============================================================================
// nsk_sc_merge.sv : reply buffer, fair merge and credits
// =============================================================================

// Placeholder: ports only, outputs tied off

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module nsk_sc_merge
  import nsk_pkg::*;
#(
  parameter int NUM_PORTS    = nsk_pkg::LARGE_NUM_PORTS,
  parameter int NUM_DOMAINS  = nsk_pkg::LARGE_NUM_DOMAINS,
  parameter int REPLY_WORDS  = nsk_pkg::LARGE_REPLY_WORDS,
  parameter int REPLY_WINDOW = nsk_pkg::LARGE_REPLY_WINDOW,
  parameter int CELL_W       = 10
) (
  input  logic          clk_core,
  input  logic          rst_core_n,
  nsk_cfg_if.unit       cfg,
  nsk_lane_rx_if.core   up_rx,
  nsk_dn_rx_if.user     dn_rx,
  nsk_time_if.user      ftime,
  nsk_sc_alloc_if.merge alloc,
  nsk_upreply_if.merge  upreply,
  nsk_credit_if.merge   credit,
  nsk_stat_if.sc_merge  stat
);

  assign alloc.alloc_ready    = 1'b0;
  assign alloc.alloc_cell     = '0;
  assign alloc.prewrite_ready = 1'b0;
  assign alloc.complete_ready = 1'b0;
  assign alloc.lookup_valid   = 1'b0;
  assign alloc.lookup_port    = '0;
  assign alloc.lookup_tag     = '0;
  assign alloc.lookup_gen     = '0;
  assign alloc.lookup_last    = 1'b0;
  assign upreply.valid        = 1'b0;
  assign upreply.frame        = '0;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign credit.count[p] = '0;
  end
  assign stat.sc_stale_reply  = 1'b0;
  assign stat.sc_pool_free    = '0;
  assign stat.sc_dom_replies  = '0;
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    assign stat.sc_dom_cells[d] = '0;
  end

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
