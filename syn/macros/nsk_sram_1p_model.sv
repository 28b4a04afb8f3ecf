// =============================================================================
// nsk_sram_1p_model.sv : behavioral core of the single-port SRAM macros
// =============================================================================

module nsk_sram_1p_model #(
  parameter  int DEPTH  = 64,
  parameter  int WIDTH  = 64,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic              A_CLK,
  input  logic              A_MEN,
  input  logic              A_WEN,
  input  logic              A_REN,
  input  logic [ADDR_W-1:0] A_ADDR,
  input  logic [ WIDTH-1:0] A_DIN,
  input  logic              A_DLY,
  output logic [ WIDTH-1:0] A_DOUT,
  input  logic [ WIDTH-1:0] A_BM,
  input  logic              A_BIST_CLK,
  input  logic              A_BIST_EN,
  input  logic              A_BIST_MEN,
  input  logic              A_BIST_WEN,
  input  logic              A_BIST_REN,
  input  logic [ADDR_W-1:0] A_BIST_ADDR,
  input  logic [ WIDTH-1:0] A_BIST_DIN,
  input  logic [ WIDTH-1:0] A_BIST_BM
);

  // ===========================================================================
  // BIST selection
  // ===========================================================================

  logic              clock;
  logic              enable;
  logic              write;
  logic              read;
  logic [ADDR_W-1:0] address;
  logic [ WIDTH-1:0] data;
  logic [ WIDTH-1:0] mask;

  assign clock = A_BIST_EN ? A_BIST_CLK : A_CLK;
  assign enable = A_BIST_EN ? A_BIST_MEN : A_MEN;
  assign write = A_BIST_EN ? A_BIST_WEN : A_WEN;
  assign read = A_BIST_EN ? A_BIST_REN : A_REN;
  assign address = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  assign data = A_BIST_EN ? A_BIST_DIN : A_DIN;
  assign mask = A_BIST_EN ? A_BIST_BM : A_BM;

  // ===========================================================================
  // Array
  // ===========================================================================

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] merged;

  assign merged = (mem[address] & ~mask) | (data & mask);

  // An unknown enable or address poisons what it may touch, so that a
  // netlist started from X shows every access it cannot resolve. The output
  // holds its value when no read is made, as the macro does.
  always_ff @(posedge clock) begin
    if (enable === 1'b1 && write === 1'b1 && !$isunknown(address)) begin
      mem[address] <= merged;
      if (read !== 1'b0) begin
        A_DOUT <= (read === 1'b1) ? merged : 'x;
      end
    end else if (enable === 1'b1 && write === 1'b0 && read === 1'b1 && !$isunknown(address)) begin
      A_DOUT <= mem[address];
    end else if (enable !== 1'b0 && (write !== 1'b0 || read !== 1'b0)) begin
      A_DOUT <= 'x;
      if (write !== 1'b0) begin
        if ($isunknown(address)) begin
          for (int i = 0; i < DEPTH; i++) begin
            mem[i] <= 'x;
          end
        end else begin
          mem[address] <= 'x;
        end
      end
    end
  end

  always @(posedge clock) begin
    if (enable === 1'b1 && A_DLY !== 1'b1) begin
      $error("%m: A_DLY must be tied to 1");
    end
  end

endmodule
