// =============================================================================
// nsk_tb_top.sv : top-level testbench harness around nsk_top
// =============================================================================

// verilator coverage_off

module nsk_tb_top;
  timeunit 1ps;
  timeprecision 1fs;
  import nsk_tb_pkg::*;

  // ===========================================================================
  // Build
  // ===========================================================================

`ifdef NSK_SMALL_BUILD
  localparam int NUM_PORTS    = 11;
  localparam int NUM_DOMAINS  = 4;
  localparam int REPLY_WORDS  = 512;
  localparam int REPLY_WINDOW = 32;
`else
  localparam int NUM_PORTS    = 47;
  localparam int NUM_DOMAINS  = 8;
  localparam int REPLY_WORDS  = 2048;
  localparam int REPLY_WINDOW = 32;
`endif

  // ===========================================================================
  // Clocks, control and pins
  // ===========================================================================

  logic clk_core;
  logic clk_helper;

  nsk_tb_clocks clocks (
    .clk_core  (clk_core),
    .clk_helper(clk_helper)
  );

  nsk_tb_ctl_if bus (
    .clk_core  (clk_core),
    .clk_helper(clk_helper)
  );

  logic                            up_rx_clk;
  logic                            up_rx_lock;
  logic [39:0]                     up_rx_word;
  logic                            up_rx_bitslip;
  logic [39:0]                     up_tx_word;
  logic [7:0]                      up_tx_fine;

  logic [NUM_PORTS-1:0]            dn_rx_clk;
  logic [NUM_PORTS-1:0]            dn_rx_lock;
  logic [NUM_PORTS-1:0][39:0]      dn_rx_word;
  logic [NUM_PORTS-1:0]            dn_rx_bitslip;
  logic [NUM_PORTS-1:0][39:0]      dn_tx_word;
  logic [NUM_PORTS-1:0][7:0]       dn_tx_fine;

  // ===========================================================================
  // Hub
  // ===========================================================================

  // A synthesized netlist has no parameters left, so NSK_GATE drops the list
  nsk_top
`ifndef NSK_GATE
  #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_DOMAINS (NUM_DOMAINS),
    .REPLY_WORDS (REPLY_WORDS),
    .REPLY_WINDOW(REPLY_WINDOW)
  )
`endif
  dut (
    .clk_core     (clk_core),
    .rst_core_n   (bus.rst_core_n),
    .clk_helper   (clk_helper),
    .rst_helper_n (bus.rst_helper_n),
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
    .PSEL         (bus.PSEL),
    .PENABLE      (bus.PENABLE),
    .PWRITE       (bus.PWRITE),
    .PADDR        (bus.PADDR),
    .PWDATA       (bus.PWDATA),
    .PSTRB        (bus.PSTRB),
    .PPROT        (bus.PPROT),
    .PRDATA       (bus.PRDATA),
    .PREADY       (bus.PREADY),
    .PSLVERR      (bus.PSLVERR),
    .irq          (bus.irq)
  );

  // ===========================================================================
  // SerDes models
  // ===========================================================================

  nsk_tb_serdes_rx up_rx (
    .lane      (NUM_PORTS),
    .rx_clk    (up_rx_clk),
    .rx_lock   (up_rx_lock),
    .rx_word   (up_rx_word),
    .rx_bitslip(up_rx_bitslip)
  );

  nsk_tb_serdes_tx up_tx (
    .lane    (NUM_PORTS),
    .clk_core(clk_core),
    .tx_word (up_tx_word),
    .tx_fine (up_tx_fine)
  );

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic        rx_clk;
    logic        rx_lock;
    logic [39:0] rx_word;

    assign dn_rx_clk[p]  = rx_clk;
    assign dn_rx_lock[p] = rx_lock;
    assign dn_rx_word[p] = rx_word;

    nsk_tb_serdes_rx rx (
      .lane      (p),
      .rx_clk    (rx_clk),
      .rx_lock   (rx_lock),
      .rx_word   (rx_word),
      .rx_bitslip(dn_rx_bitslip[p])
    );

    nsk_tb_serdes_tx tx (
      .lane    (p),
      .clk_core(clk_core),
      .tx_word (dn_tx_word[p]),
      .tx_fine (dn_tx_fine[p])
    );
  end

  // ===========================================================================
  // Test selection and closing line
  // ===========================================================================

  nsk_tb_env  env;
  nsk_tb_test test;

  task automatic finish();
    $display("checks of %s: %0d passed, %0d failed", test_name, passed, failed);
    $finish;
  endtask

  initial begin
    int seed;
    bus.rst_core_n   = 1'b0;
    bus.rst_helper_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    env = new(NUM_PORTS, NUM_DOMAINS, REPLY_WINDOW, bus);
    case (test_name)
      "top_latency": begin
        nsk_test_latency latency_test;
        latency_test = new(env);
        test = latency_test;
      end
      "top_forward": begin
        nsk_test_forward forward_test;
        forward_test = new(env);
        test = forward_test;
      end
      "top_reset": begin
        nsk_test_reset reset_test;
        reset_test = new(env);
        test = reset_test;
      end
      "top_smoke": begin
        nsk_test_smoke smoke_test;
        smoke_test = new(env);
        test = smoke_test;
      end
      default: begin
`ifdef NSK_TOP_TESTS
        test = make_top_test(test_name, env);
`ifdef NSK_TOP_CAL_TESTS
        if (test == null) test = make_top_cal_test(test_name, env);
`endif
`endif
        if (test == null) begin
          void'(check(0, $sformatf("no test named %s", test_name)));
          finish();
        end
      end
    endcase
    note($sformatf("%s, seed %0d, %0d ports", test_name, seed, NUM_PORTS));
    test.run();
    finish();
  end

  // ===========================================================================
  // Upstream frames taken by the core
  // ===========================================================================

  // The hub takes a frame from its parent only while its upstream lane is
  // UP, so a frame that passes CRC at the pins in ALIGN, PHASE or CHECK is
  // not taken. The slow-control checkers follow the frames the lane passes
  // on. A netlist keeps no such names, and there they follow the pins.
`ifndef NSK_GATE
  initial begin
    while (!env_ready) #(1000.0);
    monitor.core_view = 1;
  end

  always @(posedge clk_core) begin
    if (env_ready && monitor.core_view && dut.up_rx.eof && dut.up_rx.crc_ok) begin
      monitor.core_frame(NUM_PORTS, int'(dut.up_rx.dn.kind), dut.up_rx.dn.payload, int'(dut.up_rx.dn.credit),
                         core_cycle);
    end
  end
`endif

  // ===========================================================================
  // Cycle watchdog
  // ===========================================================================

  longint watchdog_cycles;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
  end

  always @(posedge clk_core) begin
    if (core_cycle > watchdog_cycles) begin
      void'(check(0, $sformatf("watchdog: %0d core cycles", watchdog_cycles)));
      finish();
    end
  end
endmodule
// verilator coverage_on
