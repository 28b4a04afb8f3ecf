// =============================================================================
// nsk_regs_glb_settings.sv : voted global settings
// =============================================================================

module nsk_regs_glb_settings
  import nsk_pkg::*;
  import nsk_regs_glb_pkg::*;
#(
    parameter int          NUM_PORTS        = nsk_pkg::LARGE_NUM_PORTS,
    parameter logic [11:0] RESET_POOL_CELLS = 12'd888
) (
    input logic clk,
    input logic rst_n,

    // Decoded write
    input logic        wr,
    input logic [ 5:0] index,
    input logic [31:0] wr_value,

    // Voted values
    output logic [      NUM_IRQ-1:0] irq_enable,
    output logic [             15:0] link,
    output logic [              1:0] pos_limit,
    output logic [             15:0] fence_thresh,
    output logic [              1:0] time_ctrl,
    output logic [FRAME_COUNT_W-1:0] tq_fire,
    output cmd_t                     tq_cmd,
    output logic [      PHASE_W-1:0] ddmtd_offset,
    output logic [        RTT_W-1:0] cal_target,
    output logic [   CAL_FRAC_W-1:0] cal_target_frac,
    output logic [    NUM_PORTS-1:0] cal_ports,
    output logic [   PORT_IDX_W-1:0] eq_port,
    output logic [FRAME_COUNT_W-1:0] eq_frame,
    output logic [ EQ_SETTING_W-1:0] eq_setting,
    output logic [             11:0] pool_cells,
    output logic [             19:0] sc_timeout,
    output logic [     EQ_SIZE_W-1:0] eq_size,
    output logic [  EQ_SPACING_W-1:0] eq_spacing,

    // Upsets of any copy
    output logic upset,
    output logic upset_fatal
);

  // ===========================================================================
  // Reset values
  // ===========================================================================

  localparam logic [7:0] LOCK_GOOD_RESET = 8'd8;
  localparam logic [7:0] LOSS_BAD_RESET = 8'd4;
  localparam logic [7:0] LOSS_BAD_MIN = 8'd3;
  localparam logic [1:0] POS_LIMIT_RESET = 2'd1;
  localparam logic [15:0] FENCE_RESET = 16'd0;
  localparam logic [RTT_W-1:0] CAL_TARGET_RESET = RTT_W'(16384);
  localparam logic [19:0] SC_TIMEOUT_RESET = 20'd8000;
  localparam logic [63:0] PORTS_VALID = 64'((65'd1 << NUM_PORTS) - 1);

  // ===========================================================================
  // Voted settings
  // ===========================================================================

  localparam int V_IRQ_ENABLE = 0;
  localparam int V_LINK = 1;
  localparam int V_POS_LIMIT = 2;
  localparam int V_FENCE_THRESH = 3;
  localparam int V_TIME_CTRL = 4;
  localparam int V_TQ_FIRE = 5;
  localparam int V_TQ_CMD = 6;
  localparam int V_DDMTD_OFFSET = 7;
  localparam int V_CAL_TARGET = 8;
  localparam int V_CAL_PORTS = 9;
  localparam int V_EQ_PORT = 10;
  localparam int V_EQ_FRAME = 11;
  localparam int V_EQ_SETTING = 12;
  localparam int V_POOL_CELLS = 13;
  localparam int V_SC_TIMEOUT = 14;
  localparam int V_EQ_STEP = 15;
  localparam int NUM_VOTED = 16;
  localparam int EQ_STEP_W = EQ_SPACING_W + EQ_SIZE_W;

  logic [    NUM_VOTED-1:0] voted_mismatch;
  logic [    NUM_VOTED-1:0] voted_fatal;

  logic [             15:0] link_d;
  logic [FRAME_COUNT_W-1:0] tq_fire_d;
  logic [             63:0] cal_ports_q;
  logic [    NUM_PORTS-1:0] cal_ports_d;
  logic [FRAME_COUNT_W-1:0] eq_frame_d;
  logic [     EQ_STEP_W-1:0] eq_step_d;

  // LOSS_BAD below 3 is stored as 3, so that the empty frame lost at a
  // downward carry and one error in the next frame never take a lane down
  assign link_d = {(wr_value[15:8] < LOSS_BAD_MIN) ? LOSS_BAD_MIN : wr_value[15:8], wr_value[7:0]};

  // SIZE 0 is stored as 1 and SPACING below 128 as 128
  assign eq_step_d = {
    (wr_value[31:16] < 16'(EQ_SPACING_MIN)) ? 16'(EQ_SPACING_MIN) : wr_value[31:16],
    (wr_value[1:0] == 2'd0) ? 2'd1 : wr_value[1:0]
  };

  assign tq_fire_d = (index == R_TQ_FIRE_HI) ? {wr_value[15:0], tq_fire[31:0]}
                                             : {tq_fire[47:32], wr_value};
  assign eq_frame_d = (index == R_EQ_FRAME_HI) ? {wr_value[15:0], eq_frame[31:0]}
                                               : {eq_frame[47:32], wr_value};
  assign cal_ports_d = NUM_PORTS'((index == R_CAL_PORTS_HI) ? {wr_value, cal_ports_q[31:0]}
                                                          : {cal_ports_q[63:32], wr_value});

  nsk_tmr_reg #(
      .WIDTH      (NUM_IRQ),
      .RESET_VALUE('0)
  ) u_irq_enable (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_IRQ_ENABLE),
      .d            (wr_value[NUM_IRQ-1:0]),
      .q            (irq_enable),
      .mismatch     (voted_mismatch[V_IRQ_ENABLE]),
      .uncorrectable(voted_fatal[V_IRQ_ENABLE])
  );

  nsk_tmr_reg #(
      .WIDTH      (16),
      .RESET_VALUE({LOSS_BAD_RESET, LOCK_GOOD_RESET})
  ) u_link (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_LINK_CTRL),
      .d            (link_d),
      .q            (link),
      .mismatch     (voted_mismatch[V_LINK]),
      .uncorrectable(voted_fatal[V_LINK])
  );

  nsk_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE(POS_LIMIT_RESET)
  ) u_pos_limit (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_FC_CTRL),
      .d            (wr_value[1:0]),
      .q            (pos_limit),
      .mismatch     (voted_mismatch[V_POS_LIMIT]),
      .uncorrectable(voted_fatal[V_POS_LIMIT])
  );

  nsk_tmr_reg #(
      .WIDTH      (16),
      .RESET_VALUE(FENCE_RESET)
  ) u_fence_thresh (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_FENCE_THRESH),
      .d            (wr_value[15:0]),
      .q            (fence_thresh),
      .mismatch     (voted_mismatch[V_FENCE_THRESH]),
      .uncorrectable(voted_fatal[V_FENCE_THRESH])
  );

  // Auto-resync in bit 1, auto-sync in bit 0
  nsk_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE(2'b01)
  ) u_time_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_TIME_CTRL),
      .d            (wr_value[2:1]),
      .q            (time_ctrl),
      .mismatch     (voted_mismatch[V_TIME_CTRL]),
      .uncorrectable(voted_fatal[V_TIME_CTRL])
  );

  nsk_tmr_reg #(
      .WIDTH      (FRAME_COUNT_W),
      .RESET_VALUE('0)
  ) u_tq_fire (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && (index == R_TQ_FIRE_LO || index == R_TQ_FIRE_HI)),
      .d            (tq_fire_d),
      .q            (tq_fire),
      .mismatch     (voted_mismatch[V_TQ_FIRE]),
      .uncorrectable(voted_fatal[V_TQ_FIRE])
  );

  nsk_tmr_reg #(
      .WIDTH      (CMD_W),
      .RESET_VALUE('0)
  ) u_tq_cmd (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_TQ_CMD),
      .d            (wr_value[CMD_W-1:0]),
      .q            (tq_cmd),
      .mismatch     (voted_mismatch[V_TQ_CMD]),
      .uncorrectable(voted_fatal[V_TQ_CMD])
  );

  nsk_tmr_reg #(
      .WIDTH      (PHASE_W),
      .RESET_VALUE('0)
  ) u_ddmtd_offset (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_DDMTD_OFFSET),
      .d            (wr_value[PHASE_W-1:0]),
      .q            (ddmtd_offset),
      .mismatch     (voted_mismatch[V_DDMTD_OFFSET]),
      .uncorrectable(voted_fatal[V_DDMTD_OFFSET])
  );

  nsk_tmr_reg #(
      .WIDTH      (CAL_FRAC_W + RTT_W),
      .RESET_VALUE({CAL_FRAC_W'(0), CAL_TARGET_RESET})
  ) u_cal_target (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_CAL_TARGET),
      .d            (wr_value[CAL_FRAC_W+RTT_W-1:0]),
      .q            ({cal_target_frac, cal_target}),
      .mismatch     (voted_mismatch[V_CAL_TARGET]),
      .uncorrectable(voted_fatal[V_CAL_TARGET])
  );

  nsk_tmr_reg #(
      .WIDTH      (NUM_PORTS),
      .RESET_VALUE(PORTS_VALID[NUM_PORTS-1:0])
  ) u_cal_ports (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && (index == R_CAL_PORTS_LO || index == R_CAL_PORTS_HI)),
      .d            (cal_ports_d),
      .q            (cal_ports_q[NUM_PORTS-1:0]),
      .mismatch     (voted_mismatch[V_CAL_PORTS]),
      .uncorrectable(voted_fatal[V_CAL_PORTS])
  );

  assign cal_ports_q[63:NUM_PORTS] = '0;
  assign cal_ports = cal_ports_q[NUM_PORTS-1:0];

  nsk_tmr_reg #(
      .WIDTH      (PORT_IDX_W),
      .RESET_VALUE('0)
  ) u_eq_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_EQ_PORT),
      .d            (wr_value[PORT_IDX_W-1:0]),
      .q            (eq_port),
      .mismatch     (voted_mismatch[V_EQ_PORT]),
      .uncorrectable(voted_fatal[V_EQ_PORT])
  );

  nsk_tmr_reg #(
      .WIDTH      (FRAME_COUNT_W),
      .RESET_VALUE('0)
  ) u_eq_frame (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && (index == R_EQ_FRAME_LO || index == R_EQ_FRAME_HI)),
      .d            (eq_frame_d),
      .q            (eq_frame),
      .mismatch     (voted_mismatch[V_EQ_FRAME]),
      .uncorrectable(voted_fatal[V_EQ_FRAME])
  );

  // Fine code, parity and depth
  nsk_tmr_reg #(
      .WIDTH      (EQ_SETTING_W),
      .RESET_VALUE('0)
  ) u_eq_setting (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_EQ_SETTING),
      .d            ({wr_value[23:16], wr_value[8], wr_value[5:0]}),
      .q            (eq_setting),
      .mismatch     (voted_mismatch[V_EQ_SETTING]),
      .uncorrectable(voted_fatal[V_EQ_SETTING])
  );

  nsk_tmr_reg #(
      .WIDTH      (12),
      .RESET_VALUE(RESET_POOL_CELLS)
  ) u_pool_cells (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_POOL_CELLS),
      .d            (wr_value[11:0]),
      .q            (pool_cells),
      .mismatch     (voted_mismatch[V_POOL_CELLS]),
      .uncorrectable(voted_fatal[V_POOL_CELLS])
  );

  nsk_tmr_reg #(
      .WIDTH      (20),
      .RESET_VALUE(SC_TIMEOUT_RESET)
  ) u_sc_timeout (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_SC_TIMEOUT),
      .d            (wr_value[19:0]),
      .q            (sc_timeout),
      .mismatch     (voted_mismatch[V_SC_TIMEOUT]),
      .uncorrectable(voted_fatal[V_SC_TIMEOUT])
  );

  nsk_tmr_reg #(
      .WIDTH      (EQ_STEP_W),
      .RESET_VALUE({16'(EQ_SPACING_RESET), 2'(EQ_SIZE_RESET)})
  ) u_eq_step (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_EQ_STEP),
      .d            (eq_step_d),
      .q            ({eq_spacing, eq_size}),
      .mismatch     (voted_mismatch[V_EQ_STEP]),
      .uncorrectable(voted_fatal[V_EQ_STEP])
  );

  assign upset       = |(voted_mismatch & ~voted_fatal);
  assign upset_fatal = |voted_fatal;

endmodule
