// =============================================================================
// nsk_sc_fwd_port.sv : slow-control link state of one port
// =============================================================================

module nsk_sc_fwd_port
  import nsk_pkg::*;
#(
    parameter int IDX_W   = 4,
    parameter int COUNT_W = 5,
    parameter int TIMER_W = 20
) (
    input  logic                     clk_core,
    input  logic                     rst_core_n,
    input  logic       [TIMER_W-1:0] sc_timeout,
    input  logic       [COUNT_W-1:0] quota,
    input  logic                     lane_up,
    input  logic                     lane_lost,
    input  logic                     lane_relock,
    input  logic                     reply_lost,
    input  logic                     reset_busy,
    input  logic                     reset_id,
    input  logic                     admit,
    input  logic       [  IDX_W-1:0] admit_idx,
    input  logic                     reply,
    input  logic                     reply_last,
    input  sc_req_t                  ser_req,
    input  logic                     taken,
    output logic       [  IDX_W-1:0] ser_idx,
    output logic                     ser_busy,
    output logic       [  GEN_W-1:0] gen,
    output logic       [COUNT_W-1:0] outstanding,
    output logic                     ready,
    output logic                     fail,
    output logic                     fail_timeout,
    output logic                     timeout,
    output logic                     reset_start,
    output logic                     offer_valid,
    output dn_shared_t               offer_frame
);

  logic [TIMER_W-1:0] timer;
  logic [        1:0] ser_frame;
  logic               rst_send;
  logic               sent_id;
  logic               timer_run;
  logic               timer_expired;
  logic [COUNT_W-1:0] quota_used;

  // ===========================================================================
  // Failure and readiness
  // ===========================================================================

  assign quota_used = (quota == '0) ? COUNT_W'(1) : quota;
  assign timer_run = (sc_timeout != '0) && (outstanding != '0 || reset_busy);
  assign timer_expired = timer_run && (timer >= sc_timeout);

  // A lost reply fails the port like a link loss, because the words of a
  // block read that follow it would take the wrong places. A relock fails it
  // too, because the credit reset makes the far end drop its requests.
  assign fail = lane_lost || lane_relock || reply_lost || (timer_expired && outstanding != '0);
  assign fail_timeout = !lane_lost && !lane_relock && !reply_lost;
  assign ready = lane_up && !reset_busy && !ser_busy && !fail && (outstanding < quota_used);
  assign timeout = timer_expired && outstanding != '0 && fail_timeout;
  assign reset_start = lane_relock || reply_lost || timeout;

  // ===========================================================================
  // Link state
  // ===========================================================================

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      gen         <= '0;
      outstanding <= '0;
      timer       <= '0;
      ser_busy    <= 1'b0;
      ser_idx     <= '0;
      ser_frame   <= '0;
      rst_send    <= 1'b0;
      sent_id     <= 1'b1;
    end else begin

      // Outstanding requests and generation
      if (fail) begin
        outstanding <= '0;
        gen         <= gen + 1'b1;
      end else begin
        outstanding <= outstanding + COUNT_W'(admit) - COUNT_W'(reply_last);
      end

      // Timer
      if (!timer_run || timer_expired || admit || reply || reset_start) begin
        timer <= '0;
      end else begin
        timer <= timer + 1'b1;
      end

      // CREDIT_RESET to send, again on every expiry and new identifier
      // during the reset
      sent_id <= reset_id;
      if (reset_start || (timer_expired && outstanding == '0)
          || (reset_busy && reset_id != sent_id && !rst_send)) begin
        rst_send <= 1'b1;
      end else if (taken && rst_send) begin
        rst_send <= 1'b0;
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
      offer_frame.payload = {reset_id, 36'd0};
    end else if (ser_busy) begin
      offer_valid = 1'b1;
      case (ser_frame)
        2'd0: begin
          offer_frame.kind = DN_KIND_SC_HEAD;
          offer_frame.payload = {
            ser_req.hop1, ROUTE_SELF, ser_req.domain, ser_idx, gen, ser_req.op, ser_req.addr[31:20]
          };
        end
        2'd1: begin
          offer_frame.kind    = DN_KIND_SC_BODY;
          offer_frame.payload = {1'b0, ser_req.addr[19:0], ser_req.data[31:16]};
        end
        default: begin
          offer_frame.kind    = DN_KIND_SC_BODY;
          offer_frame.payload = {1'b1, ser_req.data[15:0], 20'd0};
        end
      endcase
    end
  end

endmodule
