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

  int       code;
  int       last_code;
  bit       started = 0;
  tb_word_t held;
  bit       holding = 0;

  initial begin
    int carry_on;
    if ($value$plusargs("cdr_slip=%d", carry_on) && carry_on != 0) nsk_tb_interpolator::carry_model = 1;
  end

  // With the carry model the word is held for one cycle, until the next
  // launch shows whether it is cut or followed by a gap
  function automatic void serialize(logic [39:0] data, realtime launch);
    if (!nsk_tb_interpolator::carry_model) begin
      if (holding) tx_fiber[lane].send(held.data, held.t_start);
      holding = 0;
      tx_fiber[lane].send(data, launch);
      return;
    end
    if (holding && launch < held.t_start + T_CORE / 2.0) begin
      held.data    = data;
      held.t_start = launch;
      return;
    end
    if (holding) begin
      tx_fiber[lane].send(held.data, held.t_start);
      if (launch > held.t_start + 1.5 * T_CORE) tx_fiber[lane].send(held.data, held.t_start + T_CORE);
    end
    held.data    = data;
    held.t_start = launch;
    holding      = 1;
  endfunction

  // Sampled at the falling edge: the word and code presented at the last
  // rising edge, whose time sets the launch. At a code change the word of
  // that cycle leaves with the new code, and bits already serialized keep the
  // old delay.
  always @(negedge clk_core) begin
    realtime launch;
    if (env_ready) begin
      code = nsk_tb_interpolator::code_at_serializer(lane, $isunknown(tx_fine) ? 0 : int'(tx_fine));
      if (started && code != last_code) nsk_tb_interpolator::note_change(lane, core_cycle, last_code, code);
      started   = 1;
      last_code = code;
      launch = rise_time[core_cycle%RING] + D_SER + real'(code) * T_STEP;
      serialize($isunknown(tx_word) ? 40'h0 : tx_word, launch);
      tx_fine_seen[lane] = tx_fine;
      monitor.tx_word(lane, tx_word, core_cycle);
    end
  end
endmodule
// verilator coverage_on
