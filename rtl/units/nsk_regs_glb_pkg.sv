// =============================================================================
// nsk_regs_glb_pkg.sv : global register indices and widths
// =============================================================================

package nsk_regs_glb_pkg;

  // ===========================================================================
  // Register indices
  // ===========================================================================

  localparam logic [5:0] R_ID = 6'd0;
  localparam logic [5:0] R_BUILD = 6'd1;
  localparam logic [5:0] R_IRQ_STATUS = 6'd2;
  localparam logic [5:0] R_IRQ_ENABLE = 6'd3;
  localparam logic [5:0] R_LINK_CTRL = 6'd4;
  localparam logic [5:0] R_FC_CTRL = 6'd5;
  localparam logic [5:0] R_FENCE_THRESH = 6'd6;
  localparam logic [5:0] R_VOTE_REPAIRS = 6'd7;
  localparam logic [5:0] R_TIME_CTRL = 6'd8;
  localparam logic [5:0] R_TIME_STATUS = 6'd9;
  localparam logic [5:0] R_TIME_COUNT_LO = 6'd10;
  localparam logic [5:0] R_TIME_COUNT_HI = 6'd11;
  localparam logic [5:0] R_TIME_MISMATCHES = 6'd12;
  localparam logic [5:0] R_UPSET_STATUS = 6'd13;
  localparam logic [5:0] R_VOTE_FATALS = 6'd14;
  localparam logic [5:0] R_TQ_FIRE_LO = 6'd16;
  localparam logic [5:0] R_TQ_FIRE_HI = 6'd17;
  localparam logic [5:0] R_TQ_CMD = 6'd18;
  localparam logic [5:0] R_TQ_STATUS = 6'd19;
  localparam logic [5:0] R_TQ_REJECTS = 6'd20;
  localparam logic [5:0] R_TQ_LATES = 6'd21;
  localparam logic [5:0] R_TQ_FIRED = 6'd22;
  localparam logic [5:0] R_DDMTD_OFFSET = 6'd24;
  localparam logic [5:0] R_CAL_CTRL = 6'd25;
  localparam logic [5:0] R_CAL_STATUS = 6'd26;
  localparam logic [5:0] R_CAL_TARGET = 6'd27;
  localparam logic [5:0] R_CAL_PORTS_LO = 6'd28;
  localparam logic [5:0] R_CAL_PORTS_HI = 6'd29;
  localparam logic [5:0] R_EQ_PORT = 6'd32;
  localparam logic [5:0] R_EQ_FRAME_LO = 6'd33;
  localparam logic [5:0] R_EQ_FRAME_HI = 6'd34;
  localparam logic [5:0] R_EQ_SETTING = 6'd35;
  localparam logic [5:0] R_POOL_CELLS = 6'd37;
  localparam logic [5:0] R_SC_TIMEOUT = 6'd38;
  localparam logic [5:0] R_SC_STATUS = 6'd39;
  localparam logic [5:0] R_SC_TIMEOUTS = 6'd40;
  localparam logic [5:0] R_SC_LINK_DOWNS = 6'd41;
  localparam logic [5:0] R_SC_REJECTS = 6'd42;
  localparam logic [5:0] R_SC_STALE = 6'd43;
  localparam logic [5:0] R_UP_CMD_DROPS = 6'd44;
  localparam logic [5:0] R_EQ_STEP = 6'd45;

  // ===========================================================================
  // Widths
  // ===========================================================================

  localparam int NUM_IRQ = 15;

  // Fine code, parity and depth, packed without the gaps of EQ_SETTING
  localparam int EQ_SETTING_W = nsk_pkg::FINE_W + 1 + nsk_pkg::EQ_DEPTH_W;

endpackage
