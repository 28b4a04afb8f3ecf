// =============================================================================
// nsk_tx_lane_chk.sv : transmit lane assertions
// =============================================================================

module nsk_tx_lane_chk
  import nsk_pkg::*;
#(
  parameter bit UPLINK = 1'b0
) (
  input logic                    clk_core,
  input logic                    rst_core_n,
  input logic                    assemble,
  input logic                    slot_valid,
  input logic                    load0,
  input logic [    HEADER_W-1:0] tx_header,
  input logic [    CREDIT_W-1:0] tx_credit,
  input logic [    CREDIT_W-1:0] credit,
  input logic                    sel,
  input logic                    reload,
  input logic                    pend,
  input logic                    pend_dec,
  input logic [  EQ_DEPTH_W-1:0] pend_drop,
  input logic [LANE_COUNT_W-1:0] slot_count,
  input logic                    fine_down,
  input logic                    push_take,
  input logic                    cancel_now,
  input logic                    in_flight,
  input logic                    drop_window,
  input logic                    eq_done,
  input logic                    eq_cancel,
  input logic                    take_switch,
  input logic                    take_gap,
  input logic [  EQ_DEPTH_W-1:0] use_depth,
  input logic [             1:0] source
);

  localparam logic [1:0] SRC_RAM = 2'd2;
  localparam int HELD_W = 8;

  // ===========================================================================
  // Frame grid
  // ===========================================================================

  a_slot_in_phase0 :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) slot_valid |-> assemble);

  a_header_on_word0 :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    load0 |=> tx_header == FRAME_HEADER);

  // Grant count of the cycle in which word 0 leaves, not of its assembly
  if (!UPLINK) begin : g_credit
    a_credit_on_leave :
    assert property (@(posedge clk_core) disable iff (!rst_core_n)
      load0 |=> tx_credit == $past(credit));
  end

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

  // ===========================================================================
  // Quiet frames and reloads
  // ===========================================================================

  logic [      HELD_W-1:0] held;
  logic [      HELD_W-1:0] quiet_frames;
  logic [LANE_COUNT_W-1:0] last_count;
  logic                    count_moved;

  // Selector frames held since the update was taken
  always_ff @(posedge clk_core) begin
    if (!rst_core_n || push_take) begin
      held <= '0;
    end else if (sel && drop_window && held != '1) begin
      held <= held + 1'b1;
    end
  end

  assign quiet_frames = HELD_W'(EQ_QUIET_FRAMES) + (pend_dec ? HELD_W'(pend_drop) : '0);

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      last_count <= '0;
    end else if (assemble) begin
      last_count <= slot_valid ? slot_count : last_count + 1'b1;
    end
  end

  assign count_moved = assemble && slot_valid && (slot_count != last_count + 1'b1);

  a_quiet_frames_held :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    assemble && take_switch && fine_down |-> held >= quiet_frames);

  a_reload_on_slot :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) reload |-> assemble);

  a_reload_cancels :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) reload && pend |=> eq_cancel);

  // A slot count that does not follow on comes with the reload event
  a_count_moved_reload :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) count_moved && pend |-> reload);

  // Frames are held only for a decrease or a lower fine code, and the hold
  // ends with the update, cancelled or replaced
  a_hold_follows_pending :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    drop_window |-> pend_dec || fine_down);

  a_hold_ends_on_cancel :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    assemble && cancel_now && !push_take |=> !pend && !drop_window);

endmodule

bind nsk_tx_lane nsk_tx_lane_chk #(
  .UPLINK(UPLINK)
) u_chk (
  .clk_core   (clk_core),
  .rst_core_n (rst_core_n),
  .assemble   (assemble),
  .slot_valid (tx.valid),
  .load0      (load0),
  .tx_header  (tx_word[WORD_W-1-:HEADER_W]),
  .tx_credit  (tx_word[DN_CREDIT_MSB-WORD_W-:CREDIT_W] ^
               WHITEN_PATTERN[DN_CREDIT_MSB-CRC_W-:CREDIT_W]),
  .credit     (tx.credit),
  .sel        (ftime.sel),
  .reload     (ftime.reload),
  .pend       (pend),
  .pend_dec   (pend_dec),
  .pend_drop  (pend_drop),
  .slot_count (tx.frame_count),
  .fine_down  (fine_down),
  .push_take  (push_take),
  .cancel_now (cancel_now),
  .in_flight  (in_flight),
  .drop_window(tx.drop_window),
  .eq_done    (tx.eq_done),
  .eq_cancel  (tx.eq_cancel),
  .take_switch(take_switch),
  .take_gap   (take_gap),
  .use_depth  (use_depth),
  .source     (source)
);
