// =============================================================================
// nsk_rx_search.sv : receive-domain header search and bitslip
// =============================================================================

module nsk_rx_search
  import nsk_pkg::*;
(
  input  logic              rx_clk,
  input  logic              rx_rst_n,
  input  logic [WORD_W-1:0] rx_word,
  input  logic              search_req,
  output logic [WORD_W-1:0] rx_data,
  output logic              rx_live,
  output logic              search_ack,
  output logic              rx_bitslip,
  output logic [       1:0] search_state,
  output logic              upset_flip,
  output logic              fatal_flip
);

  localparam int SETTLE_WORDS = 8;
  localparam int VERIFY_FRAMES = 4;
  localparam int SEARCH_CNT_W = 4;

  localparam int HDR_MSB = WORD_W - 1;
  localparam int HDR_LSB = WORD_W - HEADER_W;

  typedef enum logic [1:0] {
    SEARCH_SETTLE = 2'd0,
    SEARCH_LOOK   = 2'd1,
    SEARCH_VERIFY = 2'd2,
    SEARCH_HOLD   = 2'd3
  } search_state_e;

  typedef struct packed {
    search_state_e           state;
    logic [SEARCH_CNT_W-1:0] count;
    logic                    miss;
    logic                    expect_hdr;
    logic                    ack;
    logic                    bitslip;
  } search_t;

  localparam int SEARCH_W = $bits(search_t);

  // verilog_format: off
  localparam search_t SEARCH_RESET = '{
    state   : SEARCH_SETTLE,
    count   : SEARCH_CNT_W'(SETTLE_WORDS - 1),
    miss    : 1'b0,
    expect_hdr  : 1'b0,
    ack     : 1'b0,
    bitslip : 1'b0
  };
  // verilog_format: on

  // ===========================================================================
  // Input register
  // ===========================================================================

  // rx_live marks words launched outside reset, so the core never takes a
  // transfer from a receive domain in reset
  always_ff @(posedge rx_clk) begin
    if (!rx_rst_n) begin
      rx_data <= '0;
      rx_live <= 1'b0;
    end else begin
      rx_data <= rx_word;
      rx_live <= 1'b1;
    end
  end

  // ===========================================================================
  // Header search
  // ===========================================================================

  search_t search;
  search_t search_next;
  logic    search_req_rx;
  logic    hdr_hit;
  logic    upset;
  logic    upset_fatal;

  assign hdr_hit = rx_data[HDR_MSB:HDR_LSB] == FRAME_HEADER;

  nsk_sync_bit #(
    .STAGES     (2),
    .RESET_VALUE(1'b0)
  ) u_req_sync (
    .clk  (rx_clk),
    .rst_n(rx_rst_n),
    .d    (search_req),
    .q    (search_req_rx)
  );

  always_comb begin
    search_next         = search;
    search_next.bitslip = 1'b0;

    case (search.state)

      // Slip taking effect
      SEARCH_SETTLE: begin
        search_next.miss = 1'b0;
        if (search.count == '0) begin
          search_next.state = SEARCH_LOOK;
        end else begin
          search_next.count = search.count - 1'b1;
        end
      end

      // Header at either word parity, else slip
      SEARCH_LOOK: begin
        if (search_req_rx && !search.ack) begin
          if (hdr_hit) begin
            search_next.state = SEARCH_VERIFY;
            search_next.count = SEARCH_CNT_W'(1);
            search_next.expect_hdr = 1'b0;
          end else if (search.miss) begin
            search_next.state   = SEARCH_SETTLE;
            search_next.count   = SEARCH_CNT_W'(SETTLE_WORDS - 1);
            search_next.bitslip = 1'b1;
          end else begin
            search_next.miss = 1'b1;
          end
        end
      end

      // Header every second word
      SEARCH_VERIFY: begin
        search_next.expect_hdr = !search.expect_hdr;
        if (search.expect_hdr) begin
          if (!hdr_hit) begin
            search_next.state   = SEARCH_SETTLE;
            search_next.count   = SEARCH_CNT_W'(SETTLE_WORDS - 1);
            search_next.bitslip = 1'b1;
          end else if (search.count == SEARCH_CNT_W'(VERIFY_FRAMES - 1)) begin
            search_next.state = SEARCH_HOLD;
            search_next.ack   = search_req_rx;
          end else begin
            search_next.count = search.count + 1'b1;
          end
        end
      end

      // Boundary kept until the core asks again. A new request means the
      // core rejected this boundary, so the search starts one bit later.
      SEARCH_HOLD: begin
        if (!search_req_rx) begin
          search_next.ack = 1'b0;
        end else if (!search.ack) begin
          search_next.state   = SEARCH_SETTLE;
          search_next.count   = SEARCH_CNT_W'(SETTLE_WORDS - 1);
          search_next.bitslip = 1'b1;
        end
      end

      default: search_next.state = SEARCH_SETTLE;

    endcase
  end

  // The whole search state is voted, bitslip included, so an upset of one
  // copy can neither slip the word nor move the search
  nsk_tmr_reg #(
    .WIDTH      (SEARCH_W),
    .RESET_VALUE(SEARCH_RESET)
  ) u_search (
    .clk          (rx_clk),
    .rst_n        (rx_rst_n),
    .load         (1'b1),
    .d            (search_next),
    .q            (search),
    .mismatch     (upset),
    .uncorrectable(upset_fatal)
  );

  // Upsets leave the domain as toggles, so the core sees every one
  always_ff @(posedge rx_clk) begin
    if (!rx_rst_n) begin
      upset_flip <= 1'b0;
      fatal_flip <= 1'b0;
    end else begin
      upset_flip <= upset_flip ^ upset;
      fatal_flip <= fatal_flip ^ upset_fatal;
    end
  end

  assign search_ack   = search.ack;
  assign rx_bitslip   = search.bitslip;
  assign search_state = search.state;

endmodule
