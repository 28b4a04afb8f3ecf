// =============================================================================
// nsk_rx_lane_fv.sv : alignment of one receive lane against bitslip
// =============================================================================

module nsk_rx_lane_fv
  import nsk_pkg::*;
#(
  parameter bit UPLINK = 1'b0
) (
  input logic                 clk_core,
  input logic                 rx_clk,
  input logic                 rst_core_n,
  input logic                 phase_update,
  input logic [PHASE_W-1:0]   phase_start,
  input logic [6:0]           offset_start,
  input logic [7:0]           lock_good,
  input logic [7:0]           loss_bad
);

  localparam int NUM_PORTS  = 1;
  localparam int LANE       = UPLINK ? NUM_PORTS : 0;
  localparam int NUM_LANES  = NUM_PORTS + 1;
  localparam int PERIOD     = DDMTD_N * (1 << PHASE_FRAC_W);
  localparam int PHASE_LIMIT = 6 * (PERIOD / 8);

  // Every word on the fiber is one half of the same idle frame
  localparam logic [FRAME_W-1:0] FRAME = dn_pack('0);

  // ===========================================================================
  // Serializer with a bit offset and bitslip
  // ===========================================================================

  // offset is the frame bit at which the next word starts, counted from the
  // header's first bit. A bitslip drops one bit from the stream.
  logic [6:0]          offset;
  logic [WORD_W-1:0]   rx_word;
  logic                rx_bitslip;
  logic [2*FRAME_W-1:0] stream;
  logic [2*FRAME_W-1:0] shifted;

  assign stream  = {FRAME, FRAME};
  assign shifted = stream << offset;
  assign rx_word = shifted[2*FRAME_W-1-:WORD_W];

  // The proof starts in reset, which loads a free offset
  logic first = 1'b1;

  always_ff @(posedge clk_core) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_core_n);
    assume (offset_start < 7'(FRAME_W));
  end

  // The proof lets a bitslip move the boundary to any bit, which contains
  // the one-bit slip and keeps the search shallow for the solver
  always_ff @(posedge rx_clk) begin
    if (!rst_core_n) begin
      offset <= offset_start;
`ifdef FORMAL
    end else if (rx_bitslip) begin
      offset <= offset_start;
`endif
    end else if (32'(offset) + WORD_W + 32'(rx_bitslip) >= FRAME_W) begin
      offset <= 7'(32'(offset) + WORD_W + 32'(rx_bitslip) - FRAME_W);
    end else begin
      offset <= 7'(32'(offset) + WORD_W + 32'(rx_bitslip));
    end
  end

  // ===========================================================================
  // Configuration and phase, free but held
  // ===========================================================================

  nsk_cfg_if #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(1)
  ) cfg ();
  nsk_phase_if #(
    .NUM_LANES(NUM_LANES)
  ) phase ();
  nsk_lane_rx_if rx ();

  logic [PHASE_W-1:0] phase_held;
  logic [7:0]         lock_good_held;
  logic [7:0]         loss_bad_held;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      phase_held     <= phase_start;
      lock_good_held <= lock_good;
      loss_bad_held  <= loss_bad;
    end
  end

  // The capture rule for an rx_clk edge that leads clk_core by the phase:
  // falling-edge capture below T/4 lands one core edge later, direct
  // capture from T/4 takes the next edge. Phases from 3T/4 need an earlier
  // falling edge than a shared clock can give, so they are left out.
  always_comb begin
    if (!first) begin
`ifdef FORMAL
      assume (32'(phase_held) < PHASE_LIMIT);
`endif
      assume (lock_good_held != '0 && lock_good_held <= 8'd4);
      assume (loss_bad_held != '0 && loss_bad_held <= 8'd4);
    end
  end

  always_comb begin
    cfg.glb               = '0;
    cfg.glb.lock_good     = lock_good_held;
    cfg.glb.loss_bad      = loss_bad_held;
    cfg.port[0]           = '0;
    cfg.dom[0]            = '0;
    cfg.up_cap_force      = 1'b0;
    cfg.up_cap_force_fall = 1'b0;
    cfg.time_sync         = 1'b0;
    cfg.tq_push           = 1'b0;
    cfg.tq_entry          = '0;
    cfg.cal_start         = 1'b0;
    cfg.cal_ports         = '0;
    cfg.eq_push           = 1'b0;
    cfg.eq_port           = '0;
    cfg.eq_frame          = '0;
    cfg.eq_depth          = '0;
    cfg.eq_parity         = 1'b0;
    cfg.eq_fine           = '0;
    cfg.cap_reselect      = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      phase.phase[l] = phase_held;
      phase.sub[l]   = '0;
    end
    phase.valid  = '1;
    phase.update = {NUM_LANES{phase_update}};
  end

  // ===========================================================================
  // Lane
  // ===========================================================================

  nsk_rx_lane #(
    .LANE     (LANE),
    .NUM_PORTS(NUM_PORTS),
    .UPLINK   (UPLINK)
  ) u_lane (
    .clk_core  (clk_core),
    .rst_core_n(rst_core_n),
    .rx_clk    (rx_clk),
    .rx_lock   (1'b1),
    .rx_word   (rx_word),
    .rx_bitslip(rx_bitslip),
    .cfg       (cfg),
    .phase     (phase),
    .rx        (rx)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  // word0_seen[k] is set when word 0 was on rx_word k + 1 core cycles ago
  logic [3:0] word0_seen;
  logic       frame_ok;
  logic       sof_on_time;
  logic       eof_on_time;
  logic       late_expected;

  always_ff @(posedge clk_core) begin
    word0_seen <= {word0_seen[2:0], offset == '0};
  end

  assign frame_ok    = rx.crc_ok && rx.dn == dn_unpack(FRAME);
  assign sof_on_time = rx.cap_late ? word0_seen[2] : word0_seen[1];
  assign eof_on_time = rx.cap_late ? word0_seen[3] : word0_seen[2];

  // Falling-edge capture below T/2 lands on the second core edge
  assign late_expected = rx.cap_fall && 32'(phase_held) < PERIOD / 2;

  always_ff @(posedge clk_core) begin
    if (rst_core_n && !first) begin
      a_aligned : assert (!rx.eof || frame_ok);
      a_sof_time : assert (!rx.sof || sof_on_time);
      a_eof_time : assert (!rx.eof || eof_on_time);
      a_late_rule : assert (!rx.up || rx.cap_late == late_expected);
      a_no_slip_up : assert (!rx.up || !rx_bitslip);
      c_locked : cover (rx.eof && rx.cap_fall == 1'b0);
      c_locked_fall : cover (rx.eof && rx.cap_fall == 1'b1);
    end
  end

`ifndef FORMAL
  // Same properties as concurrent SVA, for simulation
  default clocking cb @(posedge clk_core);
  endclocking

  default disable iff (!rst_core_n);

  s_aligned : assert property (rx.eof |-> rx.crc_ok && rx.dn == dn_unpack(FRAME));
  s_sof_time : assert property (rx.sof |-> (rx.cap_late ? $past(offset == '0, 3) : $past(offset == '0, 2)));
  s_eof_time : assert property (rx.eof |-> (rx.cap_late ? $past(offset == '0, 4) : $past(offset == '0, 3)));
  s_late_rule : assert property (rx.up |-> rx.cap_late == late_expected);
  s_no_slip_up : assert property (rx.up |-> !rx_bitslip);
`endif

endmodule
