// =============================================================================
// nsk_regs_port.sv : register block of one lane
// =============================================================================

module nsk_regs_port
  import nsk_pkg::*;
#(
    parameter int     NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter logic   UPLINK      = 1'b0,
    parameter dmask_t RESET_DMASK = 8'h01
) (
    input logic clk,
    input logic rst_n,

    // Register access
    input  logic        access,
    input  logic        write,
    input  logic [ 3:0] index,
    input  logic [31:0] wdata,
    input  logic [31:0] wmask,
    output logic [31:0] rdata,
    output logic        mapped,

    // Configuration
    output port_cfg_t port_cfg,
    output logic      cap_reselect,
    output logic      upset,
    output logic      upset_fatal,

    // Lane status
    input lane_state_e                  lane_state,
    input logic                         cap_fall,
    input logic                         cap_late,
    input logic                         cap_hold,
    input logic                         fenced,
    input logic                         eq_pending,
    input logic        [   PHASE_W-1:0] phase,
    input logic                         phase_valid,
    input logic        [EQ_DEPTH_W-1:0] applied_depth,
    input logic                         applied_parity,
    input logic        [    FINE_W-1:0] applied_fine,
    input logic        [EQ_STEPS_W-1:0] eq_steps,
    input logic        [          31:0] eq_end,
    input logic                         eq_stopped,
    input logic                         eq_range,
    input logic                         eq_carry_wait,
    input logic        [     RTT_W-1:0] cal_rtt,
    input logic        [     RTT_W-1:0] cal_oneway,
    input logic        [CAL_FRAC_W-1:0] cal_oneway_frac,

    // Lane events
    input logic crc_err,
    input logic hdr_err,
    input logic relock,
    input logic lost
);

  // ===========================================================================
  // Register indices
  // ===========================================================================

  localparam logic [3:0] R_CTRL = 4'd0;
  localparam logic [3:0] R_ASYM = 4'd1;
  localparam logic [3:0] R_CMD = 4'd2;
  localparam logic [3:0] R_STATUS = 4'd3;
  localparam logic [3:0] R_PHASE = 4'd4;
  localparam logic [3:0] R_EQ = 4'd5;
  localparam logic [3:0] R_RTT = 4'd6;
  localparam logic [3:0] R_ONEWAY = 4'd7;
  localparam logic [3:0] R_CRC_ERRS = 4'd8;
  localparam logic [3:0] R_HDR_ERRS = 4'd9;
  localparam logic [3:0] R_RELOCKS = 4'd10;
  localparam logic [3:0] R_LOSTS = 4'd11;
  localparam logic [3:0] R_EQ_END = 4'd12;
  localparam logic [3:0] R_EQ_STEPS = 4'd13;

  localparam dmask_t DMASK_VALID = dmask_t'((1 << NUM_DOMAINS) - 1);
  localparam logic [4:0] QUOTA_RESET = 5'd4;
  localparam int STEER_W = 2 + MAX_DOMAINS;
  localparam int COUNT_W = 8;

  logic        wr;
  logic [31:0] ctrl_word;
  // Merged words, of which only the field bits are stored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] ctrl_next;
  logic [31:0] asym_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wr = access && write;

  // ===========================================================================
  // Control
  // ===========================================================================

  localparam int V_CAP = 0;
  localparam int V_STEER = 1;
  localparam int V_QUOTA = 2;
  localparam int V_ASYM = 3;
  localparam int NUM_VOTED = 4;

  logic [NUM_VOTED-1:0] voted_mismatch;
  logic [NUM_VOTED-1:0] voted_fatal;
  logic [  STEER_W-1:0] steer_q;
  logic                 ctrl_load;
  logic [          4:0] quota_q;
  logic [          1:0] cap_q;
  logic [         15:0] asym_q;

  assign ctrl_word = {
    6'd0,
    cap_q,
    3'd0,
    quota_q,
    steer_q[MAX_DOMAINS-1:0],
    6'd0,
    steer_q[STEER_W-2],
    steer_q[STEER_W-1]
  };
  assign ctrl_next = (ctrl_word & ~wmask) | (wdata & wmask);
  assign asym_next = ({16'd0, asym_q} & ~wmask) | (wdata & wmask);

  assign ctrl_load = wr && index == R_CTRL;

  // Capture fall in bit 1, capture force in bit 0
  nsk_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_cap (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (ctrl_load),
      .d            (ctrl_next[25:24]),
      .q            (cap_q),
      .mismatch     (voted_mismatch[V_CAP]),
      .uncorrectable(voted_fatal[V_CAP])
  );

  // The upstream block holds only the capture fields
  if (UPLINK) begin : g_up
    assign steer_q = '0;
    assign quota_q = '0;
    assign asym_q = '0;
    assign voted_mismatch[V_ASYM:V_STEER] = '0;
    assign voted_fatal[V_ASYM:V_STEER] = '0;
  end else begin : g_down

    logic [STEER_W-1:0] steer_d;

    assign steer_d = {ctrl_next[0], ctrl_next[1], ctrl_next[15:8] & DMASK_VALID};

    nsk_tmr_reg #(
        .WIDTH      (STEER_W),
        .RESET_VALUE({1'b1, 1'b0, RESET_DMASK & DMASK_VALID})
    ) u_steer (
        .clk          (clk),
        .rst_n        (rst_n),
        .load         (ctrl_load),
        .d            (steer_d),
        .q            (steer_q),
        .mismatch     (voted_mismatch[V_STEER]),
        .uncorrectable(voted_fatal[V_STEER])
    );

    nsk_tmr_reg #(
        .WIDTH      (5),
        .RESET_VALUE(QUOTA_RESET)
    ) u_quota (
        .clk          (clk),
        .rst_n        (rst_n),
        .load         (ctrl_load),
        .d            (ctrl_next[20:16]),
        .q            (quota_q),
        .mismatch     (voted_mismatch[V_QUOTA]),
        .uncorrectable(voted_fatal[V_QUOTA])
    );

    nsk_tmr_reg #(
        .WIDTH      (16),
        .RESET_VALUE('0)
    ) u_asym (
        .clk          (clk),
        .rst_n        (rst_n),
        .load         (wr && index == R_ASYM),
        .d            (asym_next[15:0]),
        .q            (asym_q),
        .mismatch     (voted_mismatch[V_ASYM]),
        .uncorrectable(voted_fatal[V_ASYM])
    );

  end

  assign upset       = |(voted_mismatch & ~voted_fatal);
  assign upset_fatal = |voted_fatal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_reselect <= 1'b0;
    end else begin
      cap_reselect <= wr && index == R_CMD && wdata[0] && wmask[0];
    end
  end

  assign port_cfg.enable         = steer_q[STEER_W-1];
  assign port_cfg.fence          = steer_q[STEER_W-2];
  assign port_cfg.dmask          = steer_q[MAX_DOMAINS-1:0];
  assign port_cfg.quota          = quota_q;
  assign port_cfg.asym           = asym_q;
  assign port_cfg.cap_force      = cap_q[0];
  assign port_cfg.cap_force_fall = cap_q[1];

  // ===========================================================================
  // Error counters
  // ===========================================================================

  logic [COUNT_W-1:0] crc_errs;
  logic [COUNT_W-1:0] hdr_errs;
  logic [COUNT_W-1:0] relocks;
  logic [COUNT_W-1:0] losts;

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_crc_errs (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_CRC_ERRS),
      .event_in(crc_err),
      .count   (crc_errs)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_hdr_errs (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_HDR_ERRS),
      .event_in(hdr_err),
      .count   (hdr_errs)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_relocks (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_RELOCKS),
      .event_in(relock),
      .count   (relocks)
  );

  nsk_regs_count #(
      .WIDTH(COUNT_W)
  ) u_losts (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (wr && index == R_LOSTS),
      .event_in(lost),
      .count   (losts)
  );

  // ===========================================================================
  // Read
  // ===========================================================================

  always_comb begin
    rdata  = '0;
    mapped = 1'b1;
    unique case (index)
      R_CTRL: rdata = ctrl_word;
      R_ASYM: rdata = {16'd0, asym_q};
      R_CMD: rdata = '0;
      R_STATUS: rdata = {22'd0, eq_pending, fenced, 1'd0, cap_hold, cap_late, cap_fall, 1'b0, lane_state};
      R_PHASE: rdata = {15'd0, phase_valid, phase};
      R_EQ: rdata = {8'd0, applied_fine, 7'd0, applied_parity, 2'd0, applied_depth};
      R_RTT: rdata = {8'd0, cal_rtt};
      R_ONEWAY: rdata = {4'd0, cal_oneway_frac, cal_oneway};
      R_CRC_ERRS: rdata = {24'd0, crc_errs};
      R_HDR_ERRS: rdata = {24'd0, hdr_errs};
      R_RELOCKS: rdata = {24'd0, relocks};
      R_LOSTS: rdata = {24'd0, losts};
      R_EQ_END: rdata = eq_end;
      R_EQ_STEPS: rdata = {13'd0, eq_range, eq_stopped, eq_carry_wait, 7'd0, eq_steps};
      default: mapped = 1'b0;
    endcase
    if (UPLINK && (index == R_ASYM || index == R_EQ || index == R_RTT || index == R_ONEWAY ||
                   index == R_EQ_END || index == R_EQ_STEPS)) begin
      rdata  = '0;
      mapped = 1'b0;
    end
  end

endmodule
