// =============================================================================
// nsk_tb_clocks.sv : core clock and helper PLL model
// =============================================================================

// verilator coverage_off

module nsk_tb_clocks (
  output logic clk_core,
  output logic clk_helper
);
  timeunit 1ps;
  timeprecision 1fs;
  import nsk_tb_pkg::*;

  realtime core_jitter;
  realtime helper_jitter;
  realtime core_start;
  realtime helper_phase;

  function automatic realtime jitter(realtime amplitude);
    if (amplitude <= 0.0) return 0.0;
    return (real'($urandom_range(2000, 0)) / 1000.0 - 1.0) * amplitude;
  endfunction

  // Board PLL, one update per core cycle. The reference is unwrapped, so a
  // parent move by whole words leaves the core phase where it is.
  realtime pll_last_phase;
  bit      pll_started;
  real     pll_gain;

  function automatic realtime wrapped(realtime t);
    realtime result;
    result = t - T_CORE * $floor(t / T_CORE);
    if (result > T_CORE / 2.0) result -= T_CORE;
    return result;
  endfunction

  function automatic void pll_update();
    realtime phase;
    if (!nsk_tb_board_pll::enabled || !nsk_tb_board_pll::running || rx_fiber.size() == 0) return;
    phase = nsk_tb_board_pll::parent_launch + rx_fiber[rx_fiber.size()-1].delay;
    if (!pll_started) begin
      pll_started    = 1;
      pll_last_phase = phase;
    end
    nsk_tb_board_pll::reference_phase += wrapped(phase - pll_last_phase);
    pll_last_phase = phase;
    nsk_tb_board_pll::core_offset +=
        pll_gain * (nsk_tb_board_pll::reference_phase - nsk_tb_board_pll::core_offset);
  endfunction

  initial begin
    int pll_on;
    int khz;
    pll_started = 0;
    if ($value$plusargs("board_pll=%d", pll_on)) nsk_tb_board_pll::enabled = pll_on != 0;
    if ($value$plusargs("board_pll_khz=%d", khz)) nsk_tb_board_pll::bandwidth_hz = real'(khz) * 1.0e3;
    pll_gain = 1.0 - $exp(-2.0 * 3.14159265358979 * nsk_tb_board_pll::bandwidth_hz * T_CORE * 1.0e-12);
  end

  // Edges sit on an ideal grid plus bounded random jitter, so the phase
  // never drifts. The board PLL moves the grid by core_offset.
  initial begin
    int      jitter_ps;
    longint  half;
    realtime target;
    core_jitter = 0.0;
    if ($value$plusargs("core_jitter_ps=%d", jitter_ps)) core_jitter = real'(jitter_ps);
    core_start = 1000.0 + real'($urandom_range(12499, 0));
    clk_core   = 1'b0;
    half       = 0;
    forever begin
      target = core_start + real'(half) * T_CORE / 2.0 + nsk_tb_board_pll::core_offset + jitter(core_jitter);
      if (target > $realtime) #(target - $realtime);
      if (half % 2 == 0) begin
        pll_update();
        core_cycle++;
        rise_time[core_cycle%RING] = $realtime;
        clk_core = 1'b1;
      end else begin
        fall_time[core_cycle%RING] = $realtime;
        clk_core = 1'b0;
      end
      half++;
    end
  end

  // Helper PLL: exactly 239/240 of the core frequency, locked to its phase
  initial begin
    int      jitter_ps;
    longint  half;
    realtime target;
    helper_jitter = 0.0;
    if ($value$plusargs("helper_jitter_ps=%d", jitter_ps)) helper_jitter = real'(jitter_ps);
    helper_phase = real'($urandom_range(12499, 0));
    clk_helper   = 1'b0;
    half         = 0;
    #(1.0);
    forever begin
      target = 1000.0 + helper_phase + real'(half) * T_HELPER / 2.0 + jitter(helper_jitter);
      if (target > $realtime) #(target - $realtime);
      clk_helper = half % 2 == 0;
      half++;
    end
  end
endmodule
// verilator coverage_on
