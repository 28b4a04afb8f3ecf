// =============================================================================
// nsk_tb_pkg.sv : top-level testbench models, checkers and tests
// =============================================================================

// Coverage is measured on the RTL alone, so the testbench is compiled
// without coverage points.
// verilator coverage_off

package nsk_tb_pkg;
  timeunit 1ps;
  timeprecision 1fs;

  // ===========================================================================
  // Timing of the models, in ps
  // ===========================================================================

  localparam realtime T_CORE       = 12500.0;
  localparam realtime T_HELPER     = 12500.0 * 240.0 / 239.0;
  localparam realtime T_UI         = 312.5;
  localparam realtime T_STEP       = 12500.0 / 256.0;
  localparam real     PS_PER_METER = 4900.0;

  // Serializer and deserializer delays, common to every link. D_DES runs
  // from the end of a word's last bit to the recovered-clock edge that puts
  // the word on the parallel output.
  localparam realtime D_SER        = 2000.0;
  localparam realtime D_DES        = 3000.0;
  localparam realtime T_CQ         = 20.0;

  localparam int      HUB_LATENCY  = 16;
  localparam int      RING         = 65536;

  localparam int      PATH_RULE    = 0;
  localparam int      PATH_DIRECT  = 1;
  localparam int      PATH_FALL    = 2;

  // ===========================================================================
  // Results
  // ===========================================================================

  longint passed       = 0;
  longint failed       = 0;
  int     print_limit  = 30;
  string  test_name    = "none";

  function automatic bit check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= print_limit) $display("ERROR %0t ps: %s", $realtime, what);
      if (failed == print_limit) $display("ERROR: further errors not printed");
    end
    return ok;
  endfunction

  function automatic void note(string what);
    $display("[%0.3f us] %s", $realtime / 1.0e6, what);
    $fflush();
  endfunction

  // ===========================================================================
  // Core clock history, kept by nsk_tb_clocks
  // ===========================================================================

  // Cycle k starts at rising edge k; fall_time[k] is the falling edge after it
  longint  core_cycle = 0;
  realtime rise_time[RING];
  realtime fall_time[RING];

  function automatic realtime rise_after(realtime t);
    longint k;
    k = core_cycle;
    while (k > 1 && core_cycle - k < RING - 2 && rise_time[(k-1)%RING] > t) k--;
    return rise_time[k%RING];
  endfunction

  // Core cycle whose rising edge takes a word launched at rx_clk edge r.
  // Direct: the first rising edge after r. Falling: the first falling edge
  // after r, then the next rising edge. Rule: the first rising edge at least
  // T/4 after r. Returns -1 if the edge it starts from has not happened yet.
  function automatic longint capture_cycle(realtime r, int path);
    longint k;
    realtime bound;
    k = core_cycle;
    if (path == PATH_FALL) begin
      // Between a rising and its falling edge the newest fall is the one before
      if (fall_time[k%RING] < rise_time[k%RING]) k--;
      if (k < 1 || fall_time[k%RING] <= r) return -1;
      while (k > 1 && core_cycle - k < RING - 2 && fall_time[(k-1)%RING] > r) k--;
      return k + 1;
    end
    bound = path == PATH_RULE ? r + T_CORE / 4.0 : r;
    if (rise_time[k%RING] < bound) return -1;
    while (k > 1 && core_cycle - k < RING - 2 && rise_time[(k-1)%RING] >= bound) k--;
    if (path == PATH_DIRECT && rise_time[k%RING] == r) k++;
    return k;
  endfunction

  // ===========================================================================
  // Models and checkers
  // ===========================================================================

  `include "nsk_tb_frame.svh"
  `include "nsk_tb_link.svh"

  bit            env_ready = 0;
  logic [7:0]    tx_fine_seen[];
  nsk_tb_fiber   rx_fiber[];
  nsk_tb_fiber   tx_fiber[];
  nsk_tb_serdes  serdes[];
  nsk_tb_monitor monitor;

  `include "nsk_tb_endpoint.svh"
  `include "nsk_tb_parent.svh"
  `include "nsk_tb_apb.svh"
  `include "nsk_tb_checkers.svh"
  `include "nsk_tb_regs.svh"
  `include "nsk_tb_env.svh"

  // ===========================================================================
  // Tests
  // ===========================================================================

  `include "tests/nsk_test_latency.svh"
  `include "tests/nsk_test_forward.svh"
  `include "tests/nsk_test_reset.svh"
  `include "tests/nsk_test_smoke.svh"

  // Tests kept outside dv/tb, added by run.sh when present
`ifdef NSK_TOP_TESTS
  `include "nsk_top_tests.svh"
`endif

`ifdef NSK_TOP_CAL_TESTS
`include "nsk_top_cal_tests.svh"
`endif

endpackage
// verilator coverage_on
