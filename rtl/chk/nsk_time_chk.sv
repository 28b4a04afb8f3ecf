// =============================================================================
// nsk_time_chk.sv : bound assertions of the frame phase and time unit
// =============================================================================

module nsk_time_chk
  import nsk_pkg::*;
#(
    parameter int NUM_LANES = 1
) (
    input logic                            clk_core,
    input logic                            rst_core_n,
    input logic                            up_sof,
    input logic                            phase,
    input logic        [    NUM_LANES-1:0] lane_phase,
    input logic                            sel,
    input logic                            load,
    input logic                            reload,
    input logic        [FRAME_COUNT_W-1:0] load_count,
    input logic        [FRAME_COUNT_W-1:0] frame_count,
    input logic                            timed_valid,
    input logic                            timed_taken,
    input logic        [FRAME_COUNT_W-1:0] head_frame,
    input logic        [              6:0] tq_fill,
    input time_state_e                     state
);

  default clocking cb @(posedge clk_core);
  endclocking

  default disable iff (!rst_core_n);

  // ===========================================================================
  // Frame phase
  // ===========================================================================

  // One sel cycle per frame, and upstream word 0 always lands on phase 0
  // from the next frame on
  a_sel_single :
  assert property (sel |=> !sel);
  a_phase_follow :
  assert property (up_sof |-> ##2 !phase);
  a_sel_is_phase :
  assert property (sel == phase);

  // Lane copies are reset and stepped with the master, so they never differ
  a_lane_phase_equal :
  assert property (lane_phase == {NUM_LANES{phase}});

  // ===========================================================================
  // Frame counter
  // ===========================================================================

  a_count_step :
  assert property (sel && !load |=> frame_count == $past(frame_count) + 1'b1);
  a_count_hold :
  assert property (!sel |=> frame_count == $past(frame_count));
  a_count_load :
  assert property (sel && load |=> frame_count == $past(load_count));

  // Reload event with the slot of the first frame of a changed count
  logic jump_seen;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      jump_seen <= 1'b0;
    end else if (sel) begin
      jump_seen <= load && (load_count != frame_count + 1'b1);
    end
  end

  a_reload_after_jump :
  assert property (reload == $past(sel && jump_seen));
  a_state_known :
  assert property (!$isunknown(state));

  // ===========================================================================
  // Timed queue
  // ===========================================================================

  a_fill_range :
  assert property (tq_fill <= 7'(TIMEQ_DEPTH));
  a_taken_valid :
  assert property (timed_taken |-> timed_valid && sel);
  a_never_early :
  assert property (timed_valid |-> head_frame <= frame_count);

endmodule

bind nsk_time nsk_time_chk #(
    .NUM_LANES(NUM_LANES)
) u_time_chk (
    .clk_core   (clk_core),
    .rst_core_n (rst_core_n),
    .up_sof     (up_sof),
    .phase      (phase_q),
    .lane_phase (ftime.lane_phase[NUM_LANES-1:0]),
    .sel        (sel),
    .load       (load),
    .reload     (ftime.reload),
    .load_count (msg_count),
    .frame_count(count_q),
    .timed_valid(ftime.timed_valid),
    .timed_taken(ftime.timed_taken),
    .head_frame (u_queue.slot_q[0].fire_frame),
    .tq_fill    (tq_fill),
    .state      (state_q)
);
