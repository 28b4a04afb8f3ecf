// =============================================================================
// nsk_cal.sv : round-trip calibration and equalization settings
// =============================================================================

// Placeholder: ports only, outputs tied off

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module nsk_cal
  import nsk_pkg::*;
#(
  parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
  parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
  input  logic      clk_core,
  input  logic      rst_core_n,
  nsk_cfg_if.unit   cfg,
  nsk_phase_if.user phase,
  nsk_dn_rx_if.user dn_rx,
  nsk_time_if.user  ftime,
  nsk_member_if.user member,
  nsk_echo_if.cal   echo,
  nsk_eq_if.cal     eq,
  nsk_stat_if.cal   stat
);

  assign echo.req_valid = 1'b0;
  assign echo.req_port  = '0;
  assign echo.req_id    = '0;
  assign eq.push        = 1'b0;
  assign eq.push_port   = '0;
  assign eq.frame       = '0;
  assign eq.depth       = '0;
  assign eq.parity      = 1'b0;
  assign eq.fine        = '0;
  assign stat.cal_busy  = 1'b0;
  assign stat.cal_done  = 1'b0;
  assign stat.cal_error = '0;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign stat.cal_rtt[p]    = '0;
    assign stat.cal_oneway[p] = '0;
  end

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
