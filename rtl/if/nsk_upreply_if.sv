// =============================================================================
// nsk_upreply_if.sv : reply frames offered to the upstream transmit lane
// =============================================================================

interface nsk_upreply_if ();
  import nsk_pkg::*;

  // Offer held until taken, one upstream frame per take
  logic       valid;
  up_shared_t frame;
  logic       taken;

  modport merge (output valid, frame, input  taken);
  modport agg   (input  valid, frame, output taken);

endinterface
