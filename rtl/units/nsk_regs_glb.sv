// =============================================================================
// nsk_regs_glb.sv : global registers, interrupts and software commands
// =============================================================================

module nsk_regs_glb
  import nsk_pkg::*;
#(
    parameter int          NUM_PORTS        = nsk_pkg::LARGE_NUM_PORTS,
    parameter int          NUM_DOMAINS      = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter logic [11:0] RESET_POOL_CELLS = 12'd888
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic        access,
    input  logic        write,
    input  logic [ 5:0] index,
    input  logic [31:0] wdata,
    input  logic [31:0] wmask,
    output logic [31:0] rdata,
    output logic        mapped,

    // Upsets of the voted registers in the port and domain blocks
    input logic port_upset,
    input logic port_upset_fatal,
    input logic dom_upset,
    input logic dom_upset_fatal,

    output logic irq,

    // Settings and software commands
    output glb_cfg_t                       glb_cfg,
    output logic                           time_sync,
    output logic                           tq_push,
    output timed_cmd_t                     tq_entry,
    output logic                           cal_start,
    output logic       [    NUM_PORTS-1:0] cal_ports,
    output logic                           eq_push,
    output logic       [   PORT_IDX_W-1:0] eq_port,
    output logic       [FRAME_COUNT_W-1:0] eq_frame,
    output logic       [   EQ_DEPTH_W-1:0] eq_depth,
    output logic                           eq_parity,
    output logic       [       FINE_W-1:0] eq_fine,

    nsk_stat_if.regs stat
);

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
  localparam logic [5:0] R_REPLY_PACE = 6'd36;
  localparam logic [5:0] R_POOL_CELLS = 6'd37;
  localparam logic [5:0] R_SC_TIMEOUT = 6'd38;
  localparam logic [5:0] R_SC_STATUS = 6'd39;
  localparam logic [5:0] R_SC_TIMEOUTS = 6'd40;
  localparam logic [5:0] R_SC_LINK_DOWNS = 6'd41;
  localparam logic [5:0] R_SC_REJECTS = 6'd42;
  localparam logic [5:0] R_SC_STALE = 6'd43;
  localparam logic [5:0] R_UP_CMD_DROPS = 6'd44;

  // ===========================================================================
  // Constants and reset values
  // ===========================================================================

  localparam logic [31:0] ID_VALUE = 32'h4E53_4B01;
  localparam int NUM_IRQ = 15;
  localparam int COUNT_W = 16;
  localparam logic [7:0] LOCK_GOOD_RESET = 8'd8;
  localparam logic [7:0] LOSS_BAD_RESET = 8'd4;
  localparam logic [1:0] POS_LIMIT_RESET = 2'd1;
  localparam logic [15:0] FENCE_RESET = 16'd0;
  localparam logic [RTT_W-1:0] CAL_TARGET_RESET = RTT_W'(16384);
  localparam logic [19:0] SC_TIMEOUT_RESET = 20'd8000;
  localparam logic [5:0] REPLY_PACE_RESET = 6'd2;
  localparam logic [63:0] PORTS_VALID = 64'((65'd1 << NUM_PORTS) - 1);

  logic wr;
  logic rd;

  assign wr = access && write;
  assign rd = access && !write;

  // Byte lanes not strobed keep the value read from the addressed register
  logic [31:0] wr_value;

  assign wr_value = (rdata & ~wmask) | (wdata & wmask);

  function automatic logic set_bit(input logic [4:0] position);
    return wdata[position] && wmask[position];
  endfunction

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
  localparam int V_REPLY_PACE = 13;
  localparam int V_POOL_CELLS = 14;
  localparam int V_SC_TIMEOUT = 15;
  localparam int NUM_VOTED = 16;

  localparam int EQ_SETTING_W = FINE_W + 1 + EQ_DEPTH_W;

  logic [    NUM_VOTED-1:0] voted_mismatch;
  logic [    NUM_VOTED-1:0] voted_fatal;

  logic [      NUM_IRQ-1:0] irq_enable;
  logic [             15:0] link_q;
  logic [              1:0] pos_limit_q;
  logic [             15:0] fence_thresh_q;
  logic [              1:0] time_ctrl_q;
  logic [FRAME_COUNT_W-1:0] tq_fire_q;
  logic [FRAME_COUNT_W-1:0] tq_fire_d;
  cmd_t                     tq_cmd_q;
  logic [      PHASE_W-1:0] ddmtd_offset_q;
  logic [        RTT_W-1:0] cal_target_q;
  logic [             63:0] cal_ports_q;
  logic [    NUM_PORTS-1:0] cal_ports_d;
  logic [   PORT_IDX_W-1:0] eq_port_q;
  logic [FRAME_COUNT_W-1:0] eq_frame_q;
  logic [FRAME_COUNT_W-1:0] eq_frame_d;
  logic [ EQ_SETTING_W-1:0] eq_setting_q;
  logic [              5:0] reply_pace_q;
  logic [             11:0] pool_cells_q;
  logic [             19:0] sc_timeout_q;
  logic [             31:0] eq_setting_word;

  assign tq_fire_d = (index == R_TQ_FIRE_HI) ? {wr_value[15:0], tq_fire_q[31:0]}
                                             : {tq_fire_q[47:32], wr_value};
  assign eq_frame_d = (index == R_EQ_FRAME_HI) ? {wr_value[15:0], eq_frame_q[31:0]}
                                               : {eq_frame_q[47:32], wr_value};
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
      .d            (wr_value[15:0]),
      .q            (link_q),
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
      .q            (pos_limit_q),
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
      .q            (fence_thresh_q),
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
      .q            (time_ctrl_q),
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
      .q            (tq_fire_q),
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
      .q            (tq_cmd_q),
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
      .q            (ddmtd_offset_q),
      .mismatch     (voted_mismatch[V_DDMTD_OFFSET]),
      .uncorrectable(voted_fatal[V_DDMTD_OFFSET])
  );

  nsk_tmr_reg #(
      .WIDTH      (RTT_W),
      .RESET_VALUE(CAL_TARGET_RESET)
  ) u_cal_target (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_CAL_TARGET),
      .d            (wr_value[RTT_W-1:0]),
      .q            (cal_target_q),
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

  nsk_tmr_reg #(
      .WIDTH      (PORT_IDX_W),
      .RESET_VALUE('0)
  ) u_eq_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_EQ_PORT),
      .d            (wr_value[PORT_IDX_W-1:0]),
      .q            (eq_port_q),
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
      .q            (eq_frame_q),
      .mismatch     (voted_mismatch[V_EQ_FRAME]),
      .uncorrectable(voted_fatal[V_EQ_FRAME])
  );

  // Fine code, parity and depth, packed without the gaps of the register
  nsk_tmr_reg #(
      .WIDTH      (EQ_SETTING_W),
      .RESET_VALUE('0)
  ) u_eq_setting (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_EQ_SETTING),
      .d            ({wr_value[23:16], wr_value[8], wr_value[5:0]}),
      .q            (eq_setting_q),
      .mismatch     (voted_mismatch[V_EQ_SETTING]),
      .uncorrectable(voted_fatal[V_EQ_SETTING])
  );

  nsk_tmr_reg #(
      .WIDTH      (6),
      .RESET_VALUE(REPLY_PACE_RESET)
  ) u_reply_pace (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_REPLY_PACE),
      .d            (wr_value[5:0]),
      .q            (reply_pace_q),
      .mismatch     (voted_mismatch[V_REPLY_PACE]),
      .uncorrectable(voted_fatal[V_REPLY_PACE])
  );

  nsk_tmr_reg #(
      .WIDTH      (12),
      .RESET_VALUE(RESET_POOL_CELLS)
  ) u_pool_cells (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_POOL_CELLS),
      .d            (wr_value[11:0]),
      .q            (pool_cells_q),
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
      .q            (sc_timeout_q),
      .mismatch     (voted_mismatch[V_SC_TIMEOUT]),
      .uncorrectable(voted_fatal[V_SC_TIMEOUT])
  );

  assign eq_setting_word = {
    8'd0, eq_setting_q[14:7], 7'd0, eq_setting_q[6], 2'd0, eq_setting_q[5:0]
  };

  // Configuration outputs
  assign glb_cfg.lock_good        = link_q[7:0];
  assign glb_cfg.loss_bad         = link_q[15:8];
  assign glb_cfg.pos_limit        = pos_limit_q;
  assign glb_cfg.time_auto_sync   = time_ctrl_q[0];
  assign glb_cfg.time_auto_resync = time_ctrl_q[1];
  assign glb_cfg.fence_thresh     = fence_thresh_q;
  assign glb_cfg.ddmtd_offset     = ddmtd_offset_q;
  assign glb_cfg.cal_target       = cal_target_q;
  assign glb_cfg.sc_timeout       = sc_timeout_q;
  assign glb_cfg.reply_pace       = reply_pace_q;
  assign glb_cfg.pool_cells       = pool_cells_q;

  assign cal_ports           = cal_ports_q[NUM_PORTS-1:0];
  assign tq_entry.fire_frame = tq_fire_q;
  assign tq_entry.cmd        = tq_cmd_q;
  assign eq_port             = eq_port_q;
  assign eq_frame            = eq_frame_q;
  assign eq_fine             = eq_setting_q[EQ_SETTING_W-1:EQ_DEPTH_W+1];
  assign eq_parity           = eq_setting_q[EQ_DEPTH_W];
  assign eq_depth            = eq_setting_q[EQ_DEPTH_W-1:0];

  // ===========================================================================
  // Software commands
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_sync <= 1'b0;
      tq_push   <= 1'b0;
      cal_start <= 1'b0;
      eq_push   <= 1'b0;
    end else begin
      time_sync <= wr && index == R_TIME_CTRL && set_bit(5'd0);
      tq_push   <= wr && index == R_TQ_CMD;
      cal_start <= wr && index == R_CAL_CTRL && set_bit(5'd0);
      eq_push   <= wr && index == R_EQ_SETTING && set_bit(5'd31);
    end
  end

  // ===========================================================================
  // Upsets
  // ===========================================================================

  logic       upset_corrected;
  logic       upset_fatal;
  logic [2:0] corrected_status;
  logic [2:0] fatal_status;
  logic       upset_clear;

  assign upset_clear = wr && index == R_UPSET_STATUS;

  nsk_regs_upset u_upset (
      .clk             (clk),
      .rst_n           (rst_n),
      .glb_upset       (|(voted_mismatch & ~voted_fatal)),
      .glb_upset_fatal (|voted_fatal),
      .dom_upset       (dom_upset),
      .dom_upset_fatal (dom_upset_fatal),
      .port_upset      (port_upset),
      .port_upset_fatal(port_upset_fatal),
      .clear_corrected (upset_clear ? wdata[2:0] & wmask[2:0] : 3'd0),
      .clear_fatal     (upset_clear ? wdata[10:8] & wmask[10:8] : 3'd0),
      .upset_corrected (upset_corrected),
      .upset_fatal     (upset_fatal),
      .corrected_status(corrected_status),
      .fatal_status    (fatal_status),
      .stat            (stat)
  );

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  logic [NUM_IRQ-1:0] irq_status;
  logic [NUM_IRQ-1:0] irq_event;
  logic [NUM_IRQ-1:0] irq_clear;

  assign irq_event = {
    upset_fatal,
    upset_corrected,
    |stat.eq_done,
    |stat.lane_cap_switch,
    stat.sc_timeout,
    |stat.cal_error,
    stat.cal_done,
    |stat.eq_parity_error,
    |stat.eq_cancel,
    |stat.port_autofence,
    |stat.lane_lost,
    stat.phase_moved,
    stat.tq_reject,
    stat.tq_late,
    stat.time_mismatch
  };

  assign irq_clear = (wr && index == R_IRQ_STATUS) ? wdata[NUM_IRQ-1:0] & wmask[NUM_IRQ-1:0] : '0;

  // A new event wins over a clear of the same bit in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_event;
      irq        <= |(irq_status & irq_enable);
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [COUNT_W-1:0] vote_repairs;
  logic [COUNT_W-1:0] vote_fatals;
  logic [COUNT_W-1:0] time_mismatches;
  logic [COUNT_W-1:0] tq_rejects;
  logic [COUNT_W-1:0] tq_lates;
  logic [COUNT_W-1:0] tq_fired;
  logic [COUNT_W-1:0] sc_timeouts;
  logic [COUNT_W-1:0] sc_link_downs;
  logic [COUNT_W-1:0] sc_rejects;
  logic [COUNT_W-1:0] sc_stale;
  logic [COUNT_W-1:0] up_cmd_drops;

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_vote_repairs (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_VOTE_REPAIRS),
      .event_in(upset_corrected),
      .count   (vote_repairs)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_vote_fatals (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_VOTE_FATALS),
      .event_in(upset_fatal),
      .count   (vote_fatals)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_time_mismatches (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_TIME_MISMATCHES),
      .event_in(stat.time_mismatch),
      .count   (time_mismatches)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_tq_rejects (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_TQ_REJECTS),
      .event_in(stat.tq_reject),
      .count   (tq_rejects)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_tq_lates (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_TQ_LATES),
      .event_in(stat.tq_late),
      .count   (tq_lates)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_tq_fired (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_TQ_FIRED),
      .event_in(stat.tq_fired),
      .count   (tq_fired)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_sc_timeouts (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_SC_TIMEOUTS),
      .event_in(stat.sc_timeout),
      .count   (sc_timeouts)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_sc_link_downs (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_SC_LINK_DOWNS),
      .event_in(stat.sc_link_down),
      .count   (sc_link_downs)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_sc_rejects (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_SC_REJECTS),
      .event_in(stat.sc_reject),
      .count   (sc_rejects)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_sc_stale (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_SC_STALE),
      .event_in(stat.sc_stale_reply),
      .count   (sc_stale)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_up_cmd_drops (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_UP_CMD_DROPS),
      .event_in(stat.up_crc_cmd_drop),
      .count   (up_cmd_drops)
  );

  // ===========================================================================
  // Read
  // ===========================================================================

  // The high half of the frame count is held from the read of the low half,
  // so a low-then-high read pair never tears across a carry
  logic [15:0] time_high_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_high_q <= '0;
    end else if (rd && index == R_TIME_COUNT_LO) begin
      time_high_q <= stat.time_count[47:32];
    end
  end

  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    unique case (index)
      R_ID:              rdata = ID_VALUE;
      R_BUILD:           rdata = {16'd0, 8'(NUM_DOMAINS), 8'(NUM_PORTS)};
      R_IRQ_STATUS:      rdata = 32'(irq_status);
      R_IRQ_ENABLE:      rdata = 32'(irq_enable);
      R_LINK_CTRL:       rdata = 32'(link_q);
      R_FC_CTRL:         rdata = 32'(pos_limit_q);
      R_FENCE_THRESH:    rdata = 32'(fence_thresh_q);
      R_VOTE_REPAIRS:    rdata = 32'(vote_repairs);
      R_TIME_CTRL:       rdata = {29'd0, time_ctrl_q, 1'b0};
      R_TIME_STATUS:     rdata = 32'(stat.time_state);
      R_TIME_COUNT_LO:   rdata = stat.time_count[31:0];
      R_TIME_COUNT_HI:   rdata = 32'(time_high_q);
      R_TIME_MISMATCHES: rdata = 32'(time_mismatches);
      R_UPSET_STATUS:    rdata = {21'd0, fatal_status, 5'd0, corrected_status};
      R_VOTE_FATALS:     rdata = 32'(vote_fatals);
      R_TQ_FIRE_LO:      rdata = tq_fire_q[31:0];
      R_TQ_FIRE_HI:      rdata = 32'(tq_fire_q[47:32]);
      R_TQ_CMD:          rdata = 32'(tq_cmd_q);
      R_TQ_STATUS:       rdata = 32'(stat.tq_fill);
      R_TQ_REJECTS:      rdata = 32'(tq_rejects);
      R_TQ_LATES:        rdata = 32'(tq_lates);
      R_TQ_FIRED:        rdata = 32'(tq_fired);
      R_DDMTD_OFFSET:    rdata = 32'(ddmtd_offset_q);
      R_CAL_CTRL:        rdata = '0;
      R_CAL_STATUS:      rdata = 32'(stat.cal_busy);
      R_CAL_TARGET:      rdata = 32'(cal_target_q);
      R_CAL_PORTS_LO:    rdata = cal_ports_q[31:0];
      R_CAL_PORTS_HI:    rdata = cal_ports_q[63:32];
      R_EQ_PORT:         rdata = 32'(eq_port_q);
      R_EQ_FRAME_LO:     rdata = eq_frame_q[31:0];
      R_EQ_FRAME_HI:     rdata = 32'(eq_frame_q[47:32]);
      R_EQ_SETTING:      rdata = eq_setting_word;
      R_REPLY_PACE:      rdata = 32'(reply_pace_q);
      R_POOL_CELLS:      rdata = 32'(pool_cells_q);
      R_SC_TIMEOUT:      rdata = 32'(sc_timeout_q);
      R_SC_STATUS:       rdata = 32'(stat.sc_pool_free);
      R_SC_TIMEOUTS:     rdata = 32'(sc_timeouts);
      R_SC_LINK_DOWNS:   rdata = 32'(sc_link_downs);
      R_SC_REJECTS:      rdata = 32'(sc_rejects);
      R_SC_STALE:        rdata = 32'(sc_stale);
      R_UP_CMD_DROPS:    rdata = 32'(up_cmd_drops);
      default:           mapped = 1'b0;
    endcase
  end

endmodule
