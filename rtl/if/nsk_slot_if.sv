// =============================================================================
// nsk_slot_if.sv : per-port slot contents from the arbiter to transmit lanes
// =============================================================================

interface nsk_slot_if #(
  parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS
) ();
  import nsk_pkg::*;

  // One frame per valid pulse, the cycle after the selector's sel cycle
  logic                     valid;
  logic [LANE_COUNT_W-1:0]  frame_count;   // low bits of the frame count
  cmd_t                     fc     [NUM_PORTS];
  dn_shared_t               shared [NUM_PORTS];

  // From the lanes: the frame at the selector stage falls in the port's
  // equalization drop window and must carry no slow control or echo
  logic [NUM_PORTS-1:0]     drop_window;

  modport arb  (output valid, frame_count, fc, shared, input  drop_window);
  modport lane (input  valid, frame_count, fc, shared, output drop_window);

endinterface
