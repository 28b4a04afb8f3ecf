// =============================================================================
// nsk_sc_far_end.sv : far end of one port on reply credits
// =============================================================================

module nsk_sc_far_end
  import nsk_pkg::*;
#(
    parameter int REPLY_WINDOW = 2,
    parameter bit KEPT         = 1'b0,
    parameter int COUNT_W      = $clog2(REPLY_WINDOW + 1) + 1
) (
    input  logic                     clk_core,
    input  logic                     rst_core_n,
    // State kept over a core reset of the hub, used with KEPT set
    input  logic      [CREDIT_W-1:0] kept_sent,
    input  logic      [CREDIT_W-1:0] kept_grant,
    input  logic                     kept_id,
    // Choices of the far end
    input  logic                     start,
    input  logic                     send_head,
    input  logic                     send_ack,
    // Downstream link, one frame in flight
    input  logic                     dn_send,
    input  logic                     dn_send_reset,
    input  logic                     dn_arrive,
    input  logic      [CREDIT_W-1:0] credit_count,
    input  logic                     resetting,
    input  logic                     reset_id,
    // Upstream frame of this cycle
    input  logic                     eof,
    output up_frame_t                frame,
    output logic                     head_now,
    output logic                     body_now,
    output logic                     ack_now,
    // State read by the invariants
    output logic                     fresh,
    output logic      [CREDIT_W-1:0] sent,
    output logic      [CREDIT_W-1:0] grant,
    output logic      [ COUNT_W-1:0] pending,
    output logic      [ COUNT_W-1:0] old_left,
    output logic      [   SEQ_W-1:0] seq,
    output logic                     body_next,
    output logic                     ack_owed,
    output logic                     ack_id,
    output logic                     last_id,
    output logic                     chan_valid,
    output logic                     chan_reset,
    output logic                     chan_id,
    output logic      [CREDIT_W-1:0] chan_credit
);

  // ===========================================================================
  // Credit rule
  // ===========================================================================

  logic [CREDIT_W-1:0] credit_left;
  logic                start_now;

  assign credit_left = grant - sent;
  assign start_now = start && !fresh && credit_left != '0 && 32'(credit_left) <= REPLY_WINDOW;

  // ===========================================================================
  // Frame of this cycle
  // ===========================================================================

  // A body goes in the frame right after its head. The ack waits for every
  // reply started before the reset it answers.
  assign body_now = eof && body_next;
  assign head_now = eof && !body_next && pending != '0 && send_head;
  assign ack_now = eof && !body_next && !head_now && ack_owed && old_left == '0 && send_ack;

  always_comb begin
    frame = '0;
    if (body_now) begin
      frame.kind = UP_KIND_REPLY_BODY0;
    end else if (head_now) begin
      frame.kind           = UP_KIND_REPLY_HEAD;
      frame.payload[15:11] = seq;
    end else if (ack_now) begin
      frame.kind        = UP_KIND_CREDIT_ACK;
      frame.payload[21] = ack_id;
    end
  end

  // ===========================================================================
  // Replies started and sent
  // ===========================================================================

  logic [COUNT_W-1:0] pending_next;
  logic [COUNT_W-1:0] old_left_next;
  logic [  SEQ_W-1:0] seq_next;
  logic               take_reset;
  logic               new_reset;

  assign take_reset = dn_arrive && chan_valid && chan_reset;
  assign new_reset  = take_reset && (fresh || chan_id != last_id);

  // Replies started before a reset keep their numbers, the numbering
  // restarts at 0 behind them
  always_comb begin
    pending_next  = pending + COUNT_W'(start_now) - COUNT_W'(head_now);
    old_left_next = old_left;
    seq_next      = seq;
    if (head_now) begin
      seq_next = seq + 1'b1;
      if (old_left != '0) begin
        old_left_next = old_left - 1'b1;
        if (old_left == COUNT_W'(1)) seq_next = '0;
      end
    end
    if (new_reset) begin
      old_left_next = pending_next;
      if (pending_next == '0) seq_next = '0;
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      fresh     <= !KEPT;
      sent      <= KEPT ? kept_sent : '0;
      grant     <= KEPT ? kept_grant : '0;
      pending   <= '0;
      old_left  <= '0;
      seq       <= '0;
      body_next <= 1'b0;
      ack_owed  <= 1'b0;
      ack_id    <= 1'b0;
      last_id   <= KEPT && kept_id;
    end else begin
      pending   <= pending_next;
      old_left  <= old_left_next;
      seq       <= seq_next;
      body_next <= head_now || (body_next && !eof);
      if (start_now) sent <= sent + 1'b1;
      if (ack_now) ack_owed <= 1'b0;

      // Frame from the hub: every frame carries the grant count
      if (dn_arrive && chan_valid) grant <= chan_credit;
      if (new_reset) begin
        fresh   <= 1'b0;
        sent    <= chan_credit;
        last_id <= chan_id;
      end
      if (take_reset) begin
        ack_owed <= 1'b1;
        ack_id   <= chan_id;
      end
    end
  end

  // ===========================================================================
  // Downstream link
  // ===========================================================================

  // A frame sent while another is in flight replaces it, as a frame lost to
  // CRC would
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      chan_valid  <= 1'b0;
      chan_reset  <= 1'b0;
      chan_id     <= 1'b0;
      chan_credit <= '0;
    end else if (dn_send) begin
      chan_valid  <= 1'b1;
      chan_reset  <= dn_send_reset && resetting;
      chan_id     <= reset_id;
      chan_credit <= credit_count;
    end else if (dn_arrive) begin
      chan_valid <= 1'b0;
    end
  end

endmodule
