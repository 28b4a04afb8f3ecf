// =============================================================================
// nsk_phase_if.sv : averaged DDMTD phase of every receive lane
// =============================================================================

interface nsk_phase_if #(
  parameter int NUM_LANES = nsk_pkg::LARGE_NUM_PORTS + 1
) ();
  import nsk_pkg::*;

  // Delay from the rx_clk rising edge to the next clk_core rising edge, in
  // units of T/239 with PHASE_FRAC_W fraction bits, global offset applied
  logic [PHASE_W-1:0]   phase [NUM_LANES];
  logic [SUBCYCLE_W-1:0] sub  [NUM_LANES];  // same delay in T/256 units, floor
  logic [NUM_LANES-1:0] valid;
  logic [NUM_LANES-1:0] update;     // one pulse per averaged result

  modport ddmtd (output phase, sub, valid, update);
  modport user  (input  phase, sub, valid, update);

endinterface
