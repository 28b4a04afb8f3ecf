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

  eq_step_e step;
  logic     parity_change;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      step          <= STEP_SAME;
      parity_change <= 1'b0;
    end else if (push) begin
      step          <= (push_depth > applied_depth) ? STEP_INCREASE :
                       (push_depth < applied_depth) ? STEP_DECREASE : STEP_SAME;
      parity_change <= push_parity != applied_parity;
    end
  end

  covergroup cg_tx_lane_eq @(posedge clk_core iff (rst_core_n && (done || cancel)));
    cp_step: coverpoint step {
      bins same     = {STEP_SAME};
      bins increase = {STEP_INCREASE};
      bins decrease = {STEP_DECREASE};
    }
    cp_end: coverpoint done {
      bins cancelled = {1'b0};
      bins applied   = {1'b1};
    }
    cp_parity: coverpoint parity_change {
      bins kept    = {1'b0};
      bins changed = {1'b1};
    }
    x_step_end: cross cp_step, cp_end;
    x_parity_end: cross cp_parity, cp_end;
  endgroup

  cg_tx_lane_eq cov_eq = new();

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
