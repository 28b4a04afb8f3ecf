// =============================================================================
// nsk_tb_ctl_if.sv : testbench resets, APB4 bus and interrupt
// =============================================================================

// verilator coverage_off

interface nsk_tb_ctl_if (
  input logic clk_core,
  input logic clk_helper
);
  logic        rst_core_n;
  logic        rst_helper_n;

  logic        PSEL;
  logic        PENABLE;
  logic        PWRITE;
  logic [11:0] PADDR;
  logic [31:0] PWDATA;
  logic [3:0]  PSTRB;
  logic [2:0]  PPROT;
  logic [31:0] PRDATA;
  logic        PREADY;
  logic        PSLVERR;

  logic        irq;
endinterface
// verilator coverage_on
