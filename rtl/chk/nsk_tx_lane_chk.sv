// =============================================================================
// nsk_tx_lane_chk.sv : transmit lane assertions
// =============================================================================

module nsk_tx_lane_chk
  import nsk_pkg::*;
#(
    parameter bit UPLINK = 1'b0
) (
    input logic                         clk_core,
    input logic                         rst_core_n,
    input logic                         assemble,
    input logic                         slot_valid,
    input logic                         load0,
    input logic        [  HEADER_W-1:0] tx_header,
    input logic        [  CREDIT_W-1:0] tx_credit,
    input logic        [  CREDIT_W-1:0] credit,
    input logic                         reload,
    input logic                         take,
    input logic signed [           3:0] codes,
    input logic        [    FINE_W-1:0] fine,
    input logic                         busy,
    input logic                         drop_window,
    input logic                         eq_done,
    input logic        [EQ_DEPTH_W-1:0] use_depth,
    input logic        [           1:0] source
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
    assert property (@(posedge clk_core) disable iff (!rst_core_n) load0 |=> tx_credit == $past(
        credit
    ));
  end

  // Depth zero never touches the buffer
  a_bypass_at_zero :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    assemble && use_depth == '0 |-> source != SRC_RAM);

  // ===========================================================================
  // Steps
  // ===========================================================================

  // A step moves the code by its size alone, a carry included
  a_step_size :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    take |-> codes != 0 && codes <= 3 && codes >= -3);

  a_step_code :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) take |-> fine == $past(
      fine
  ) + FINE_W'(codes));

  a_code_only_at_step :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !take |-> fine == $past(fine));

  a_hold_while_busy :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) drop_window |-> busy);

  a_done_with_update :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) eq_done |-> $past(
      busy
  ) || $past(
      busy, 2
  ) || $past(
      busy, 3
  ));

  a_reload_on_slot :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) reload |-> assemble);

endmodule

bind nsk_tx_lane nsk_tx_lane_chk #(
    .UPLINK(UPLINK)
) u_chk (
    .clk_core(clk_core),
    .rst_core_n(rst_core_n),
    .assemble(assemble),
    .slot_valid(tx.valid),
    .load0(load0),
    .tx_header(tx_word[WORD_W-1-:HEADER_W]),
    .tx_credit  (tx_word[DN_CREDIT_MSB-WORD_W-:CREDIT_W] ^
               WHITEN_PATTERN[DN_CREDIT_MSB-CRC_W-:CREDIT_W]),
    .credit(tx.credit),
    .reload(ftime.reload),
    .take(step.take),
    .codes(step.codes),
    .fine(tx_fine),
    .busy(step.busy),
    .drop_window(tx.drop_window),
    .eq_done(tx.eq_done),
    .use_depth(use_depth),
    .source(source)
);
