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
    input logic                     pop,
    input logic                     head_overdue,
    input logic                     timed_late,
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
    OUT_OVERDUE      = 3'd3,
    OUT_REJECT_PAST  = 3'd4,
    OUT_REJECT_ORDER = 3'd5,
    OUT_REMOVED      = 3'd6
  } timed_outcome_e;

  // ===========================================================================
  // Outcome of each insert and each head
  // ===========================================================================

  // The status pulses are registered, so the insert and the head behind them
  // are held for one cycle. A head that is overdue when taken, and did not
  // wait for a position, reached the output after its frame (a reload, a
  // phase-move step or a late head ahead of it).
  logic           past_q;
  logic           overdue_q;
  timed_outcome_e outcome;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      past_q    <= 1'b0;
      overdue_q <= 1'b0;
    end else begin
      past_q    <= push && (push_frame <= frame_count);
      overdue_q <= pop && head_overdue && !timed_late;
    end
  end

  always_comb begin
    outcome = OUT_NONE;
    if (reject) begin
      outcome = past_q ? OUT_REJECT_PAST : OUT_REJECT_ORDER;
    end else if (fired && late) begin
      outcome = overdue_q ? OUT_OVERDUE : OUT_LATE;
    end else if (fired) begin
      outcome = OUT_ON_TIME;
    end else if (late) begin
      outcome = OUT_REMOVED;
    end
  end

  covergroup cg_time_timed @(posedge clk_core iff (rst_core_n && outcome != OUT_NONE));
    cp_outcome: coverpoint outcome {
      bins on_time = {OUT_ON_TIME};
      bins late = {OUT_LATE};
      bins overdue = {OUT_OVERDUE};
      bins reject_past = {OUT_REJECT_PAST};
      bins reject_order = {OUT_REJECT_ORDER};
      illegal_bins removed = {OUT_REMOVED};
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
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .push        (cfg.tq_push),
    .push_frame  (cfg.tq_entry.fire_frame),
    .frame_count (ftime.frame_count),
    .reject      (stat.tq_reject),
    .late        (stat.tq_late),
    .fired       (stat.tq_fired),
    .pop         (u_queue.pop),
    .head_overdue(u_queue.head_overdue),
    .timed_late  (ftime.timed_late),
    .moved       (move),
    .step        (step)
);
