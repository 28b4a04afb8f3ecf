// =============================================================================
// nsk_scdn_if.sv : slow-control frames offered to each downstream port
// =============================================================================

interface nsk_scdn_if #(
  parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS
) ();
  import nsk_pkg::*;

  // Offer held until taken, taken in a sel cycle of nsk_time_if
  logic [NUM_PORTS-1:0] valid;
  dn_shared_t           frame [NUM_PORTS];
  logic [NUM_PORTS-1:0] taken;

  modport fwd (output valid, frame, input  taken);
  modport arb (input  valid, frame, output taken);
  modport mon (input  valid, frame, taken);

endinterface
