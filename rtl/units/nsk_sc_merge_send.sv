// =============================================================================
// nsk_sc_merge_send.sv : upstream reply sender and parent credits
// =============================================================================

module nsk_sc_merge_send
  import nsk_pkg::*;
#(
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter int DOM_W       = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1
) (
    input  logic                      clk_core,
    input  logic                      rst_core_n,
    input  logic                      up_eof,
    input  logic                      up_crc_ok,
    input  dn_frame_t                 up_dn,
    input  logic                      orphans_held,
    input  logic                      nxt_valid,
    input  logic       [   DOM_W-1:0] nxt_dom,
    input  logic       [        31:0] nxt_word0,
    input  logic       [        31:0] nxt_word1,
    output logic                      nxt_take,
    output logic                      parent_reset,
    output logic                      up_valid,
    output up_shared_t                up_frame,
    input  logic                      up_taken,
    output logic                      head_taken,
    output logic                      body_offer,
    output logic                      ack_offer,
    output logic       [   DOM_W-1:0] cur_dom,
    output logic       [CREDIT_W-1:0] up_sent,
    output logic       [CREDIT_W-1:0] up_seen
);

  localparam int UP_WINDOW = 32;

  // The forwarder may raise orphans_held up to three cycles after
  // parent_reset, so the ack does not look at it before then
  localparam int ACK_SETTLE = 4;

  typedef enum logic [1:0] {
    SEND_IDLE = 2'd0,
    SEND_HEAD = 2'd1,
    SEND_BODY = 2'd2
  } send_state_e;

  send_state_e                send_state;
  logic        [        31:0] cur_word0;
  logic        [        31:0] cur_word1;
  logic        [   SEQ_W-1:0] up_seq;
  logic                       up_last_id;
  logic                       up_fresh;  // no reset from the parent since the core reset
  logic                       ack_due;
  logic                       ack_id;
  logic        [         2:0] ack_settle;

  logic                       up_frame_ok;
  logic                       up_reset_frame;
  logic                       new_reset;
  logic        [CREDIT_W-1:0] up_credit;
  logic                       credit_ok;
  logic                       head_offer;
  logic                       body_taken;
  logic                       ack_taken;

  // ===========================================================================
  // Offers
  // ===========================================================================

  assign up_frame_ok    = up_eof && up_crc_ok;
  assign up_reset_frame = up_frame_ok && up_dn.kind == DN_KIND_CREDIT_RESET;
  assign new_reset      = up_reset_frame && (up_dn.payload[34] != up_last_id || up_fresh);
  assign up_credit      = up_seen - up_sent;
  assign credit_ok      = up_credit != '0 && up_credit <= CREDIT_W'(UP_WINDOW);
  assign body_offer     = send_state == SEND_BODY;
  assign ack_offer      = ack_due && !body_offer && !orphans_held && ack_settle == '0;
  assign head_offer     = send_state == SEND_HEAD && !ack_due && credit_ok;

  always_comb begin
    up_valid         = body_offer || ack_offer || head_offer;
    up_frame.kind    = UP_KIND_IDLE;
    up_frame.payload = '0;
    if (body_offer) begin
      up_frame.kind    = up_kind_e'({1'b1, cur_word0[23:22]});
      up_frame.payload = cur_word0[21:0];
    end else if (ack_offer) begin
      up_frame.kind    = UP_KIND_CREDIT_ACK;
      up_frame.payload = {ack_id, 21'd0};
    end else if (head_offer) begin
      up_frame.kind = UP_KIND_REPLY_HEAD;
      up_frame.payload = {
        cur_word1[31:28], cur_word1[27:26], up_seq, cur_word1[24:22], cur_word0[31:24]
      };
    end
  end

  assign body_taken = up_taken && body_offer;
  assign ack_taken  = up_taken && ack_offer;
  assign head_taken = up_taken && head_offer;

  // ===========================================================================
  // Sender state
  // ===========================================================================

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      send_state   <= SEND_IDLE;
      cur_dom      <= '0;
      cur_word0    <= '0;
      cur_word1    <= '0;
      up_sent      <= '0;
      up_seen      <= '0;
      up_seq       <= '0;
      up_last_id   <= 1'b0;
      up_fresh     <= 1'b1;
      ack_due      <= 1'b0;
      ack_id       <= 1'b0;
      ack_settle   <= '0;
      parent_reset <= 1'b0;
    end else begin
      parent_reset <= 1'b0;

      // Count and reset from the parent
      if (up_frame_ok) begin
        up_seen <= up_dn.credit;
      end
      if (up_reset_frame) begin
        ack_due <= 1'b1;
        ack_id  <= up_dn.payload[34];
        if (new_reset) begin
          up_fresh     <= 1'b0;
          up_last_id   <= up_dn.payload[34];
          up_sent      <= up_dn.credit;
          up_seq       <= '0;
          parent_reset <= 1'b1;
          ack_settle   <= 3'(ACK_SETTLE);
        end
      end else if (ack_taken) begin
        ack_due <= 1'b0;
      end
      if (ack_settle != '0 && !new_reset) begin
        ack_settle <= ack_settle - 1'b1;
      end

      // Reply frames
      if (head_taken) begin
        send_state <= SEND_BODY;
        if (!new_reset) begin
          up_sent <= up_sent + 1'b1;
          up_seq  <= up_seq + 1'b1;
        end
      end else if (body_taken) begin
        send_state <= SEND_IDLE;
        if (nxt_valid && !parent_reset) begin
          send_state <= SEND_HEAD;
          cur_dom    <= nxt_dom;
          cur_word0  <= nxt_word0;
          cur_word1  <= nxt_word1;
        end
      end else if (parent_reset && send_state == SEND_HEAD) begin
        send_state <= SEND_IDLE;
      end else if (send_state == SEND_IDLE && nxt_valid && !parent_reset) begin
        send_state <= SEND_HEAD;
        cur_dom    <= nxt_dom;
        cur_word0  <= nxt_word0;
        cur_word1  <= nxt_word1;
      end
    end
  end

  assign nxt_take = (send_state == SEND_IDLE || body_taken) && nxt_valid && !parent_reset;

  logic unused;
  assign unused = ^{cur_word1[25], cur_word1[21:0], up_dn.fc, up_dn.payload[33:0]};

endmodule
