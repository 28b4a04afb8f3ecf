// =============================================================================
// nsk_regs_dom.sv : register block of one domain
// =============================================================================

module nsk_regs_dom
  import nsk_pkg::*;
#(
    parameter logic [9:0] RESET_MIN_CELLS = 10'd16
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic        access,
    input  logic        write,
    input  logic [ 2:0] index,
    input  logic [31:0] wdata,
    input  logic [31:0] wmask,
    output logic [31:0] rdata,
    output logic        mapped,

    // Configuration
    output dom_cfg_t dom_cfg,
    output logic     vote_mismatch,

    // Domain status
    input logic        almost_full,
    input logic        error,
    input logic [ 7:0] max_fill,
    input logic [ 5:0] throttled,
    input logic        throttling,
    input logic [11:0] cells,

    // Domain events
    input logic wait_event,
    input logic clear_event,
    input logic drop_event,
    input logic reply_event
);

  // ===========================================================================
  // Register indices and reset values
  // ===========================================================================

  localparam logic [2:0] R_CTRL = 3'd0;
  localparam logic [2:0] R_THRESH = 3'd1;
  localparam logic [2:0] R_HOLDOFF = 3'd2;
  localparam logic [2:0] R_STATUS = 3'd3;
  localparam logic [2:0] R_WAITS = 3'd4;
  localparam logic [2:0] R_CLEARS = 3'd5;
  localparam logic [2:0] R_DROPS = 3'd6;
  localparam logic [2:0] R_REPLIES = 3'd7;

  localparam logic [23:0] THRESH_RESET = 24'hF0_80_C0;
  localparam logic [3:0] WEIGHT_RESET = 4'd1;
  localparam logic [15:0] HOLDOFF_RESET = 16'd64;
  localparam int COUNT_W = 16;

  logic        wr;
  logic [31:0] ctrl_word;
  // Merged words, of which only the field bits are stored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] ctrl_next;
  logic [31:0] thresh_next;
  logic [31:0] holdoff_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr = access && write;

  // ===========================================================================
  // Control and thresholds
  // ===========================================================================

  logic        bcast_q;
  logic [23:0] thresh_q;
  logic [ 3:0] weight_q;
  logic [ 9:0] min_cells_q;
  logic [15:0] holdoff_q;
  logic        bcast_mismatch;
  logic        thresh_mismatch;

  /* verilator lint_off UNUSEDSIGNAL */
  logic        bcast_fatal;
  logic        thresh_fatal;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ctrl_word    = {6'd0, min_cells_q, 8'd0, weight_q, 3'd0, bcast_q};
  assign ctrl_next    = (ctrl_word & ~wmask) | (wdata & wmask);
  assign thresh_next  = ({8'd0, thresh_q} & ~wmask) | (wdata & wmask);
  assign holdoff_next = ({16'd0, holdoff_q} & ~wmask) | (wdata & wmask);

  // Voted steering settings
  nsk_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_bcast (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_CTRL),
      .d            (ctrl_next[0]),
      .q            (bcast_q),
      .mismatch     (bcast_mismatch),
      .uncorrectable(bcast_fatal)
  );

  nsk_tmr_reg #(
      .WIDTH      (24),
      .RESET_VALUE(THRESH_RESET)
  ) u_thresh (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_THRESH),
      .d            (thresh_next[23:0]),
      .q            (thresh_q),
      .mismatch     (thresh_mismatch),
      .uncorrectable(thresh_fatal)
  );

  assign vote_mismatch = bcast_mismatch || thresh_mismatch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weight_q    <= WEIGHT_RESET;
      min_cells_q <= RESET_MIN_CELLS;
      holdoff_q   <= HOLDOFF_RESET;
    end else begin
      if (wr && index == R_CTRL) begin
        weight_q    <= ctrl_next[7:4];
        min_cells_q <= ctrl_next[25:16];
      end
      if (wr && index == R_HOLDOFF) begin
        holdoff_q <= holdoff_next[15:0];
      end
    end
  end

  assign dom_cfg.bcast_accept  = bcast_q;
  assign dom_cfg.throttle_on   = thresh_q[7:0];
  assign dom_cfg.throttle_off  = thresh_q[15:8];
  assign dom_cfg.clear_level   = thresh_q[23:16];
  assign dom_cfg.clear_holdoff = holdoff_q;
  assign dom_cfg.weight        = weight_q;
  assign dom_cfg.min_cells     = min_cells_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [COUNT_W-1:0] waits;
  logic [COUNT_W-1:0] clears;
  logic [COUNT_W-1:0] drops;
  logic [COUNT_W-1:0] replies;

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_waits (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_WAITS),
      .event_in(wait_event),
      .count   (waits)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_clears (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_CLEARS),
      .event_in(clear_event),
      .count   (clears)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_drops (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_DROPS),
      .event_in(drop_event),
      .count   (drops)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_replies (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_REPLIES),
      .event_in(reply_event),
      .count   (replies)
  );

  // ===========================================================================
  // Read
  // ===========================================================================

  always_comb begin
    mapped = 1'b1;
    unique case (index)
      R_CTRL:    rdata = ctrl_word;
      R_THRESH:  rdata = {8'd0, thresh_q};
      R_HOLDOFF: rdata = {16'd0, holdoff_q};
      R_STATUS:  rdata = {13'd0, throttling, error, almost_full, 2'd0, throttled, max_fill};
      R_WAITS:   rdata = {16'd0, waits};
      R_CLEARS:  rdata = {16'd0, clears};
      R_DROPS:   rdata = {16'd0, drops};
      R_REPLIES: rdata = {replies, 4'd0, cells};
      default:   rdata = '0;
    endcase
  end

endmodule
