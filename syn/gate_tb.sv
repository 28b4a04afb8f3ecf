// =============================================================================
// gate_tb.sv : reset of the synthesized netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module nsk_gate_tb #(
`ifdef NSK_SMALL_BUILD
    parameter int NUM_PORTS = 11
`else
    parameter int NUM_PORTS = 47
`endif
);

  localparam int WORD_W = 40;
  localparam int FINE_W = 8;

  localparam realtime CORE_PERIOD = 12.5;
  localparam realtime HELPER_PERIOD = 12.5523;

  localparam int RESET_CYCLES = 20;
  localparam int LOCK_DELAY = 10;
  localparam int CHECK_CYCLES = 300;
  localparam int WATCHDOG_CYCLES = 2000;

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic                        clk_core = 1'b0;
  logic                        rst_core_n;
  logic                        clk_helper = 1'b0;
  logic                        rst_helper_n;

  logic                        up_rx_clk = 1'b0;
  logic                        up_rx_lock;
  logic [          WORD_W-1:0] up_rx_word;
  wire                         up_rx_bitslip;
  wire  [          WORD_W-1:0] up_tx_word;
  wire  [          FINE_W-1:0] up_tx_fine;

  logic [       NUM_PORTS-1:0] dn_rx_clk = '0;
  logic [       NUM_PORTS-1:0] dn_rx_lock;
  logic [NUM_PORTS*WORD_W-1:0] dn_rx_word;
  wire  [       NUM_PORTS-1:0] dn_rx_bitslip;
  wire  [NUM_PORTS*WORD_W-1:0] dn_tx_word;
  wire  [NUM_PORTS*FINE_W-1:0] dn_tx_fine;

  logic                        PSEL;
  logic                        PENABLE;
  logic                        PWRITE;
  logic [                11:0] PADDR;
  logic [                31:0] PWDATA;
  logic [                 3:0] PSTRB;
  logic [                 2:0] PPROT;
  wire  [                31:0] PRDATA;
  wire                         PREADY;
  wire                         PSLVERR;
  wire                         irq;

  nsk_top dut (
    .clk_core     (clk_core),
    .rst_core_n   (rst_core_n),
    .clk_helper   (clk_helper),
    .rst_helper_n (rst_helper_n),
    .up_rx_clk    (up_rx_clk),
    .up_rx_lock   (up_rx_lock),
    .up_rx_word   (up_rx_word),
    .up_rx_bitslip(up_rx_bitslip),
    .up_tx_word   (up_tx_word),
    .up_tx_fine   (up_tx_fine),
    .dn_rx_clk    (dn_rx_clk),
    .dn_rx_lock   (dn_rx_lock),
    .dn_rx_word   (dn_rx_word),
    .dn_rx_bitslip(dn_rx_bitslip),
    .dn_tx_word   (dn_tx_word),
    .dn_tx_fine   (dn_tx_fine),
    .PSEL         (PSEL),
    .PENABLE      (PENABLE),
    .PWRITE       (PWRITE),
    .PADDR        (PADDR),
    .PWDATA       (PWDATA),
    .PSTRB        (PSTRB),
    .PPROT        (PPROT),
    .PRDATA       (PRDATA),
    .PREADY       (PREADY),
    .PSLVERR      (PSLVERR),
    .irq          (irq)
  );

  // ===========================================================================
  // Clocks
  // ===========================================================================

  always #(CORE_PERIOD / 2) clk_core = !clk_core;
  always #(HELPER_PERIOD / 2) clk_helper = !clk_helper;

  // Each recovered clock runs at the core rate with its own fixed phase
  initial begin
    #(CORE_PERIOD * 0.37);
    forever #(CORE_PERIOD / 2) up_rx_clk = !up_rx_clk;
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx_clk
    initial begin
      #(CORE_PERIOD * ((p * 29 % NUM_PORTS) + 0.5) / NUM_PORTS);
      forever #(CORE_PERIOD / 2) dn_rx_clk[p] = !dn_rx_clk[p];
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  integer seed = 20261220;

  always @(posedge up_rx_clk) begin
    up_rx_word <= {$random(seed), $random(seed)};
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx_word
    always @(posedge dn_rx_clk[p]) begin
      dn_rx_word[p*WORD_W+:WORD_W] <= {$random(seed), $random(seed)};
    end
  end

  int cycle = 0;

  always @(posedge clk_core) begin
    cycle <= cycle + 1;
  end

  initial begin
    rst_core_n   = 1'b0;
    rst_helper_n = 1'b0;
    up_rx_lock   = 1'b0;
    dn_rx_lock   = '0;
    up_rx_word   = '0;
    dn_rx_word   = '0;
    PSEL         = 1'b0;
    PENABLE      = 1'b0;
    PWRITE       = 1'b0;
    PADDR        = '0;
    PWDATA       = '0;
    PSTRB        = '0;
    PPROT        = '0;

    wait (cycle == RESET_CYCLES);
    @(negedge clk_core);
    rst_core_n   = 1'b1;
    rst_helper_n = 1'b1;

    wait (cycle == RESET_CYCLES + LOCK_DELAY);
    up_rx_lock = 1'b1;
    dn_rx_lock = '1;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int control_errors = 0;
  int data_unknown = 0;
  int checked = 0;

  // Control outputs must be known in every cycle after reset is released.
  // PRDATA carries meaning only in an APB read, so its unknown cycles are
  // counted and reported without failing the run.
  always @(negedge clk_core) begin
    if (rst_core_n && cycle <= RESET_CYCLES + CHECK_CYCLES) begin
      checked <= checked + 1;
      check_known("up_rx_bitslip", up_rx_bitslip);
      check_known("up_tx_word", ^up_tx_word);
      check_known("up_tx_fine", ^up_tx_fine);
      check_known("dn_rx_bitslip", ^dn_rx_bitslip);
      check_known("dn_tx_word", ^dn_tx_word);
      check_known("dn_tx_fine", ^dn_tx_fine);
      check_known("PREADY", PREADY);
      check_known("PSLVERR", PSLVERR);
      check_known("irq", irq);
      if ($isunknown(PRDATA)) begin
        data_unknown <= data_unknown + 1;
      end
    end
  end

  task automatic check_known(input string name, input logic value);
    if ($isunknown(value)) begin
      if (control_errors < 20) begin
        $display("gate: cycle %0d: %s unknown", cycle, name);
      end
      control_errors++;
    end
  endtask

  initial begin
    wait (cycle == RESET_CYCLES + CHECK_CYCLES + 2);
    $display("gate: %0d cycles checked, %0d unknown control outputs, PRDATA unknown in %0d cycles",
             checked, control_errors, data_unknown);
    if (checked == 0 || control_errors != 0) begin
      $display("gate: FAIL");
      $fatal(1);
    end
    $display("gate: PASS");
    $finish;
  end

  // Watchdog
  initial begin
    wait (cycle == WATCHDOG_CYCLES);
    $display("gate: watchdog expired at cycle %0d", cycle);
    $fatal(1);
  end

endmodule
