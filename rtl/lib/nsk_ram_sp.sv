// =============================================================================
// nsk_ram_sp.sv : single-port RAM wrapper, one-cycle read
// =============================================================================

module nsk_ram_sp #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 64,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);

  // A write cycle leaves rdata undefined; callers never use it then.

`ifdef NSK_SRAM_MACROS

  // ===========================================================================
  // IHP SG13G2 macros
  // ===========================================================================

  if (DEPTH == 64 && WIDTH == 64) begin : g_1p_64x64
    RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (en),
      .A_WEN      (en && we),
      .A_REN      (en && !we),
      .A_ADDR     (addr),
      .A_DIN      (wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata),
      .A_BM       ({WIDTH{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
    );
  end else if (DEPTH == 1024 && WIDTH == 32) begin : g_1p_1024x32
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
      .A_CLK      (clk),
      .A_MEN      (en),
      .A_WEN      (en && we),
      .A_REN      (en && !we),
      .A_ADDR     (addr),
      .A_DIN      (wdata),
      .A_DLY      (1'b1),
      .A_DOUT     (rdata),
      .A_BM       ({WIDTH{1'b1}}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
    );
  end else begin : g_no_macro
    $error("nsk_ram_sp: no SG13G2 macro for this shape");
  end

`else

  // ===========================================================================
  // Behavioral model
  // ===========================================================================

  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

`endif

endmodule
