// =============================================================================
// RM_IHPSG13_2P_256x32_c2_bm_bist.sv : 256 x 32 dual-port SRAM model
// =============================================================================

// Both port blocks write the array and the outputs, see the collision check
/* verilator lint_off MULTIDRIVEN */
module RM_IHPSG13_2P_256x32_c2_bm_bist (
  input  logic        A_CLK,
  input  logic        A_MEN,
  input  logic        A_WEN,
  input  logic        A_REN,
  input  logic [ 7:0] A_ADDR,
  input  logic [31:0] A_DIN,
  input  logic        A_DLY,
  output logic [31:0] A_DOUT,
  input  logic [31:0] A_BM,
  input  logic        A_BIST_CLK,
  input  logic        A_BIST_EN,
  input  logic        A_BIST_MEN,
  input  logic        A_BIST_WEN,
  input  logic        A_BIST_REN,
  input  logic [ 7:0] A_BIST_ADDR,
  input  logic [31:0] A_BIST_DIN,
  input  logic [31:0] A_BIST_BM,
  input  logic        B_CLK,
  input  logic        B_MEN,
  input  logic        B_WEN,
  input  logic        B_REN,
  input  logic [ 7:0] B_ADDR,
  input  logic [31:0] B_DIN,
  input  logic        B_DLY,
  output logic [31:0] B_DOUT,
  input  logic [31:0] B_BM,
  input  logic        B_BIST_CLK,
  input  logic        B_BIST_EN,
  input  logic        B_BIST_MEN,
  input  logic        B_BIST_WEN,
  input  logic        B_BIST_REN,
  input  logic [ 7:0] B_BIST_ADDR,
  input  logic [31:0] B_BIST_DIN,
  input  logic [31:0] B_BIST_BM
);

  localparam int DEPTH = 256;
  localparam int WIDTH = 32;

  // ===========================================================================
  // BIST selection
  // ===========================================================================

  logic             clock_a;
  logic             enable_a;
  logic             write_a;
  logic             read_a;
  logic [      7:0] address_a;
  logic [WIDTH-1:0] data_a;
  logic [WIDTH-1:0] mask_a;

  assign clock_a = A_BIST_EN ? A_BIST_CLK : A_CLK;
  assign enable_a = A_BIST_EN ? A_BIST_MEN : A_MEN;
  assign write_a = A_BIST_EN ? A_BIST_WEN : A_WEN;
  assign read_a = A_BIST_EN ? A_BIST_REN : A_REN;
  assign address_a = A_BIST_EN ? A_BIST_ADDR : A_ADDR;
  assign data_a = A_BIST_EN ? A_BIST_DIN : A_DIN;
  assign mask_a = A_BIST_EN ? A_BIST_BM : A_BM;

  logic             clock_b;
  logic             enable_b;
  logic             write_b;
  logic             read_b;
  logic [      7:0] address_b;
  logic [WIDTH-1:0] data_b;
  logic [WIDTH-1:0] mask_b;

  assign clock_b = B_BIST_EN ? B_BIST_CLK : B_CLK;
  assign enable_b = B_BIST_EN ? B_BIST_MEN : B_MEN;
  assign write_b = B_BIST_EN ? B_BIST_WEN : B_WEN;
  assign read_b = B_BIST_EN ? B_BIST_REN : B_REN;
  assign address_b = B_BIST_EN ? B_BIST_ADDR : B_ADDR;
  assign data_b = B_BIST_EN ? B_BIST_DIN : B_DIN;
  assign mask_b = B_BIST_EN ? B_BIST_BM : B_BM;

  // ===========================================================================
  // Array
  // ===========================================================================

  logic    [WIDTH-1:0] mem            [DEPTH];

  // Last access of each port, for the collision check
  realtime             time_a;
  logic    [      7:0] last_address_a;
  logic                last_write_a;
  realtime             time_b;
  logic    [      7:0] last_address_b;
  logic                last_write_b;

  // The macro has no collision logic. When both ports meet on one word in the
  // same instant with a write involved, the word and every read of it become
  // unknown. The check runs in whichever port block comes second, so the last
  // access is recorded with blocking assignments and either block may poison
  // both outputs.

  /* verilator lint_off BLKSEQ */
  always @(posedge clock_a) begin
    if (enable_a === 1'b1 && A_DLY !== 1'b1) begin
      $error("%m: A_DLY must be tied to 1");
    end

    if (enable_a === 1'b1 && (write_a === 1'b1 || read_a === 1'b1) && !$isunknown(address_a)) begin
      if (write_a === 1'b1) begin
        mem[address_a] <= (mem[address_a] & ~mask_a) | (data_a & mask_a);
      end
      if (read_a === 1'b1) begin
        A_DOUT <= (write_a === 1'b1) ? (mem[address_a] & ~mask_a) | (data_a & mask_a) : mem[address_a];
      end
      time_a         = $realtime;
      last_address_a = address_a;
      last_write_a   = write_a;
      if (time_b == $realtime && last_address_b == address_a && (write_a || last_write_b)) begin
        mem[address_a] <= 'x;
        A_DOUT         <= 'x;
        B_DOUT         <= 'x;
      end
    end else if (enable_a !== 1'b0 && (write_a !== 1'b0 || read_a !== 1'b0)) begin
      A_DOUT <= 'x;
      if (write_a !== 1'b0) begin
        poison(address_a);
      end
    end
  end

  always @(posedge clock_b) begin
    if (enable_b === 1'b1 && B_DLY !== 1'b1) begin
      $error("%m: B_DLY must be tied to 1");
    end

    if (enable_b === 1'b1 && (write_b === 1'b1 || read_b === 1'b1) && !$isunknown(address_b)) begin
      if (write_b === 1'b1) begin
        mem[address_b] <= (mem[address_b] & ~mask_b) | (data_b & mask_b);
      end
      if (read_b === 1'b1) begin
        B_DOUT <= (write_b === 1'b1) ? (mem[address_b] & ~mask_b) | (data_b & mask_b) : mem[address_b];
      end
      time_b         = $realtime;
      last_address_b = address_b;
      last_write_b   = write_b;
      if (time_a == $realtime && last_address_a == address_b && (write_b || last_write_a)) begin
        mem[address_b] <= 'x;
        A_DOUT         <= 'x;
        B_DOUT         <= 'x;
      end
    end else if (enable_b !== 1'b0 && (write_b !== 1'b0 || read_b !== 1'b0)) begin
      B_DOUT <= 'x;
      if (write_b !== 1'b0) begin
        poison(address_b);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task automatic poison(input logic [7:0] address);
    if ($isunknown(address)) begin
      for (int i = 0; i < DEPTH; i++) begin
        mem[i] <= 'x;
      end
    end else begin
      mem[address] <= 'x;
    end
  endtask

endmodule
/* verilator lint_on MULTIDRIVEN */
