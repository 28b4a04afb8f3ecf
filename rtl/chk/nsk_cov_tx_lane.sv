// =============================================================================
// nsk_cov_tx_lane.sv : equalization update cover points
// =============================================================================

module nsk_cov_tx_lane
  import nsk_pkg::*;
(
    input logic                  clk_core,
    input logic                  rst_core_n,
    input logic                  push,
    input logic [EQ_DEPTH_W-1:0] push_depth,
    input logic                  push_parity,
    input logic [EQ_DEPTH_W-1:0] applied_depth,
    input logic                  applied_parity,
    input logic                  done,
    input logic                  cancel
);

  // Import std explicitly. A covergroup parsed ahead of the testbench
  // otherwise hides std::mailbox from it in this Verilator release (5.052).
  import std::*;

  typedef enum logic [1:0] {
    STEP_SAME     = 2'd0,
    STEP_INCREASE = 2'd1,
    STEP_DECREASE = 2'd2
  } eq_step_e;

  // ===========================================================================
  // Kind of the update in flight
  // ===========================================================================

  // The kind compares exit cycles (2 x depth + parity). A replaced update
  // ends without a cancel pulse, so a cancel or done always belongs to the
  // latest push, also when it comes in the cycle of that push.
  eq_step_e                  step;
  eq_step_e                  step_now;
  eq_step_e                  step_sampled;
  logic                      parity_change;
  logic                      parity_now;
  logic                      parity_sampled;
  logic     [EQ_DEPTH_W+1:0] push_delay;
  logic     [EQ_DEPTH_W+1:0] applied_delay;

  assign push_delay = {1'b0, push_depth, push_parity};
  assign applied_delay = {1'b0, applied_depth, applied_parity};
  assign step_now      = (push_delay > applied_delay) ? STEP_INCREASE :
                         (push_delay < applied_delay) ? STEP_DECREASE : STEP_SAME;
  assign parity_now = push_parity != applied_parity;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      step          <= STEP_SAME;
      parity_change <= 1'b0;
    end else if (push) begin
      step          <= step_now;
      parity_change <= parity_now;
    end
  end

  assign step_sampled   = push ? step_now : step;
  assign parity_sampled = push ? parity_now : parity_change;

  // Values are passed to sample(). In this Verilator release a covergroup of
  // a module with several instances reads the signals of the last instance
  // only, whether sampled on its own event or called.
  covergroup cg_tx_lane_eq with function sample (
      eq_step_e sampled_step, logic sampled_done, logic sampled_parity
  );
    cp_step: coverpoint sampled_step {
      bins same = {STEP_SAME}; bins increase = {STEP_INCREASE}; bins decrease = {STEP_DECREASE};
    }
    cp_end: coverpoint sampled_done {bins cancelled = {1'b0}; bins applied = {1'b1};}
    cp_parity: coverpoint sampled_parity {bins kept = {1'b0}; bins changed = {1'b1};}
    x_step_end: cross cp_step, cp_end;
    x_parity_end: cross cp_parity, cp_end;
  endgroup

  cg_tx_lane_eq cov_eq = new();

  always_ff @(posedge clk_core) begin
    if (rst_core_n && (done || cancel)) cov_eq.sample(step_sampled, done, parity_sampled);
  end

endmodule

bind nsk_tx_lane nsk_cov_tx_lane u_cov (
    .clk_core      (clk_core),
    .rst_core_n    (rst_core_n),
    .push          (tx.eq_push),
    .push_depth    (tx.eq_depth),
    .push_parity   (tx.eq_parity),
    .applied_depth (tx.applied_depth),
    .applied_parity(tx.applied_parity),
    .done          (tx.eq_done),
    .cancel        (tx.eq_cancel)
);
