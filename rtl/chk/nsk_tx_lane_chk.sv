// =============================================================================
// nsk_tx_lane_chk.sv : transmit lane assertions
// =============================================================================

module nsk_tx_lane_chk
  import nsk_pkg::*;
(
  input logic                  clk_core,
  input logic                  rst_core_n,
  input logic                  assemble,
  input logic                  slot_valid,
  input logic                  load0,
  input logic [  HEADER_W-1:0] tx_header,
  input logic                  pend,
  input logic                  in_flight,
  input logic                  drop_window,
  input logic                  eq_done,
  input logic                  eq_cancel,
  input logic                  take_switch,
  input logic                  take_gap,
  input logic [EQ_DEPTH_W-1:0] use_depth,
  input logic [           1:0] source
);

  localparam logic [1:0] SRC_RAM = 2'd2;

  // ===========================================================================
  // Frame grid
  // ===========================================================================

  a_slot_in_phase0 :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) slot_valid |-> assemble);

  a_header_on_word0 :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    load0 |=> tx_header == FRAME_HEADER);

  // Depth zero never touches the buffer
  a_bypass_at_zero :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    assemble && use_depth == '0 |-> source != SRC_RAM);

  // ===========================================================================
  // Scheduled update
  // ===========================================================================

  a_one_update :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !(pend && in_flight));

  a_window_pending :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) drop_window |-> pend);

  a_done_or_cancel :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !(eq_done && eq_cancel));

  a_switch_not_gap :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !(take_switch && take_gap));

  a_done_after_switch :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    take_switch && assemble |-> ##[2:4] eq_done);

endmodule

bind nsk_tx_lane nsk_tx_lane_chk u_chk (
  .clk_core   (clk_core),
  .rst_core_n (rst_core_n),
  .assemble   (assemble),
  .slot_valid (tx.valid),
  .load0      (load0),
  .tx_header  (tx_word[WORD_W-1-:HEADER_W]),
  .pend       (pend),
  .in_flight  (in_flight),
  .drop_window(tx.drop_window),
  .eq_done    (tx.eq_done),
  .eq_cancel  (tx.eq_cancel),
  .take_switch(take_switch),
  .take_gap   (take_gap),
  .use_depth  (use_depth),
  .source     (source)
);
