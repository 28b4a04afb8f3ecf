// =============================================================================
// nsk_time_chk.sv : bound assertions of the frame phase and time unit
// =============================================================================

module nsk_time_chk
  import nsk_pkg::*;
#(
    parameter int NUM_LANES = 1,
    parameter int OFFSET_W  = SUBCYCLE_W + 2
) (
    input logic                            clk_core,
    input logic                            rst_core_n,
    input logic                            up_sof,
    input logic        [     OFFSET_W-1:0] up_offset,
    input logic                            loaded,
    input logic                            phase,
    input logic        [    NUM_LANES-1:0] lane_phase,
    input logic                            sel,
    input logic                            load,
    input logic                            reload,
    input logic        [FRAME_COUNT_W-1:0] load_count,
    input logic        [FRAME_COUNT_W-1:0] frame_count,
    input logic                            timed_valid,
    input logic                            timed_taken,
    input logic                            head_valid,
    input logic        [FRAME_COUNT_W-1:0] head_frame,
    input logic        [              6:0] tq_fill,
    input logic                            tq_late,
    input logic                            tq_fired,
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

  // Move to an earlier capture, told by a lower capture offset at the new
  // parity once the counter is loaded
  localparam logic [FRAME_COUNT_W-1:0] MOVE_STEP = 2;

  logic [OFFSET_W-1:0] last_offset;
  logic                step_due;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      last_offset <= '0;
    end else if (up_sof) begin
      last_offset <= up_offset;
    end
  end

  assign step_due = up_sof && phase && loaded && (up_offset < last_offset);

  a_count_step :
  assert property (sel && !load && !step_due |=> frame_count == $past(frame_count) + 1'b1);
  a_count_hold :
  assert property (!sel |=> frame_count == $past(frame_count));
  a_count_load :
  assert property (sel && load && !step_due |=> frame_count == $past(load_count));

  // Every later frame keeps the parent's count across the move
  a_move_step :
  assert property (sel && !load && step_due |=> frame_count == $past(frame_count) + MOVE_STEP);
  a_move_step_load :
  assert property (sel && load && step_due |=> frame_count == $past(load_count) + 1'b1);

  // Reload event with the slot of the first frame of a changed count
  logic jump_seen;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      jump_seen <= 1'b0;
    end else if (sel) begin
      jump_seen <= step_due || (load && (load_count != frame_count + 1'b1));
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

  // An overdue head is offered, and no entry leaves unsent
  a_overdue_offered :
  assert property (head_valid && head_frame <= frame_count |-> timed_valid);
  a_no_drop :
  assert property (!timed_taken |=> tq_fill >= $past(tq_fill));
  a_late_fired :
  assert property (tq_late |-> tq_fired);

  // A head taken into the frame that a phase move cuts stays queued
  a_cut_kept :
  assert property (timed_taken && up_sof && phase |=> !tq_fired && tq_fill >= $past(tq_fill));

endmodule

bind nsk_time nsk_time_chk #(
    .NUM_LANES(NUM_LANES),
    .OFFSET_W (OFFSET_W)
) u_time_chk (
    .clk_core   (clk_core),
    .rst_core_n (rst_core_n),
    .up_sof     (up_sof),
    .up_offset  (up_rx.cap_offset),
    .loaded     (loaded_q),
    .phase      (phase_q),
    .lane_phase (ftime.lane_phase[NUM_LANES-1:0]),
    .sel        (sel),
    .load       (load),
    .reload     (ftime.reload),
    .load_count (msg_count),
    .frame_count(count_q),
    .timed_valid(ftime.timed_valid),
    .timed_taken(ftime.timed_taken),
    .head_valid (u_queue.head_valid),
    .head_frame (u_queue.slot_q[0].fire_frame),
    .tq_fill    (tq_fill),
    .tq_late    (tq_late),
    .tq_fired   (tq_fired),
    .state      (state_q)
);
