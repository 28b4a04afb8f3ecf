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

  // Edges sit on an ideal grid plus bounded random jitter, so the phase
  // never drifts.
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
      target = core_start + real'(half) * T_CORE / 2.0 + jitter(core_jitter);
      if (target > $realtime) #(target - $realtime);
      if (half % 2 == 0) begin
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
