// =============================================================================
// nsk_tx_lane.sv : transmit lane, equalization and framing
// =============================================================================

// Placeholder: ports only, outputs tied off

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module nsk_tx_lane
  import nsk_pkg::*;
#(
  parameter int LANE      = 0,
  parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS,
  parameter bit UPLINK    = 1'b0
) (
  input  logic                       clk_core,
  input  logic                       rst_core_n,
  output logic [nsk_pkg::WORD_W-1:0] tx_word,
  output logic [nsk_pkg::FINE_W-1:0] tx_fine,
  nsk_time_if.user                   ftime,
  nsk_lane_tx_if.lane                tx
);

  assign tx_word           = '0;
  assign tx_fine           = '0;
  assign tx.drop_window    = 1'b0;
  assign tx.launch         = 1'b0;
  assign tx.launch_fine    = '0;
  assign tx.applied_depth  = '0;
  assign tx.applied_parity = 1'b0;
  assign tx.applied_fine   = '0;
  assign tx.eq_pending     = 1'b0;
  assign tx.eq_done        = 1'b0;
  assign tx.eq_cancel      = 1'b0;
  assign tx.parity_error   = 1'b0;

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
