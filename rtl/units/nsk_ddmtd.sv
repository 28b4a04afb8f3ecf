// =============================================================================
// nsk_ddmtd.sv : DDMTD phase detectors and averaging engine
// =============================================================================

// Placeholder: ports only, outputs tied off

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module nsk_ddmtd
  import nsk_pkg::*;
#(
  parameter int NUM_LANES = nsk_pkg::LARGE_NUM_PORTS + 1
) (
  input  logic                 clk_core,
  input  logic                 rst_core_n,
  input  logic                 clk_helper,
  input  logic                 rst_helper_n,
  input  logic [NUM_LANES-1:0] rx_clk,
  nsk_cfg_if.unit              cfg,
  nsk_phase_if.ddmtd           phase
);

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    assign phase.phase[l] = '0;
  end
  assign phase.valid  = '0;
  assign phase.update = '0;

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
