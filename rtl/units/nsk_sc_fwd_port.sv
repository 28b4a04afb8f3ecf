// =============================================================================
// nsk_sc_fwd_port.sv : slow-control link state of one port
// =============================================================================

module nsk_sc_fwd_port
  import nsk_pkg::*;
#(
    parameter int IDX_W   = 4,
    parameter int TIMER_W = 20
) (
    input  logic                     clk_core,
    input  logic                     rst_core_n,
    input  logic       [TIMER_W-1:0] sc_timeout,
    input  logic                     lane_up,
    input  logic                     lane_lost,
    input  logic                     lane_relock,
    input  logic                     reply_lost,
    input  logic                     fail_wait,
    input  logic                     reset_busy,
    input  logic                     reset_id,
    input  logic                     admit,
    input  logic       [  IDX_W-1:0] admit_idx,
    input  sc_req_t                  admit_req,
    input  logic                     expired,
    input  logic                     taken,
    output logic                     ser_busy,
    output logic       [  GEN_W-1:0] gen,
    output logic                     ready,
    output logic                     fail,
    output logic                     fail_timeout,
    output logic                     reset_start,
    output logic                     offer_valid,
    output dn_shared_t               offer_frame,
    output logic                     upset,
    output logic                     upset_fatal
);

  logic    [TIMER_W-1:0] timer;
  logic    [  IDX_W-1:0] ser_idx;
  sc_req_t               ser_req;
  logic    [        1:0] ser_frame;
  logic                  rst_send;
  logic                  sent_id;
  logic    [  GEN_W-1:0] gen_next;
  logic                  rst_send_next;
  logic                  sent_id_next;
  logic                  timer_run;
  logic                  timer_expired;
  logic    [TIMER_W-1:0] repeat_interval;
  logic                  timeout;

  // CREDIT_RESET repeat while glb.sc_timeout is 0, so a lost ack cannot hold
  // the port in its credit reset
  localparam logic [TIMER_W-1:0] REPEAT_NO_TIMEOUT = TIMER_W'(4096);

  // ===========================================================================
  // Failure and readiness
  // ===========================================================================

  assign repeat_interval = (sc_timeout == '0) ? REPEAT_NO_TIMEOUT : sc_timeout;
  assign timer_run = reset_busy;
  assign timer_expired = timer_run && (timer >= repeat_interval);

  // A lost reply fails the port like a link loss, because the words of a
  // block read that follow it would take the wrong places. A relock fails it
  // too, because the credit reset makes the far end drop its requests.
  // While a lost reply waits for the replies staged ahead of it, every other
  // cause joins that failure, so both builds deliver the same words.
  assign fail = reply_lost || (!fail_wait && (lane_lost || lane_relock || expired));
  assign fail_timeout = !lane_lost && !lane_relock && !reply_lost;
  assign ready = lane_up && !reset_busy && !ser_busy && !fail && !fail_wait;
  assign timeout = expired && fail_timeout && !fail_wait;
  assign reset_start = reply_lost || (!fail_wait && lane_relock) || timeout;

  // ===========================================================================
  // Link state
  // ===========================================================================

  always_comb begin
    gen_next      = fail ? gen + 1'b1 : gen;
    sent_id_next  = reset_id;
    rst_send_next = rst_send;
    if (reset_start || timer_expired || (reset_busy && reset_id != sent_id && !rst_send)) begin
      rst_send_next = 1'b1;
    end else if (taken && rst_send) begin
      rst_send_next = 1'b0;
    end
  end

  // Generation and CREDIT_RESET state steer the link, so they are held in
  // three copies. The timer is not, because an upset only moves a repeat.
  nsk_tmr_reg #(
      .WIDTH      (GEN_W + 2),
      .RESET_VALUE({{GEN_W{1'b0}}, 1'b0, 1'b1})
  ) u_link_state (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .load         (1'b1),
      .d            ({gen_next, rst_send_next, sent_id_next}),
      .q            ({gen, rst_send, sent_id}),
      .mismatch     (upset),
      .uncorrectable(upset_fatal)
  );

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      timer     <= '0;
      ser_busy  <= 1'b0;
      ser_idx   <= '0;
      ser_frame <= '0;
    end else begin

      // Credit reset timer
      if (!timer_run || timer_expired || reset_start) begin
        timer <= '0;
      end else begin
        timer <= timer + 1'b1;
      end

      // Serializer, head then body 0 then body 1
      if (fail) begin
        ser_busy <= 1'b0;
      end else if (admit) begin
        ser_busy  <= 1'b1;
        ser_idx   <= admit_idx;
        ser_frame <= '0;
      end else if (taken && !rst_send && ser_busy) begin
        ser_frame <= ser_frame + 1'b1;
        if (ser_frame == 2'd2) begin
          ser_busy <= 1'b0;
        end
      end
    end
  end

  // The copy is read only while ser_busy is set, so it needs no reset
  always_ff @(posedge clk_core) begin
    if (admit) begin
      ser_req <= admit_req;
    end
  end

  logic unused_req;
  assign unused_req = ^{ser_req.hop0, ser_req.tag, ser_req.gen};

  // ===========================================================================
  // Offered frame
  // ===========================================================================

  always_comb begin
    offer_valid         = 1'b0;
    offer_frame.kind    = DN_KIND_IDLE;
    offer_frame.payload = '0;
    if (rst_send) begin
      offer_valid         = 1'b1;
      offer_frame.kind    = DN_KIND_CREDIT_RESET;
      offer_frame.payload = {reset_id, 34'd0};
    end else if (ser_busy) begin
      offer_valid = 1'b1;
      case (ser_frame)
        2'd0: begin
          offer_frame.kind = DN_KIND_SC_HEAD;
          offer_frame.payload = {
            ser_req.hop1, ROUTE_SELF, ser_req.domain, ser_idx, gen, ser_req.op, ser_req.addr[31:22]
          };
        end
        2'd1: begin
          offer_frame.kind    = DN_KIND_SC_BODY;
          offer_frame.payload = {1'b0, ser_req.addr[21:0], ser_req.data[31:20]};
        end
        default: begin
          offer_frame.kind    = DN_KIND_SC_BODY;
          offer_frame.payload = {1'b1, ser_req.data[19:0], 14'd0};
        end
      endcase
    end
  end

endmodule
