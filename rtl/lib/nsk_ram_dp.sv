// =============================================================================
// nsk_ram_dp.sv : dual-port RAM wrapper, two read-write ports
// =============================================================================

module nsk_ram_dp #(
  parameter int DEPTH = 512,
  parameter int WIDTH = 32,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,

  // Port A
  input  logic              a_en,
  input  logic              a_we,
  input  logic [ADDR_W-1:0] a_addr,
  input  logic [WIDTH-1:0]  a_wdata,
  output logic [WIDTH-1:0]  a_rdata,

  // Port B
  input  logic              b_en,
  input  logic              b_we,
  input  logic [ADDR_W-1:0] b_addr,
  input  logic [WIDTH-1:0]  b_wdata,
  output logic [WIDTH-1:0]  b_rdata
);

  // Both ports on one address in one cycle: a read returns undefined data and
  // two writes leave the word undefined. Callers never do either.

`ifdef NSK_SRAM_MACROS

  // ===========================================================================
  // IHP SG13G2 macro
  // ===========================================================================

  if (DEPTH == 512 && WIDTH == 32) begin : g_2p_512x32
    RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (a_en),
      .A_WEN      (a_en && a_we),
      .A_REN      (a_en && !a_we),
      .A_ADDR     (a_addr),
      .A_DIN      (a_wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (a_rdata),
      .A_BM       ({WIDTH{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (clk),
      .B_MEN      (b_en),
      .B_WEN      (b_en && b_we),
      .B_REN      (b_en && !b_we),
      .B_ADDR     (b_addr),
      .B_DIN      (b_wdata),
      .B_DLY      (1'b1),
      .B_DOUT     (b_rdata),
      .B_BM       ({WIDTH{1'b1}}),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR('0),
      .B_BIST_DIN ('0),
      .B_BIST_BM  ('0)
    );
  end else if (DEPTH == 256 && WIDTH == 48) begin : g_2p_256x48
    RM_IHPSG13_2P_256x32_c2_bm_bist u_macro_low (
      .A_CLK      (clk),
      .A_MEN      (a_en),
      .A_WEN      (a_en && a_we),
      .A_REN      (a_en && !a_we),
      .A_ADDR     (a_addr),
      .A_DIN      (a_wdata[0+:32]),
      .A_DLY      (1'b1),
      .A_DOUT     (a_rdata[0+:32]),
      .A_BM       ({32{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (clk),
      .B_MEN      (b_en),
      .B_WEN      (b_en && b_we),
      .B_REN      (b_en && !b_we),
      .B_ADDR     (b_addr),
      .B_DIN      (b_wdata[0+:32]),
      .B_DLY      (1'b1),
      .B_DOUT     (b_rdata[0+:32]),
      .B_BM       ({32{1'b1}}),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR('0),
      .B_BIST_DIN ('0),
      .B_BIST_BM  ('0)
    );

    RM_IHPSG13_2P_256x16_c2_bm_bist u_macro_high (
      .A_CLK      (clk),
      .A_MEN      (a_en),
      .A_WEN      (a_en && a_we),
      .A_REN      (a_en && !a_we),
      .A_ADDR     (a_addr),
      .A_DIN      (a_wdata[32+:16]),
      .A_DLY      (1'b1),
      .A_DOUT     (a_rdata[32+:16]),
      .A_BM       ({16{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0),
      .B_CLK      (clk),
      .B_MEN      (b_en),
      .B_WEN      (b_en && b_we),
      .B_REN      (b_en && !b_we),
      .B_ADDR     (b_addr),
      .B_DIN      (b_wdata[32+:16]),
      .B_DLY      (1'b1),
      .B_DOUT     (b_rdata[32+:16]),
      .B_BM       ({16{1'b1}}),
      .B_BIST_CLK (1'b0),
      .B_BIST_EN  (1'b0),
      .B_BIST_MEN (1'b0),
      .B_BIST_WEN (1'b0),
      .B_BIST_REN (1'b0),
      .B_BIST_ADDR('0),
      .B_BIST_DIN ('0),
      .B_BIST_BM  ('0)
    );
  end else begin : g_no_macro
    $error("nsk_ram_dp: no SG13G2 macro for this shape");
  end

`else

  // ===========================================================================
  // Behavioral model
  // ===========================================================================

  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (a_en) begin
      if (a_we) begin
        mem[a_addr] <= a_wdata;
      end else begin
        a_rdata <= mem[a_addr];
      end
    end
    if (b_en) begin
      if (b_we) begin
        mem[b_addr] <= b_wdata;
      end else begin
        b_rdata <= mem[b_addr];
      end
    end
  end

`endif

endmodule
