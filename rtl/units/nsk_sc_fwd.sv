// =============================================================================
// nsk_sc_fwd.sv : slow-control request admission and forwarding
// =============================================================================

// Placeholder: ports only, outputs tied off

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module nsk_sc_fwd
  import nsk_pkg::*;
#(
  parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
  parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS,
  parameter int CELL_W      = 10
) (
  input  logic        clk_core,
  input  logic        rst_core_n,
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

  assign scdn.valid             = '0;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign scdn.frame[p] = '0;
  end
  assign alloc.alloc_valid      = 1'b0;
  assign alloc.alloc_domain     = '0;
  assign alloc.prewrite_valid   = 1'b0;
  assign alloc.prewrite_cell    = '0;
  assign alloc.prewrite_tag     = '0;
  assign alloc.prewrite_gen     = '0;
  assign alloc.complete_valid   = 1'b0;
  assign alloc.complete_cell    = '0;
  assign alloc.complete_status  = ST_OK;
  assign alloc.complete_data    = '0;
  assign alloc.lookup_hit       = 1'b0;
  assign alloc.lookup_cell      = '0;
  assign inband.req_valid       = 1'b0;
  assign inband.req             = '0;
  assign stat.sc_timeout        = 1'b0;
  assign stat.sc_link_down      = 1'b0;
  assign stat.sc_reject         = 1'b0;

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
