// =============================================================================
// nsk_sc_merge_rx.sv : reply staging and credits of one port
// =============================================================================

module nsk_sc_merge_rx
  import nsk_pkg::*;
#(
    parameter int REPLY_WINDOW = nsk_pkg::LARGE_REPLY_WINDOW,
    parameter int STAGE_W      = $clog2(REPLY_WINDOW),
    parameter int OCC_W        = STAGE_W + 1
) (
    input  logic                       clk_core,
    input  logic                       rst_core_n,
    input  up_frame_t                  frame,
    input  logic                       eof,
    input  logic                       crc_ok,
    input  logic                       lost,
    input  logic                       reset_start,
    input  logic                       stage_pop,
    output logic       [    TAG_W-1:0] head_tag,
    output logic       [    GEN_W-1:0] head_gen,
    output sc_status_e                 head_status,
    output logic       [SC_DATA_W-1:0] head_data,
    output logic       [    OCC_W-1:0] stage_occ,
    output logic                       stage_overflow,
    output logic                       reply_lost,
    output logic                       resetting,
    output logic                       reset_id,
    output logic       [ CREDIT_W-1:0] credit_count,
    output logic                       upset,
    output logic                       upset_fatal
);

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [GEN_W-1:0]     gen;
    sc_status_e           status;
    logic [SC_DATA_W-1:0] data;
  } staged_t;

  // ===========================================================================
  // Frame decode
  // ===========================================================================

  staged_t                stage_mem      [REPLY_WINDOW];
  logic    [ STAGE_W-1:0] stage_rd;
  logic    [ STAGE_W-1:0] stage_wr;
  logic                   head_held;
  staged_t                head_reply;
  logic    [   SEQ_W-1:0] expect_seq;
  logic    [CREDIT_W-1:0] freed;
  logic    [CREDIT_W-1:0] base;
  logic                   twice;
  logic                   resetting_next;
  logic                   reset_id_next;
  logic                   twice_next;

  logic                   frame_ok;
  logic                   is_head;
  logic                   is_body;
  logic                   is_ack;
  logic                   push;
  logic                   head_drop;
  logic                   ack_match;
  logic    [   SEQ_W-1:0] gap;
  logic    [CREDIT_W-1:0] freed_add;
  logic    [   OCC_W-1:0] occ_next;

  logic                   unused_fields;
  assign unused_fields = ^{frame.throttled, frame.fill, frame.fill_dom, frame.almost_full,
                           frame.error};

  assign frame_ok = eof && crc_ok;
  assign is_head = frame_ok && frame.kind == UP_KIND_REPLY_HEAD;
  assign is_body = frame_ok && frame.kind == UP_KIND_REPLY_BODY;
  assign is_ack = frame_ok && frame.kind == UP_KIND_CREDIT_ACK;

  // A new cause in the cycle of the ack keeps the reset open for a retry
  assign ack_match = is_ack && resetting && frame.payload[21] == reset_id && !reset_start;

  // The body must come in the frame right after its head, so a head is never
  // paired with the body of a later reply
  assign push = is_body && head_held && !lost;
  assign head_drop = head_held && ((eof && !push) || lost);
  assign gap = frame.payload[15:13] - expect_seq;
  assign stage_overflow = push && stage_occ == OCC_W'(REPLY_WINDOW);

  // A reply lost to CRC shows as a sequence gap or a head without a body. A
  // far end that overruns the window is treated the same way.
  assign reply_lost = !resetting && ((is_head && gap != '0) || head_drop || stage_overflow);
  assign occ_next = stage_occ + OCC_W'(push && !stage_overflow) - OCC_W'(stage_pop);

  // Entries freed in this cycle, written or discarded, lost to CRC, or a head
  // whose body never came
  always_comb begin
    freed_add = CREDIT_W'(stage_pop) + CREDIT_W'(stage_overflow) + CREDIT_W'(head_drop);
    if (is_head) begin
      freed_add = freed_add + CREDIT_W'(gap);
    end
  end

  // ===========================================================================
  // Staging, credit count and credit reset
  // ===========================================================================

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      stage_rd   <= '0;
      stage_wr   <= '0;
      stage_occ  <= '0;
      head_held  <= 1'b0;
      head_reply <= '0;
      expect_seq <= '0;
      freed      <= '0;
      base       <= '0;
    end else begin

      // Head held until its body
      if (lost || ack_match) begin
        head_held <= 1'b0;
      end else if (is_head) begin
        head_held         <= 1'b1;
        head_reply.tag    <= frame.payload[21:18];
        head_reply.gen    <= frame.payload[17:16];
        head_reply.status <= sc_status_e'(STATUS_W'(frame.payload[12:10]));
        head_reply.data   <= {frame.payload[9:0], 22'd0};
      end else if (eof) begin
        head_held <= 1'b0;
      end

      // Staging FIFO
      if (push && !stage_overflow) begin
        stage_wr <= stage_wr + 1'b1;
      end
      if (stage_pop) begin
        stage_rd <= stage_rd + 1'b1;
      end
      stage_occ <= occ_next;

      // Counts
      if (ack_match && twice) begin
        base <= base + CREDIT_W'(REPLY_WINDOW) - CREDIT_W'(occ_next);
      end else if (ack_match) begin
        expect_seq <= '0;
        freed      <= base + CREDIT_W'(REPLY_WINDOW) - CREDIT_W'(occ_next);
      end else if (!resetting) begin
        freed <= freed + freed_add;
        if (is_head) begin
          expect_seq <= frame.payload[15:13] + 1'b1;
        end
      end
      if (reset_start && !resetting) begin
        base <= freed + freed_add;
      end
    end
  end

  // ===========================================================================
  // Credit reset state, triplicated
  // ===========================================================================

  // The first reset after a core reset runs twice, with identifiers 0 and 1,
  // because the far end may still hold either from before
  always_comb begin
    resetting_next = resetting;
    reset_id_next  = reset_id;
    twice_next     = twice;
    if (ack_match && twice) begin
      twice_next    = 1'b0;
      reset_id_next = !reset_id;
    end else if (ack_match) begin
      resetting_next = 1'b0;
    end
    if (reset_start && !resetting) begin
      resetting_next = 1'b1;
      reset_id_next  = !reset_id;
    end
  end

  nsk_tmr_reg #(
      .WIDTH      (3),
      .RESET_VALUE(3'b011)
  ) u_reset_state (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .load         (1'b1),
      .d            ({resetting_next, reset_id_next, twice_next}),
      .q            ({resetting, reset_id, twice}),
      .mismatch     (upset),
      .uncorrectable(upset_fatal)
  );

  // Entry storage needs no reset, an entry is read only after it is written
  always_ff @(posedge clk_core) begin
    if (push && !stage_overflow) begin
      stage_mem[stage_wr] <= '{
          tag: head_reply.tag,
          gen: head_reply.gen,
          status: head_reply.status,
          data: {head_reply.data[31:22], frame.payload[21:0]}
      };
    end
  end

  assign head_tag     = stage_mem[stage_rd].tag;
  assign head_gen     = stage_mem[stage_rd].gen;
  assign head_status  = stage_mem[stage_rd].status;
  assign head_data    = stage_mem[stage_rd].data;
  assign credit_count = resetting ? base : freed;

endmodule
