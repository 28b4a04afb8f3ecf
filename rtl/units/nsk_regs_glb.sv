// =============================================================================
// nsk_regs_glb.sv : global registers, interrupts and software commands
// =============================================================================

module nsk_regs_glb
  import nsk_pkg::*;
  import nsk_regs_glb_pkg::*;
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
  // Constants
  // ===========================================================================

  localparam logic [31:0] ID_VALUE = 32'h4E53_4B01;
  localparam int COUNT_W = 16;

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

  logic                     glb_upset;
  logic                     glb_upset_fatal;
  logic [      NUM_IRQ-1:0] irq_enable;
  logic [             15:0] link_q;
  logic [              1:0] pos_limit_q;
  logic [             15:0] fence_thresh_q;
  logic [              1:0] time_ctrl_q;
  logic [FRAME_COUNT_W-1:0] tq_fire_q;
  cmd_t                     tq_cmd_q;
  logic [      PHASE_W-1:0] ddmtd_offset_q;
  logic [        RTT_W-1:0] cal_target_q;
  logic [   CAL_FRAC_W-1:0] cal_target_frac_q;
  logic [             63:0] cal_ports_q;
  logic [   PORT_IDX_W-1:0] eq_port_q;
  logic [FRAME_COUNT_W-1:0] eq_frame_q;
  logic [ EQ_SETTING_W-1:0] eq_setting_q;
  logic [             11:0] pool_cells_q;
  logic [             19:0] sc_timeout_q;
  logic [             31:0] eq_setting_word;
  logic [     EQ_SIZE_W-1:0] eq_size_q;
  logic [  EQ_SPACING_W-1:0] eq_spacing_q;

  nsk_regs_glb_settings #(
      .NUM_PORTS       (NUM_PORTS),
      .RESET_POOL_CELLS(RESET_POOL_CELLS)
  ) u_settings (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr          (wr),
      .index       (index),
      .wr_value    (wr_value),
      .irq_enable  (irq_enable),
      .link        (link_q),
      .pos_limit   (pos_limit_q),
      .fence_thresh(fence_thresh_q),
      .time_ctrl   (time_ctrl_q),
      .tq_fire     (tq_fire_q),
      .tq_cmd      (tq_cmd_q),
      .ddmtd_offset(ddmtd_offset_q),
      .cal_target  (cal_target_q),
      .cal_target_frac(cal_target_frac_q),
      .cal_ports   (cal_ports_q[NUM_PORTS-1:0]),
      .eq_port     (eq_port_q),
      .eq_frame    (eq_frame_q),
      .eq_setting  (eq_setting_q),
      .pool_cells  (pool_cells_q),
      .sc_timeout  (sc_timeout_q),
      .eq_size     (eq_size_q),
      .eq_spacing  (eq_spacing_q),
      .upset       (glb_upset),
      .upset_fatal (glb_upset_fatal)
  );

  assign cal_ports_q[63:NUM_PORTS] = '0;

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
  assign glb_cfg.cal_target_frac  = cal_target_frac_q;
  assign glb_cfg.sc_timeout       = sc_timeout_q;
  assign glb_cfg.pool_cells       = pool_cells_q;
  assign glb_cfg.eq_size          = eq_size_q;
  assign glb_cfg.eq_spacing       = eq_spacing_q;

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
      .glb_upset       (glb_upset),
      .glb_upset_fatal (glb_upset_fatal),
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

  // Lowest-numbered port that failed in the last calibration
  logic [PORT_IDX_W-1:0] cal_error_port;

  always_comb begin
    cal_error_port = '0;
    for (int p = NUM_PORTS - 1; p >= 0; p--) begin
      if (stat.cal_failed[p]) cal_error_port = PORT_IDX_W'(p);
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
      R_CAL_STATUS:
      rdata = {18'd0, cal_error_port, 6'd0, |stat.cal_failed, stat.cal_busy};
      R_CAL_TARGET:      rdata = 32'({cal_target_frac_q, cal_target_q});
      R_CAL_PORTS_LO:    rdata = cal_ports_q[31:0];
      R_CAL_PORTS_HI:    rdata = cal_ports_q[63:32];
      R_EQ_PORT:         rdata = 32'(eq_port_q);
      R_EQ_FRAME_LO:     rdata = eq_frame_q[31:0];
      R_EQ_FRAME_HI:     rdata = 32'(eq_frame_q[47:32]);
      R_EQ_SETTING:      rdata = eq_setting_word;
      R_EQ_STEP:         rdata = {eq_spacing_q, 14'd0, eq_size_q};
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
