// =============================================================================
// nsk_sc_merge_rx.sv : reply receive protocol and credits of one port
// =============================================================================

module nsk_sc_merge_rx
  import nsk_pkg::*;
#(
    parameter int REPLY_WINDOW = nsk_pkg::LARGE_REPLY_WINDOW,
    parameter int OCC_W        = $clog2(REPLY_WINDOW) + 1
) (
    input  logic                      clk_core,
    input  logic                      rst_core_n,
    input  up_frame_t                 frame,
    input  logic                      eof,
    input  logic                      crc_ok,
    input  logic                      lost,
    input  logic                      reset_start,
    input  logic                      stage_pop,
    output logic                      push,
    output sc_staged_t                push_entry,
    output logic       [   OCC_W-1:0] stage_occ,
    output logic                      stage_overflow,
    output logic                      loss_found,
    output logic                      fail_wait,
    output logic                      reply_lost,
    output logic       [CREDIT_W-1:0] lost_count,
    output logic                      ack_taken,
    output logic                      resetting,
    output logic                      reset_id,
    output logic       [CREDIT_W-1:0] credit_count,
    output logic                      upset,
    output logic                      upset_fatal
);

  // ===========================================================================
  // Frame decode
  // ===========================================================================

  logic                      head_held;
  sc_staged_t                head_reply;
  logic       [   SEQ_W-1:0] expect_seq;
  logic       [CREDIT_W-1:0] granted;
  logic       [CREDIT_W-1:0] base;
  logic                      twice;
  logic                      resetting_next;
  logic                      reset_id_next;
  logic                      twice_next;
  logic                      fail_wait_next;
  logic                      waiting;
  logic       [   OCC_W-1:0] untaken;
  logic       [   OCC_W-1:0] wait_count;
  logic       [   OCC_W-1:0] wait_count_next;
  logic                      wait_done;

  logic                      frame_ok;
  logic                      is_head;
  logic                      is_body;
  logic                      is_ack;
  logic                      body_ok;
  logic                      head_drop;
  logic                      head_cut;
  logic       [   SEQ_W-1:0] head_seq;
  logic       [   SEQ_W-1:0] gap;
  logic       [CREDIT_W-1:0] granted_add;
  logic       [   OCC_W-1:0] occ_next;

  logic                      unused_fields;
  assign unused_fields = ^{frame.throttled, frame.fill, frame.fill_dom, frame.almost_full,
                           frame.error};

  assign frame_ok = eof && crc_ok;
  assign is_head = frame_ok && frame.kind == UP_KIND_REPLY_HEAD;
  assign is_body = frame_ok && frame.kind[UP_KIND_BODY_BIT];
  assign is_ack = frame_ok && frame.kind == UP_KIND_CREDIT_ACK;
  assign head_seq = frame.payload[15:11];

  // A new cause in the cycle of the ack keeps the reset open for a retry
  assign ack_taken = is_ack && resetting && frame.payload[21] == reset_id && !reset_start;

  // The body must come in the frame right after its head, so a head is never
  // paired with the body of a later reply
  assign body_ok = is_body && head_held && !lost;
  assign head_drop = head_held && ((eof && !body_ok) || lost);

  // A head that ends in the cycle of a link loss is never held, so it is
  // discarded at once and its credit returned like any discarded head
  assign head_cut = is_head && lost;
  assign gap = head_seq - expect_seq;
  assign stage_overflow = body_ok && stage_occ == OCC_W'(REPLY_WINDOW);
  assign push = body_ok && !stage_overflow;

  always_comb begin
    push_entry      = head_reply;
    push_entry.data = {head_reply.data[31:24], frame.kind[1:0], frame.payload};
  end

  // A reply lost to CRC shows as a sequence gap or a head without a body. A
  // far end that overruns the window is treated the same way.
  assign loss_found = !resetting && ((is_head && gap != '0) || head_drop || head_cut
                                     || stage_overflow);

  // The port fails only after the replies staged ahead of the loss have been
  // taken by the select stage, so they are delivered however fast the staging
  // drains. A take in the loss cycle is not counted.
  assign untaken = stage_occ - OCC_W'(stage_pop);
  assign wait_done = waiting && wait_count == '0;
  assign reply_lost = wait_done || (loss_found && !waiting && untaken == '0);
  assign fail_wait = waiting || (loss_found && untaken != '0);
  assign occ_next = stage_occ + OCC_W'(push) - OCC_W'(stage_pop);

  // Replies counted lost in this cycle
  always_comb begin
    lost_count = CREDIT_W'(stage_overflow) + CREDIT_W'(head_drop) + CREDIT_W'(head_cut);
    if (is_head) begin
      lost_count = lost_count + CREDIT_W'(gap);
    end
  end

  assign granted_add = CREDIT_W'(stage_pop) + lost_count;

  // ===========================================================================
  // Grant count and credit reset
  // ===========================================================================

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      stage_occ  <= '0;
      head_held  <= 1'b0;
      head_reply <= '0;
      expect_seq <= '0;
      granted    <= '0;
      base       <= '0;
    end else begin

      // Head held for one frame
      if (lost || ack_taken) begin
        head_held <= 1'b0;
      end else if (is_head) begin
        head_held         <= 1'b1;
        head_reply.tag    <= frame.payload[21:18];
        head_reply.gen    <= frame.payload[17:16];
        head_reply.status <= sc_status_e'(frame.payload[10:8]);
        head_reply.data   <= {frame.payload[7:0], 24'd0};
      end else if (eof) begin
        head_held <= 1'b0;
      end

      stage_occ <= occ_next;

      // Counts
      if (ack_taken && twice) begin
        base <= base + CREDIT_W'(REPLY_WINDOW) - CREDIT_W'(occ_next);
      end else if (ack_taken) begin
        expect_seq <= '0;
        granted    <= base + CREDIT_W'(REPLY_WINDOW) - CREDIT_W'(occ_next);
      end else if (!resetting) begin
        granted <= granted + granted_add;
        if (is_head) begin
          expect_seq <= head_seq + 1'b1;
        end
      end
      if (reset_start && !resetting) begin
        base <= granted + granted_add;
      end
    end
  end

  // ===========================================================================
  // Credit reset and failure wait, triplicated
  // ===========================================================================

  // Other failures of the port wait with it, so only the failure itself
  // starts a credit reset while the wait runs
  always_comb begin
    fail_wait_next  = waiting;
    wait_count_next = wait_count;
    if (wait_done || reset_start) begin
      fail_wait_next = 1'b0;
    end else if (waiting) begin
      wait_count_next = wait_count - OCC_W'(stage_pop);
    end else if (loss_found && untaken != '0) begin
      fail_wait_next  = 1'b1;
      wait_count_next = untaken;
    end
  end

  // The first reset after a core reset runs twice, with identifiers 0 and 1,
  // because the far end may still hold either from before
  always_comb begin
    resetting_next = resetting;
    reset_id_next  = reset_id;
    twice_next     = twice;
    if (ack_taken && twice) begin
      twice_next    = 1'b0;
      reset_id_next = !reset_id;
    end else if (ack_taken) begin
      resetting_next = 1'b0;
    end
    if (reset_start && !resetting) begin
      resetting_next = 1'b1;
      reset_id_next  = !reset_id;
    end
  end

  nsk_tmr_reg #(
      .WIDTH      (OCC_W + 4),
      .RESET_VALUE({{(OCC_W + 1) {1'b0}}, 3'b011})
  ) u_reset_state (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .load         (1'b1),
      .d            ({wait_count_next, fail_wait_next, resetting_next, reset_id_next, twice_next}),
      .q            ({wait_count, waiting, resetting, reset_id, twice}),
      .mismatch     (upset),
      .uncorrectable(upset_fatal)
  );

  assign credit_count = resetting ? base : granted;

endmodule
