// =============================================================================
// nsk_fc_arb.sv : command selector and per-port slot arbiter
// =============================================================================

// Placeholder: ports only, outputs tied off

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module nsk_fc_arb
  import nsk_pkg::*;
#(
  parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
  parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
  input  logic        clk_core,
  input  logic        rst_core_n,
  nsk_cfg_if.unit     cfg,
  nsk_lane_rx_if.core up_rx,
  nsk_time_if.arb     ftime,
  nsk_domcmd_if.arb   domcmd,
  nsk_member_if.user  member,
  nsk_echo_if.arb     echo,
  nsk_scdn_if.arb     scdn,
  nsk_slot_if.arb     slot
);

  assign ftime.timed_taken       = 1'b0;
  assign ftime.timed_late        = 1'b0;
  assign domcmd.head_taken       = '0;
  assign domcmd.throttle_on_taken = 1'b0;
  assign domcmd.head_wait        = '0;
  assign echo.req_taken          = 1'b0;
  assign scdn.taken              = '0;
  assign slot.valid              = 1'b0;
  assign slot.frame_count        = '0;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign slot.fc[p]     = '0;
    assign slot.shared[p] = '0;
  end

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
