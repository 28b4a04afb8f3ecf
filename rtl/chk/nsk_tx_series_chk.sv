// =============================================================================
// nsk_tx_series_chk.sv : equalization series assertions
// =============================================================================

module nsk_tx_series_chk
  import nsk_pkg::*;
(
    input logic       clk_core,
    input logic       rst_core_n,
    input logic       assemble,
    input logic       reload,
    input logic       request,
    input logic       refused,
    input logic       cancel,
    input logic       series_on,
    input logic       pending,
    input logic       waiting,
    input logic       step_take,
    input logic       start_now,
    input logic       take_switch,
    input logic       take_gap,
    input logic       slot_step,
    input logic       flight_valid,
    input step_slot_e use_step
);

  localparam int WAIT_W = 8;

  a_refused_cancels :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) refused |=> cancel);

  a_reload_cancels :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    reload && !request && (series_on || pending) |=> cancel);

  a_switch_not_gap :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !(take_switch && take_gap));

  // One step in flight at a time, since SPACING exceeds the deepest buffer
  a_one_in_flight :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    step_take && flight_valid |-> slot_step);

  a_no_step_without_series :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    step_take |-> series_on || start_now);

  a_slot_in_phase0 :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    use_step != STEP_NONE |-> assemble);

  // A downward carry waits for at most 64 frames after its own
  logic [WAIT_W-1:0] waited;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n || !waiting) begin
      waited <= '0;
    end else if (assemble && waited != '1) begin
      waited <= waited + 1'b1;
    end
  end

  a_carry_wait_bound :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) waited <= WAIT_W'(EQ_CARRY_WAIT + 1));

endmodule

bind nsk_tx_series nsk_tx_series_chk u_chk (
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .assemble    (assemble),
    .reload      (reload),
    .request     (request.valid),
    .refused     (refused),
    .cancel      (cancel),
    .series_on   (series.on),
    .pending     (pending.valid || switch_q.valid),
    .waiting     (series.waiting),
    .step_take   (step_take),
    .start_now   (start_now),
    .take_switch (take_switch),
    .take_gap    (take_gap),
    .slot_step   (slot_step),
    .flight_valid(flight.valid),
    .use_step    (use_step)
);
