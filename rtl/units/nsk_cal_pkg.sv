// =============================================================================
// nsk_cal_pkg.sv : calibration constants and sequencer states
// =============================================================================

package nsk_cal_pkg;
  import nsk_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  // verilog_format: off
  localparam int STEP_LOG2      = 4;
  localparam int STEPS          = 1 << STEP_LOG2;
  localparam int FRAC_W         = 4;
  localparam int ACC_W          = RTT_W + STEP_LOG2 + FRAC_W + 2;
  localparam int CYCLE_W        = 16;
  localparam int TIMER_W        = 16;
  localparam int DELAY_W        = EQ_DEPTH_W + 1 + FINE_W;
  localparam int FINE_TOP       = FINE_STEPS - STEPS;
  localparam int LEAD_FRAMES    = EQ_CAL_LEAD;
  localparam int SETTLE_UPDATES = 3;
  localparam int PHASE_FX_W     = SUBCYCLE_W + 1 + FRAC_W;

  localparam logic [TIMER_W-1:0] ECHO_TIMEOUT   = 16'd4096;
  localparam logic [TIMER_W-1:0] SETTLE_TIMEOUT = 16'd65535;
  // verilog_format: on

  // ===========================================================================
  // Sequencer states
  // ===========================================================================

  typedef enum logic [3:0] {
    CAL_IDLE        = 4'd0,
    CAL_PUSH        = 4'd1,
    CAL_APPLY       = 4'd2,
    CAL_SETTLE      = 4'd3,
    CAL_REQUEST     = 4'd4,
    CAL_LAUNCH      = 4'd5,
    CAL_REPLY       = 4'd6,
    CAL_CONVERT     = 4'd7,
    CAL_ACCUM       = 4'd8,
    CAL_FINISH_CALC = 4'd9,
    CAL_FINISH_PUSH = 4'd10,
    CAL_FINAL_APPLY = 4'd11,
    CAL_DONE        = 4'd12
  } cal_state_e;

endpackage
