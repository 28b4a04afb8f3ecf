// =============================================================================
// nsk_echo_if.sv : echo requests from calibration and their launch times
// =============================================================================

interface nsk_echo_if #(
  parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS
) ();
  import nsk_pkg::*;

  // Request held until taken. A request goes into the frame of a sel cycle of
  // nsk_time_if, and req_taken pulses in the cycle after it.
  logic                     req_valid;
  logic [PORT_IDX_W-1:0]    req_port;
  logic [ECHO_ID_W-1:0]     req_id;
  logic                     req_taken;

  // Gathered from transmit lanes: word 0 of an echo request frame left
  logic [NUM_PORTS-1:0]     launch;
  logic [FINE_W-1:0]        launch_fine [NUM_PORTS];

  modport cal    (output req_valid, req_port, req_id, input  req_taken, launch, launch_fine);
  modport arb    (input  req_valid, req_port, req_id, output req_taken);
  modport gather (output launch, launch_fine);

endinterface
