// =============================================================================
// nsk_lane_tx_if.sv : one transmit lane's frame contents and status
// =============================================================================

interface nsk_lane_tx_if ();
  import nsk_pkg::*;

  // Downstream-format contents, one frame per valid pulse
  // Frame counts are the low LANE_COUNT_W bits; a scheduled frame lies less
  // than 2^(LANE_COUNT_W-1) frames ahead
  logic                     valid;
  logic [LANE_COUNT_W-1:0]  frame_count;
  cmd_t                     fc;
  dn_shared_t               shared;
  logic [CREDIT_W-1:0]      credit;       // sampled as the frame leaves
  dmask_t                   dmask;        // port's domains, for update cancels

  // Upstream-format contents. Word-0 fields are taken with valid, the
  // word-1 fields in the cycle before word 1 leaves.
  dmask_t                   throttled;
  logic [7:0]               fill;
  logic [DOM_IDX_W-1:0]     fill_dom;
  up_shared_t               up_shared;
  dmask_t                   almost_full;
  dmask_t                   error;

  // Scheduled equalization update
  logic                     eq_push;
  logic [LANE_COUNT_W-1:0]  eq_frame;
  logic [EQ_DEPTH_W-1:0]    eq_depth;
  logic                     eq_parity;
  logic [FINE_W-1:0]        eq_fine;
  logic [EQ_SIZE_W-1:0]     eq_size;
  logic [EQ_SPACING_W-1:0]  eq_spacing;

  // Lane status
  logic                     drop_window;
  logic                     launch;       // pulse: word 0 of an echo request left
  logic [FINE_W-1:0]        launch_fine;
  logic [EQ_DEPTH_W-1:0]    applied_depth;
  logic                     applied_parity;
  logic [FINE_W-1:0]        applied_fine;
  logic                     eq_pending;
  logic                     eq_done;      // pulse
  logic                     eq_cancel;    // pulse
  logic [EQ_STEPS_W-1:0]    eq_steps;     // steps not yet taken
  logic [31:0]              eq_end;       // frame of the last step
  logic                     eq_stopped;
  logic                     eq_range;
  logic                     eq_carry_wait;
  logic                     parity_error; // pulse
  logic                     upset;        // pulse: one voted copy repaired
  logic                     upset_fatal;  // pulse: vote could not repair

  modport core (
    output valid, frame_count, fc, shared, credit, dmask,
    output throttled, fill, fill_dom, up_shared, almost_full, error,
    output eq_push, eq_frame, eq_depth, eq_parity, eq_fine, eq_size, eq_spacing,
    input  drop_window, launch, launch_fine, applied_depth, applied_parity,
    input  applied_fine, eq_pending, eq_done, eq_cancel, parity_error,
    input  eq_steps, eq_end, eq_stopped, eq_range, eq_carry_wait,
    input  upset, upset_fatal
  );

  modport lane (
    input  valid, frame_count, fc, shared, credit, dmask,
    input  throttled, fill, fill_dom, up_shared, almost_full, error,
    input  eq_push, eq_frame, eq_depth, eq_parity, eq_fine, eq_size, eq_spacing,
    output drop_window, launch, launch_fine, applied_depth, applied_parity,
    output applied_fine, eq_pending, eq_done, eq_cancel, parity_error,
    output eq_steps, eq_end, eq_stopped, eq_range, eq_carry_wait,
    output upset, upset_fatal
  );

endinterface
