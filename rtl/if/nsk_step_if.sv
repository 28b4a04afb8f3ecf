// =============================================================================
// nsk_step_if.sv : equalization steps between a port's two lanes
// =============================================================================

interface nsk_step_if ();
  import nsk_pkg::*;

  // Step taken by the transmit lane, in the cycle it presents word 0 of the
  // step's frame. codes is the move of E, so a carry reports the step alone.
  logic                   take;
  logic signed [3:0]      codes;

  // Series running or pending on the transmit lane
  logic                   busy;

  // Predicted capture offset of the receive lane in T/256 units, held
  // register included, for the depth choice at a request
  logic [CAP_OFFSET_W-1:0] offset;

  modport tx (
    output take, codes, busy,
    input  offset
  );

  modport rx (
    input  take, codes, busy,
    output offset
  );

endinterface
