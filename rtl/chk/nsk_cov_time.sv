// =============================================================================
// nsk_cov_time.sv : timed command and phase move cover points
// =============================================================================

module nsk_cov_time
  import nsk_pkg::*;
(
    input logic                     clk_core,
    input logic                     rst_core_n,
    input logic                     push,
    input logic [FRAME_COUNT_W-1:0] push_frame,
    input logic [FRAME_COUNT_W-1:0] frame_count,
    input logic                     reject,
    input logic                     late,
    input logic                     fired,
    input logic                     moved,
    input logic                     step
);

  // Import std explicitly. A covergroup parsed ahead of the testbench
  // otherwise hides std::mailbox from it in this Verilator release (5.052).
  import std::*;

  typedef enum logic [2:0] {
    OUT_NONE         = 3'd0,
    OUT_ON_TIME      = 3'd1,
    OUT_LATE         = 3'd2,
    OUT_REMOVED      = 3'd3,
    OUT_REJECT_PAST  = 3'd4,
    OUT_REJECT_ORDER = 3'd5
  } timed_outcome_e;

  // ===========================================================================
  // Outcome of each insert and each head
  // ===========================================================================

  // The reject pulse is registered, so the insert that caused it is held for
  // one cycle
  logic           past_q;
  timed_outcome_e outcome;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      past_q <= 1'b0;
    end else begin
      past_q <= push && (push_frame <= frame_count);
    end
  end

  always_comb begin
    outcome = OUT_NONE;
    if (reject) begin
      outcome = past_q ? OUT_REJECT_PAST : OUT_REJECT_ORDER;
    end else if (fired) begin
      outcome = late ? OUT_LATE : OUT_ON_TIME;
    end else if (late) begin
      outcome = OUT_REMOVED;
    end
  end

  covergroup cg_time_timed @(posedge clk_core iff (rst_core_n && outcome != OUT_NONE));
    cp_outcome: coverpoint outcome {
      bins on_time = {OUT_ON_TIME};
      bins late = {OUT_LATE};
      bins removed = {OUT_REMOVED};
      bins reject_past = {OUT_REJECT_PAST};
      bins reject_order = {OUT_REJECT_ORDER};
    }
  endgroup

  cg_time_timed cov_timed = new();

  // ===========================================================================
  // Frame-phase moves
  // ===========================================================================

  covergroup cg_time_move @(posedge clk_core iff (rst_core_n && moved));
    cp_step: coverpoint step {bins single = {1'b0}; bins extra = {1'b1};}
  endgroup

  cg_time_move cov_move = new();

endmodule

bind nsk_time nsk_cov_time u_cov (
    .clk_core   (clk_core),
    .rst_core_n (rst_core_n),
    .push       (cfg.tq_push),
    .push_frame (cfg.tq_entry.fire_frame),
    .frame_count(ftime.frame_count),
    .reject     (stat.tq_reject),
    .late       (stat.tq_late),
    .fired      (stat.tq_fired),
    .moved      (move),
    .step       (step)
);
