// =============================================================================
// nsk_tb_serdes_tx.sv : serializer and interpolator model of one lane
// =============================================================================

// verilator coverage_off

module nsk_tb_serdes_tx (
  input int          lane,
  input logic        clk_core,
  input logic [39:0] tx_word,
  input logic [7:0]  tx_fine
);
  timeunit 1ps;
  timeprecision 1fs;
  import nsk_tb_pkg::*;

  // Sampled at the falling edge: the word and code presented at the last
  // rising edge, whose time sets the launch
  always @(negedge clk_core) begin
    realtime launch;
    if (env_ready) begin
      launch = rise_time[core_cycle%RING] + D_SER + real'(tx_fine) * T_STEP;
      tx_fiber[lane].send($isunknown(tx_word) ? 40'h0 : tx_word, launch);
      tx_fine_seen[lane] = tx_fine;
      monitor.tx_word(lane, tx_word, core_cycle);
    end
  end
endmodule
// verilator coverage_on
