// =============================================================================
// gate_tb.sv : reset of the synthesized netlist from unknown state
// =============================================================================

`timescale 1ns / 10ps

module nsk_gate_tb #(
`ifdef NSK_SMALL_BUILD
    parameter int NUM_PORTS   = 11,
    parameter int NUM_DOMAINS = 4
`else
    parameter int NUM_PORTS   = 47,
    parameter int NUM_DOMAINS = 8
`endif
);

  localparam int WORD_W = 40;
  localparam int FINE_W = 8;

  localparam realtime CORE_PERIOD = 12.5;
  localparam realtime HELPER_PERIOD = 12.5523;

  localparam int RESET_CYCLES = 20;
  localparam int LOCK_DELAY = 10;
  localparam int CHECK_CYCLES = 300;
  localparam int FRAME_CHECKS = 100;
  localparam int WATCHDOG_CYCLES = 2000;

  // Register map
  localparam logic [11:0] REG_ID           = 12'h000;
  localparam logic [11:0] REG_BUILD        = 12'h004;
  localparam logic [11:0] REG_FENCE_THRESH = 12'h018;
  localparam logic [31:0] ID_VALUE         = 32'h4E53_4B01;
  localparam logic [3:0]  FRAME_HEADER     = 4'b0101;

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
  // Register access
  // ===========================================================================

  int apb_errors = 0;

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    @(negedge clk_core);
    PSEL    = 1'b1;
    PENABLE = 1'b0;
    PWRITE  = write;
    PADDR   = addr;
    PWDATA  = wdata;
    PSTRB   = 4'hF;
    @(negedge clk_core);
    PENABLE = 1'b1;
    do @(negedge clk_core); while (PREADY !== 1'b1);
    rdata = PRDATA;
    if (PSLVERR !== 1'b0) begin
      $display("gate: APB %s of 0x%03h answered with an error", write ? "write" : "read", addr);
      apb_errors++;
    end
    PSEL    = 1'b0;
    PENABLE = 1'b0;
  endtask

  task automatic apb_expect(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] expected);
    logic [31:0] rdata;
    apb_access(1'b0, addr, '0, rdata);
    if ((rdata & mask) !== (expected & mask)) begin
      $display("gate: read of 0x%03h gave 0x%08h, expected 0x%08h under mask 0x%08h", addr, rdata,
               expected, mask);
      apb_errors++;
    end
  endtask

  int apb_done = 0;

  initial begin
    logic [31:0] unused;
    wait (cycle == RESET_CYCLES + LOCK_DELAY + 20);
    apb_expect(REG_ID, '1, ID_VALUE);
    apb_expect(REG_BUILD, 32'h0000_FFFF, {16'd0, 8'(NUM_DOMAINS), 8'(NUM_PORTS)});
    apb_access(1'b1, REG_FENCE_THRESH, 32'h0000_1234, unused);
    apb_expect(REG_FENCE_THRESH, 32'h0000_FFFF, 32'h0000_1234);
    apb_done = 1;
  end

  // ===========================================================================
  // Transmitted frames
  // ===========================================================================

  // CRC-16 with polynomial 0x1021 and zero start over frame bits [79:16], MSB
  // first, written out here rather than taken from the design package
  function automatic logic [15:0] frame_crc(input logic [79:0] frame);
    logic [15:0] crc = '0;
    for (int i = 79; i >= 16; i--) begin
      crc = {crc[14:0], 1'b0} ^ ((crc[15] ^ frame[i]) ? 16'h1021 : 16'h0000);
    end
    return crc;
  endfunction

  function automatic logic frame_good(input logic [39:0] word0, input logic [39:0] word1);
    return word0[39:36] == FRAME_HEADER && frame_crc({word0, word1}) == word1[15:0];
  endfunction

  // Every lane sends a frame every two cycles from reset on. The word order
  // is not known in advance, so both pairings are scored and one of them
  // must hold in every frame.
  logic [NUM_PORTS:0][39:0] last_word;
  int                       good_even [NUM_PORTS+1];
  int                       good_odd  [NUM_PORTS+1];
  int                       pairs = 0;

  initial begin
    for (int l = 0; l <= NUM_PORTS; l++) begin
      good_even[l] = 0;
      good_odd[l]  = 0;
    end
  end

  always @(negedge clk_core) begin
    logic [NUM_PORTS:0][39:0] word;
    for (int p = 0; p < NUM_PORTS; p++) word[p] = dn_tx_word[p*WORD_W+:WORD_W];
    word[NUM_PORTS] = up_tx_word;
    if (rst_core_n && cycle > RESET_CYCLES + 4 && pairs < 2 * FRAME_CHECKS) begin
      for (int l = 0; l <= NUM_PORTS; l++) begin
        if (frame_good(last_word[l], word[l])) begin
          if (pairs % 2 == 0) good_even[l]++;
          else good_odd[l]++;
        end
      end
      pairs <= pairs + 1;
    end
    last_word <= word;
  end

  function automatic int frame_errors();
    int bad = 0;
    for (int l = 0; l <= NUM_PORTS; l++) begin
      if (good_even[l] != FRAME_CHECKS && good_odd[l] != FRAME_CHECKS) begin
        if (bad < 10) begin
          $display("gate: lane %0d sent %0d / %0d good frames of %0d", l, good_even[l],
                   good_odd[l], FRAME_CHECKS);
        end
        bad++;
      end
    end
    return bad;
  endfunction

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
    int bad_lanes;
    wait (cycle == RESET_CYCLES + CHECK_CYCLES + 2);
    bad_lanes = frame_errors();
    $display("gate: %0d cycles checked, %0d unknown control outputs, PRDATA unknown in %0d cycles",
             checked, control_errors, data_unknown);
    $display("gate: %0d register errors, %0d of %0d lanes without good frames", apb_errors,
             bad_lanes, NUM_PORTS + 1);
    if (checked == 0 || control_errors != 0 || !apb_done || apb_errors != 0 || pairs == 0 ||
        bad_lanes != 0) begin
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
