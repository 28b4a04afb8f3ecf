// =============================================================================
// nsk_dom.sv : domain map, fencing and local domain controllers
// =============================================================================

// Placeholder: ports only, outputs tied off

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module nsk_dom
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
  nsk_agg_if.user     agg,
  nsk_member_if.dom   member,
  nsk_domcmd_if.dom   domcmd,
  nsk_stat_if.dom     stat
);

  assign member.active       = '0;
  assign member.fenced       = '0;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign member.dmask[p] = '0;
  end
  assign domcmd.head_valid   = '0;
  assign domcmd.throttle_on  = '0;
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    assign domcmd.head_code[d] = '0;
  end
  assign stat.dom_throttling = '0;
  assign stat.dom_clear      = '0;
  assign stat.dom_wait       = '0;
  assign stat.dom_qfull      = '0;
  assign stat.port_autofence = '0;
  assign stat.port_fenced    = '0;

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
