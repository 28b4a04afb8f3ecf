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

    // Voted copies that disagreed somewhere in the block
    input logic vote_repair,

    output logic            irq,
           nsk_cfg_if.regs  cfg,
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
  localparam int NUM_IRQ = 14;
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
  // Interrupts
  // ===========================================================================

  logic [NUM_IRQ-1:0] irq_status;
  logic [NUM_IRQ-1:0] irq_enable;
  logic [NUM_IRQ-1:0] irq_event;
  logic [NUM_IRQ-1:0] irq_clear;
  logic               vote_any;
  logic               pos_limit_mismatch;
  logic               fence_mismatch;

  logic               unit_upset;

  assign unit_upset = |{stat.lane_upset, stat.lane_upset_fatal, stat.sc_fwd_upset,
                        stat.sc_fwd_upset_fatal, stat.sc_merge_upset, stat.sc_merge_upset_fatal,
                        stat.time_upset, stat.time_upset_fatal, stat.cal_upset,
                        stat.cal_upset_fatal, stat.dom_upset, stat.dom_upset_fatal};
  assign vote_any = vote_repair || pos_limit_mismatch || fence_mismatch || unit_upset;
  assign irq_event = {
    vote_any,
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
      irq_enable <= '0;
      irq        <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_event;
      if (wr && index == R_IRQ_ENABLE) begin
        irq_enable <= wr_value[NUM_IRQ-1:0];
      end
      irq <= |(irq_status & irq_enable);
    end
  end

  // ===========================================================================
  // Voted settings
  // ===========================================================================

  logic [ 1:0] pos_limit_q;
  logic [15:0] fence_thresh_q;

  /* verilator lint_off UNUSEDSIGNAL */
  logic        pos_limit_fatal;
  logic        fence_fatal;
  /* verilator lint_on UNUSEDSIGNAL */

  nsk_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE(POS_LIMIT_RESET)
  ) u_pos_limit (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (wr && index == R_FC_CTRL),
      .d            (wr_value[1:0]),
      .q            (pos_limit_q),
      .mismatch     (pos_limit_mismatch),
      .uncorrectable(pos_limit_fatal)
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
      .mismatch     (fence_mismatch),
      .uncorrectable(fence_fatal)
  );

  // ===========================================================================
  // Single-copy settings
  // ===========================================================================

  logic [        7:0] lock_good_q;
  logic [        7:0] loss_bad_q;
  logic               auto_sync_q;
  logic               auto_resync_q;
  logic [PHASE_W-1:0] ddmtd_offset_q;
  logic [  RTT_W-1:0] cal_target_q;
  logic [       63:0] cal_ports_q;
  logic [       19:0] sc_timeout_q;
  logic [        5:0] reply_pace_q;
  logic [       11:0] pool_cells_q;
  logic [       31:0] link_word;
  logic [       31:0] time_ctrl_word;

  assign link_word      = {16'd0, loss_bad_q, lock_good_q};
  assign time_ctrl_word = {29'd0, auto_resync_q, auto_sync_q, 1'b0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_good_q    <= LOCK_GOOD_RESET;
      loss_bad_q     <= LOSS_BAD_RESET;
      auto_sync_q    <= 1'b1;
      auto_resync_q  <= 1'b0;
      ddmtd_offset_q <= '0;
      cal_target_q   <= CAL_TARGET_RESET;
      cal_ports_q    <= PORTS_VALID;
      sc_timeout_q   <= SC_TIMEOUT_RESET;
      reply_pace_q   <= REPLY_PACE_RESET;
      pool_cells_q   <= RESET_POOL_CELLS;
    end else if (wr) begin
      unique case (index)
        R_LINK_CTRL: {loss_bad_q, lock_good_q} <= wr_value[15:0];
        R_TIME_CTRL: {auto_resync_q, auto_sync_q} <= wr_value[2:1];
        R_DDMTD_OFFSET: ddmtd_offset_q <= wr_value[PHASE_W-1:0];
        R_CAL_TARGET: cal_target_q <= wr_value[RTT_W-1:0];
        R_CAL_PORTS_LO: cal_ports_q[31:0] <= wr_value & PORTS_VALID[31:0];
        R_CAL_PORTS_HI: cal_ports_q[63:32] <= wr_value & PORTS_VALID[63:32];
        R_SC_TIMEOUT: sc_timeout_q <= wr_value[19:0];
        R_REPLY_PACE: reply_pace_q <= wr_value[5:0];
        R_POOL_CELLS: pool_cells_q <= wr_value[11:0];
        default: ;
      endcase
    end
  end

  assign cfg.glb.lock_good        = lock_good_q;
  assign cfg.glb.loss_bad         = loss_bad_q;
  assign cfg.glb.pos_limit        = pos_limit_q;
  assign cfg.glb.time_auto_sync   = auto_sync_q;
  assign cfg.glb.time_auto_resync = auto_resync_q;
  assign cfg.glb.fence_thresh     = fence_thresh_q;
  assign cfg.glb.ddmtd_offset     = ddmtd_offset_q;
  assign cfg.glb.cal_target       = cal_target_q;
  assign cfg.glb.sc_timeout       = sc_timeout_q;
  assign cfg.glb.reply_pace       = reply_pace_q;
  assign cfg.glb.pool_cells       = pool_cells_q;
  assign cfg.cal_ports            = cal_ports_q[NUM_PORTS-1:0];

  // ===========================================================================
  // Software commands
  // ===========================================================================

  logic [FRAME_COUNT_W-1:0] tq_fire_q;
  cmd_t                     tq_cmd_q;
  logic [   PORT_IDX_W-1:0] eq_port_q;
  logic [FRAME_COUNT_W-1:0] eq_frame_q;
  logic [   EQ_DEPTH_W-1:0] eq_depth_q;
  logic                     eq_parity_q;
  logic [       FINE_W-1:0] eq_fine_q;
  logic [             31:0] eq_setting_word;

  assign eq_setting_word = {8'd0, eq_fine_q, 7'd0, eq_parity_q, 2'd0, eq_depth_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tq_fire_q     <= '0;
      tq_cmd_q      <= '0;
      eq_port_q     <= '0;
      eq_frame_q    <= '0;
      eq_depth_q    <= '0;
      eq_parity_q   <= 1'b0;
      eq_fine_q     <= '0;
      cfg.time_sync <= 1'b0;
      cfg.tq_push   <= 1'b0;
      cfg.cal_start <= 1'b0;
      cfg.eq_push   <= 1'b0;
    end else begin
      if (wr) begin
        unique case (index)
          R_TQ_FIRE_LO: tq_fire_q[31:0] <= wr_value;
          R_TQ_FIRE_HI: tq_fire_q[47:32] <= wr_value[15:0];
          R_TQ_CMD: tq_cmd_q <= wr_value[CMD_W-1:0];
          R_EQ_PORT: eq_port_q <= wr_value[PORT_IDX_W-1:0];
          R_EQ_FRAME_LO: eq_frame_q[31:0] <= wr_value;
          R_EQ_FRAME_HI: eq_frame_q[47:32] <= wr_value[15:0];
          R_EQ_SETTING:
          {eq_fine_q, eq_parity_q, eq_depth_q} <= {wr_value[23:16], wr_value[8], wr_value[5:0]};
          default: ;
        endcase
      end
      cfg.time_sync <= wr && index == R_TIME_CTRL && set_bit(5'd0);
      cfg.tq_push   <= wr && index == R_TQ_CMD;
      cfg.cal_start <= wr && index == R_CAL_CTRL && set_bit(5'd0);
      cfg.eq_push   <= wr && index == R_EQ_SETTING && set_bit(5'd31);
    end
  end

  assign cfg.tq_entry.fire_frame = tq_fire_q;
  assign cfg.tq_entry.cmd        = tq_cmd_q;
  assign cfg.eq_port             = eq_port_q;
  assign cfg.eq_frame            = eq_frame_q;
  assign cfg.eq_depth            = eq_depth_q;
  assign cfg.eq_parity           = eq_parity_q;
  assign cfg.eq_fine             = eq_fine_q;

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [COUNT_W-1:0] vote_repairs;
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
      .event_in(vote_any),
      .count   (vote_repairs)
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
      R_LINK_CTRL:       rdata = link_word;
      R_FC_CTRL:         rdata = 32'(pos_limit_q);
      R_FENCE_THRESH:    rdata = 32'(fence_thresh_q);
      R_VOTE_REPAIRS:    rdata = 32'(vote_repairs);
      R_TIME_CTRL:       rdata = time_ctrl_word;
      R_TIME_STATUS:     rdata = 32'(stat.time_state);
      R_TIME_COUNT_LO:   rdata = stat.time_count[31:0];
      R_TIME_COUNT_HI:   rdata = 32'(time_high_q);
      R_TIME_MISMATCHES: rdata = 32'(time_mismatches);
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
