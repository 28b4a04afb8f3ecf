// =============================================================================
// nsk_time_if.sv : frame phase, frame count, time message and timed command
// =============================================================================

interface nsk_time_if #(
    parameter int NUM_LANES = nsk_pkg::LARGE_NUM_PORTS + 1
) ();
  import nsk_pkg::*;

  // Transmit frame phase: 0 in cycles where word 0 of a frame at equalization
  // depth zero and parity zero sits in the transmit output register
  logic                       phase;

  // One copy of phase per transmit lane, always equal to phase
  logic [NUM_LANES-1:0]       lane_phase;

  // Selector stage: sel is high once per frame, in the cycle the slot
  // contents of the frame numbered frame_count are registered. The command
  // selector decides in the cycle before it.
  logic                       sel;
  logic [FRAME_COUNT_W-1:0]   frame_count;

  // Reload that changed the count, high with the slot of the first frame of
  // the new count (the cycle after that frame's sel cycle)
  logic                       reload;

  // Time message due in the frame at the selector stage
  logic                       msg_valid;
  logic [DN_PAYLOAD_W-1:0]    msg;

  // Timed command at the queue head, due in this or an earlier frame
  logic                       timed_valid;
  cmd_t                       timed_cmd;
  logic                       timed_taken;    // from the arbiter, in a sel cycle
  logic                       timed_late;     // from the arbiter, with timed_taken

  modport time_src (
    output phase, lane_phase, sel, frame_count, reload, msg_valid, msg,
    output timed_valid, timed_cmd,
    input  timed_taken, timed_late
  );

  modport arb (
    input  phase, lane_phase, sel, frame_count, reload, msg_valid, msg,
    input  timed_valid, timed_cmd,
    output timed_taken, timed_late
  );

  modport user (
    input  phase, lane_phase, sel, frame_count, reload, msg_valid, msg,
    input  timed_valid, timed_cmd, timed_taken, timed_late
  );

endinterface
