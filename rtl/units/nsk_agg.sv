// =============================================================================
// nsk_agg.sv : status aggregation and upstream frame contents
// =============================================================================

// Placeholder: ports only, outputs tied off

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module nsk_agg
  import nsk_pkg::*;
#(
  parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
  parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
  input  logic        clk_core,
  input  logic        rst_core_n,
  nsk_cfg_if.unit     cfg,
  nsk_lane_rx_if.core up_rx,
  nsk_dn_rx_if.user   dn_rx,
  nsk_time_if.user    ftime,
  nsk_member_if.user  member,
  nsk_agg_if.agg      agg,
  nsk_upreply_if.agg  upreply,
  nsk_lane_tx_if.core up_tx,
  nsk_stat_if.agg     stat
);

  assign agg.almost_full   = '0;
  assign agg.error         = '0;
  assign agg.reduce_valid  = 1'b0;
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    assign agg.max_fill[d]      = '0;
    assign agg.throttled[d]     = '0;
    assign stat.agg_max_fill[d]  = '0;
    assign stat.agg_throttled[d] = '0;
  end
  assign upreply.taken     = 1'b0;
  assign up_tx.valid       = 1'b0;
  assign up_tx.frame_count = '0;
  assign up_tx.fc          = '0;
  assign up_tx.shared      = '0;
  assign up_tx.credit      = '0;
  assign up_tx.dmask       = '0;
  assign up_tx.throttled   = '0;
  assign up_tx.fill        = '0;
  assign up_tx.fill_dom    = '0;
  assign up_tx.up_shared   = '0;
  assign up_tx.almost_full = '0;
  assign up_tx.error       = '0;
  assign up_tx.eq_push     = 1'b0;
  assign up_tx.eq_frame    = '0;
  assign up_tx.eq_depth    = '0;
  assign up_tx.eq_parity   = 1'b0;
  assign up_tx.eq_fine     = '0;
  assign stat.agg_almost_full = '0;
  assign stat.agg_error       = '0;
  assign stat.up_crc_cmd_drop = 1'b0;

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
