// =============================================================================
// nsk_rx_lane.sv : receive lane, alignment and crossing
// =============================================================================

// Placeholder: ports only, outputs tied off

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module nsk_rx_lane
  import nsk_pkg::*;
#(
  parameter int LANE      = 0,
  parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS,
  parameter bit UPLINK    = 1'b0
) (
  input  logic                      clk_core,
  input  logic                      rst_core_n,
  input  logic                      rx_clk,
  input  logic                      rx_lock,
  input  logic [nsk_pkg::WORD_W-1:0] rx_word,
  output logic                      rx_bitslip,
  nsk_cfg_if.unit                   cfg,
  nsk_phase_if.user                 phase,
  nsk_lane_rx_if.lane               rx
);

  assign rx_bitslip    = 1'b0;
  assign rx.state      = LANE_DOWN;
  assign rx.up         = 1'b0;
  assign rx.sof        = 1'b0;
  assign rx.eof        = 1'b0;
  assign rx.crc_ok     = 1'b0;
  assign rx.dn         = '0;
  assign rx.up_fields  = '0;
  assign rx.cap_offset = '0;
  assign rx.cap_fall   = 1'b0;
  assign rx.cap_late   = 1'b0;
  assign rx.crc_err    = 1'b0;
  assign rx.hdr_err    = 1'b0;
  assign rx.relock     = 1'b0;
  assign rx.lost       = 1'b0;
  assign rx.cap_switch = 1'b0;

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
