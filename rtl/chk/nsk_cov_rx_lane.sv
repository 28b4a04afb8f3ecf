// =============================================================================
// nsk_cov_rx_lane.sv : lock and capture-path cover points
// =============================================================================

module nsk_cov_rx_lane
  import nsk_pkg::*;
(
    input logic        clk_core,
    input logic        rst_core_n,
    input lane_state_e state,
    input logic        relock,
    input logic        lost,
    input logic        cap_fall,
    input logic        cap_late,
    input logic        cap_switch,
    input logic        follow,
    input logic        realign,
    input logic        cut_end
);

  // Import std explicitly. A covergroup parsed ahead of the testbench
  // otherwise hides std::mailbox from it in this Verilator release (5.052).
  import std::*;

  typedef enum logic [1:0] {
    CAUSE_FIRST = 2'd0,
    CAUSE_DOWN  = 2'd1,
    CAUSE_ALIGN = 2'd2,
    CAUSE_CHECK = 2'd3
  } relock_cause_e;

  // ===========================================================================
  // Relock cause
  // ===========================================================================

  // The lost pulse comes one cycle after the lane leaves LANE_UP, so the
  // state seen with it is the one the lane fell to
  relock_cause_e cause;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      cause <= CAUSE_FIRST;
    end else begin
      if (lost) begin
        unique case (state)
          LANE_ALIGN: cause <= CAUSE_ALIGN;
          LANE_CHECK: cause <= CAUSE_CHECK;
          default:    cause <= CAUSE_DOWN;
        endcase
      end
    end
  end

  // ===========================================================================
  // Lock state transitions
  // ===========================================================================

  // Transition bins take literal values only in this Verilator, so the state
  // codes are written out (0 down, 1 align, 2 phase, 3 check, 4 up)
  logic [2:0] state_code;

  assign state_code = state;

  // Values are passed to sample(). In this Verilator release a covergroup of
  // a module with several instances reads the signals of the last instance
  // only, whether sampled on its own event or called.
  covergroup cg_rx_lane_state with function sample (logic [2:0] sampled_state);
    cp_transition: coverpoint sampled_state {
      bins down_align = (3'd0 => 3'd1);
      bins align_phase = (3'd1 => 3'd2);
      bins align_down = (3'd1 => 3'd0);
      bins phase_check = (3'd2 => 3'd3);
      bins phase_down = (3'd2 => 3'd0);
      bins check_up = (3'd3 => 3'd4);
      bins check_phase = (3'd3 => 3'd2);
      bins check_align = (3'd3 => 3'd1);
      bins check_down = (3'd3 => 3'd0);
      bins up_check = (3'd4 => 3'd3);
      bins up_align = (3'd4 => 3'd1);
      bins up_down = (3'd4 => 3'd0);
    }
  endgroup

  // ===========================================================================
  // Relock cause and capture path at lock
  // ===========================================================================

  covergroup cg_rx_lane_relock with function sample (
      relock_cause_e sampled_cause, logic sampled_fall, logic sampled_late
  );
    cp_cause: coverpoint sampled_cause {
      bins first = {CAUSE_FIRST};
      bins serdes = {CAUSE_DOWN};
      bins bad_frames = {CAUSE_ALIGN};
      bins edge_moved = {CAUSE_CHECK};
    }
    cp_path: coverpoint sampled_fall {bins direct = {1'b0}; bins falling = {1'b1};}
    cp_late: coverpoint sampled_late {bins first_edge = {1'b0}; bins second_edge = {1'b1};}
  endgroup

  // ===========================================================================
  // Path switch on low margin
  // ===========================================================================

  covergroup cg_rx_lane_switch with function sample (logic sampled_fall);
    cp_switch: coverpoint sampled_fall {bins to_direct = {1'b0}; bins to_falling = {1'b1};}
  endgroup

  // ===========================================================================
  // Frame ends in a follow window and late-flag changes while up
  // ===========================================================================

  typedef enum logic [1:0] {
    EVENT_REALIGN   = 2'd0,
    EVENT_CUT_END   = 2'd1,
    EVENT_LATE_KEPT = 2'd2
  } follow_event_e;

  covergroup cg_rx_lane_follow with function sample (follow_event_e sampled_event);
    cp_event: coverpoint sampled_event {
      bins realigned = {EVENT_REALIGN};
      bins cut_bad_end = {EVENT_CUT_END};
      bins late_change_kept_up = {EVENT_LATE_KEPT};
    }
  endgroup

  cg_rx_lane_state cov_state = new();
  cg_rx_lane_relock cov_relock = new();
  cg_rx_lane_switch cov_switch = new();
  cg_rx_lane_follow cov_follow = new();

  logic late_q;
  logic up_q;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      late_q <= 1'b0;
      up_q   <= 1'b0;
    end else begin
      late_q <= cap_late;
      up_q   <= state == LANE_UP;
    end
  end

  always_ff @(posedge clk_core) begin
    if (rst_core_n) begin
      cov_state.sample(state_code);
      if (relock) cov_relock.sample(cause, cap_fall, cap_late);
      if (cap_switch) cov_switch.sample(cap_fall);
      if (realign) cov_follow.sample(EVENT_REALIGN);
      if (cut_end) cov_follow.sample(EVENT_CUT_END);
      if (up_q && state == LANE_UP && cap_late != late_q && !follow) begin
        cov_follow.sample(EVENT_LATE_KEPT);
      end
    end
  end

endmodule

bind nsk_rx_lane nsk_cov_rx_lane u_cov (
    .clk_core  (clk_core),
    .rst_core_n(rst_core_n),
    .state     (rx.state),
    .relock    (rx.relock),
    .lost      (rx.lost),
    .cap_fall  (rx.cap_fall),
    .cap_late  (rx.cap_late),
    .cap_switch(rx.cap_switch),
    .follow    (u_lock.lock.follow),
    .realign   (realign),
    .cut_end   (cut_end)
);
