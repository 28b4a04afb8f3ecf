// =============================================================================
// nsk_eq_if.sv : equalization updates from calibration to transmit lanes
// =============================================================================

interface nsk_eq_if #(
  parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS
) ();
  import nsk_pkg::*;

  // One update request per push pulse, for the port in push_port
  logic                     push;
  logic [PORT_IDX_W-1:0]    push_port;
  logic [FRAME_COUNT_W-1:0] frame;
  logic [EQ_DEPTH_W-1:0]    depth;
  logic                     parity;
  logic [FINE_W-1:0]        fine;

  // Gathered lane status
  logic [EQ_DEPTH_W-1:0]    applied_depth  [NUM_PORTS];
  logic [NUM_PORTS-1:0]     applied_parity;
  logic [FINE_W-1:0]        applied_fine   [NUM_PORTS];
  logic [NUM_PORTS-1:0]     done;
  logic [NUM_PORTS-1:0]     cancel;
  logic [NUM_PORTS-1:0]     step;           // pulse: a step took effect

  modport cal (
    output push, push_port, frame, depth, parity, fine,
    input  applied_depth, applied_parity, applied_fine, done, cancel, step
  );

  modport gather (
    input  push, push_port, frame, depth, parity, fine,
    output applied_depth, applied_parity, applied_fine, done, cancel, step
  );

  modport user (
    input  push, push_port, frame, depth, parity, fine,
    input  applied_depth, applied_parity, applied_fine, done, cancel, step
  );

endinterface
