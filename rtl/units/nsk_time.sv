// =============================================================================
// nsk_time.sv : frame counter, time messages and timed commands
// =============================================================================

// Placeholder: ports only, outputs tied off

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module nsk_time
  import nsk_pkg::*;
#(
  parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
  parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
  input  logic          clk_core,
  input  logic          rst_core_n,
  nsk_cfg_if.unit       cfg,
  nsk_lane_rx_if.core   up_rx,
  nsk_time_if.time_src  ftime,
  nsk_stat_if.time_src  stat
);

  assign ftime.phase       = 1'b0;
  assign ftime.sel         = 1'b0;
  assign ftime.frame_count = '0;
  assign ftime.count_valid = 1'b0;
  assign ftime.msg_valid   = 1'b0;
  assign ftime.msg         = '0;
  assign ftime.timed_valid = 1'b0;
  assign ftime.timed_cmd   = '0;
  assign ftime.phase_moved = 1'b0;
  assign stat.time_state    = TIME_IDLE;
  assign stat.time_count    = '0;
  assign stat.time_mismatch = 1'b0;
  assign stat.tq_fill       = '0;
  assign stat.tq_reject     = 1'b0;
  assign stat.tq_late       = 1'b0;
  assign stat.tq_fired      = 1'b0;
  assign stat.phase_moved   = 1'b0;

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
