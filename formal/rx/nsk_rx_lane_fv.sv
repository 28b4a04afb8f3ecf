// =============================================================================
// nsk_rx_lane_fv.sv : alignment of one receive lane against bitslip
// =============================================================================

module nsk_rx_lane_fv
  import nsk_pkg::*;
#(
  parameter bit UPLINK = 1'b0
) (
  input logic               clk_core,
  input logic               rx_clk,
  input logic               rst_core_n,
  input logic               phase_update,
  input logic [PHASE_W-1:0] phase_start,
  input logic [SUBCYCLE_W-1:0] sub_start,
  input logic [        6:0] offset_start,
  input logic [        7:0] lock_good,
  input logic [        7:0] loss_bad
);

  localparam int NUM_PORTS = 4;
  localparam int LANE = UPLINK ? NUM_PORTS : NUM_PORTS - 1;
  localparam int NUM_LANES = NUM_PORTS + 1;
  localparam int PERIOD = DDMTD_N * (1 << PHASE_FRAC_W);
  localparam int EIGHTH = PERIOD / 8;

  // Longest gap between phase updates, and the cycle limit of one search
  // attempt, both in core cycles
  localparam int UPDATE_GAP = 8;
  localparam int ATTEMPT_LIMIT = 64;

  // Every word on the fiber is one half of the same idle frame
  localparam logic [FRAME_W-1:0] FRAME = dn_pack('0);

  // ===========================================================================
  // Serializer with a bit offset and bitslip
  // ===========================================================================

  // offset is the frame bit at which the next word starts, counted from the
  // header's first bit. A bitslip drops one bit from the stream.
  logic [          6:0] offset;
  logic [          6:0] boundary;
  logic [   WORD_W-1:0] rx_word;
  logic                 rx_bitslip;
  logic [2*FRAME_W-1:0] stream;
  logic [2*FRAME_W-1:0] shifted;

  assign stream   = {FRAME, FRAME};
  assign shifted  = stream << offset;
  assign rx_word  = shifted[2*FRAME_W-1-:WORD_W];
  assign boundary = offset >= 7'(WORD_W) ? offset - 7'(WORD_W) : offset;

  logic first = 1'b1;

  always_ff @(posedge clk_core) first <= 1'b0;

  always_ff @(posedge rx_clk) begin
    if (!rst_core_n) begin
      offset <= offset_start;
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
  nsk_step_if step ();

  // No fine-code change and no step, so the follow window never opens
  assign rx.tx_fine  = '0;
  assign step.take  = 1'b0;
  assign step.codes = '0;
  assign step.busy  = 1'b0;

  logic [PHASE_W-1:0] phase_held;
  logic [SUBCYCLE_W-1:0] sub_held;
  logic               phase_rest;
  logic [        7:0] lock_good_held;
  logic [        7:0] loss_bad_held;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      phase_held     <= phase_start;
      sub_held       <= sub_start;
      lock_good_held <= lock_good;
      loss_bad_held  <= loss_bad;
    end
  end

  // Reset in the first cycle only, or never in an attempt lemma
  always_comb begin
`ifdef RX_FV_ATTEMPT
    assume (rst_core_n);
`elsif FORMAL
    assume (rst_core_n == !first);
`else
    if (first) assume (!rst_core_n);
`endif
    assume (offset < 7'(FRAME_W));
    assume (offset_start < 7'(FRAME_W));
    if (!first) begin
      assume (32'(phase_held) < PERIOD);
      assume (32'(sub_held) * DDMTD_N <= 32'(phase_held));
      assume (32'(phase_held) < (32'(sub_held) + 1) * DDMTD_N);
      assume (lock_good_held != '0 && lock_good_held <= 8'd4);
      assume (loss_bad_held != '0 && loss_bad_held <= 8'd4);
    end
  end

  // Phase updates at most UPDATE_GAP cycles apart, needed for progress only
  logic [3:0] update_wait;

  always_ff @(posedge clk_core) begin
    if (phase_update || !rst_core_n) begin
      update_wait <= '0;
    end else if (update_wait != 4'hf) begin
      update_wait <= update_wait + 1'b1;
    end
  end

`ifdef RX_FV_PROGRESS
  always_comb assume (32'(update_wait) < UPDATE_GAP);
`endif

  always_comb begin
    cfg.glb               = '0;
    cfg.glb.lock_good     = lock_good_held;
    cfg.glb.loss_bad      = loss_bad_held;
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
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p] = '0;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      phase.phase[l] = phase_held;
      phase.sub[l]   = sub_held;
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
    .step      (step),
    .rx        (rx)
  );

  // ===========================================================================
  // Falling-edge capture model
  // ===========================================================================

  // The script replaces the falling-edge flop of the crossing with
  // fall_model, because the proof runs rx_clk and clk_core as one clock. An
  // rx_clk edge that leads the core edge by T/2 or more is taken by the
  // falling edge in between and lands with the direct path. A smaller lead
  // lands one core edge later.
  logic [WORD_W:0] fall_late;
  (* keep *) logic [WORD_W:0] fall_model;

  always_ff @(posedge clk_core) fall_late <= u_lane.u_cross.launch;

  assign fall_model = 32'(phase_held) >= PERIOD / 2 ? u_lane.u_cross.launch : fall_late;

  // ===========================================================================
  // Lane state at a bitslip
  // ===========================================================================

  // Every bitslip leaves the lane in this state, apart from the data path
  // and the word parity toggles. An attempt lemma starts from it.
  logic slip_state_ok;
  logic search_copies_equal;
  logic lock_copies_equal;
  logic prefer_fall;
  logic late_expected;
  logic prediction_clear;

  // Without a step the prediction is the averaged phase and the holding
  // register stays out of use
  assign prediction_clear = !u_lane.u_cross.path.hold && !u_lane.u_cross.path.jump
      && !u_lane.u_cross.skip_q && u_lane.u_cross.path.move_average == '0
      && u_lane.u_cross.path.move_recent == '0;

  assign prefer_fall = !(32'(phase_held) >= 2 * EIGHTH && 32'(phase_held) < 6 * EIGHTH);
  assign phase_rest  = 32'(phase_held) != 32'(sub_held) * DDMTD_N;

  assign search_copies_equal = u_lane.u_search.u_search.copy_a == u_lane.u_search.u_search.copy_b
      && u_lane.u_search.u_search.copy_a == u_lane.u_search.u_search.copy_c
      && u_lane.u_cross.u_path.copy_a == u_lane.u_cross.u_path.copy_b
      && u_lane.u_cross.u_path.copy_a == u_lane.u_cross.u_path.copy_c;

  assign lock_copies_equal = u_lane.u_lock.u_lock.copy_a == u_lane.u_lock.u_lock.copy_b
      && u_lane.u_lock.u_lock.copy_a == u_lane.u_lock.u_lock.copy_c;

  assign slip_state_ok = search_copies_equal && lock_copies_equal
      && u_lane.u_rx_reset.stage == '1
      && u_lane.u_search.rx_live
      && u_lane.u_search.search.state == 2'd0
      && u_lane.u_search.search.count == 4'd7
      && !u_lane.u_search.search.ack
      && u_lane.u_search.search.bitslip
      && u_lane.u_search.u_req_sync.stage == '1
      && !u_lane.u_search.upset_flip
      && !u_lane.u_search.fatal_flip
      && u_lane.u_lock.lock.state == LANE_ALIGN
      && u_lane.u_lock.lock.search_req
      && !u_lane.u_lock.lock.probing
      && !u_lane.u_lock.lock.probe_retry
      && !u_lane.u_lock.lock.parity_set
      && !u_lane.u_lock.lock.avoid_valid
      && u_lane.u_lock.lock.good_count == '0
      && u_lane.u_lock.lock.bad_count == '0
      && u_lane.u_lock.live0_q
      && !u_lane.u_lock.hdr_err_q
      && !u_lane.u_lock.crc_err_q
      && !u_lane.u_lock.relock_q
      && !u_lane.u_lock.lost_q
      && u_lane.u_cross.u_active_sync.stage == '1
      && u_lane.u_cross.u_ack_sync.stage == '0
      && u_lane.u_cross.u_upset_sync.stage == '0
      && u_lane.u_cross.u_fatal_sync.stage == '0
      && !u_lane.u_cross.upset_flip_q
      && !u_lane.u_cross.fatal_flip_q
      && u_lane.u_cross.active_q
      && !u_lane.u_cross.rx_upset
      && !u_lane.u_cross.rx_upset_fatal
      && u_lane.u_cross.phase_sub_q == sub_held
      && u_lane.u_cross.phase_rest_q == phase_rest
      && u_lane.u_cross.phase_ok
      && u_lane.u_cross.phase_fresh == '0
      && !u_lane.u_cross.path_valid
      && u_lane.u_cross.path_fall == prefer_fall
      && !u_lane.u_cross.switch_pulse
      && !u_lane.u_cross.path.reselect_wait
      && prediction_clear
      && u_lane.u_cross.offset_q == {2'b00, late_expected, sub_held}
      && u_lane.u_cross.cap_late_q == late_expected
      && u_lane.u_cross.cap_q[WORD_W]
      && fall_late[WORD_W];

`ifdef RX_FV_ATTEMPT
  always_comb begin
    if (first) assume (slip_state_ok);
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  // word0_seen[k] is set when word 0 was on rx_word k + 1 core cycles ago
  logic [3:0] word0_seen;
  logic       frame_ok;
  logic       sof_on_time;
  logic       eof_on_time;
  logic       up_q;

  always_ff @(posedge clk_core) begin
    word0_seen <= {word0_seen[2:0], offset == '0};
    up_q       <= rx.up && !first;
  end

  assign frame_ok      = rx.crc_ok && rx.dn == dn_unpack(FRAME);
  assign sof_on_time   = rx.cap_late ? word0_seen[2] : word0_seen[1];
  assign eof_on_time   = rx.cap_late ? word0_seen[3] : word0_seen[2];

  // Falling-edge capture below T/2 lands on the second core edge
  assign late_expected = u_lane.u_cross.path_fall && 32'(phase_held) < PERIOD / 2;

  always_ff @(posedge clk_core) begin
    if (rst_core_n && !first) begin
      a_aligned : assert (!rx.eof || frame_ok);
      a_sof_time : assert (!rx.sof || sof_on_time);
      a_eof_time : assert (!rx.eof || eof_on_time);
      a_late_rule : assert (!rx.up || rx.cap_late == late_expected);
      a_no_slip_up : assert (!rx.up || !rx_bitslip);
      a_boundary : assert (!rx.up || boundary == '0);
      a_stays_up : assert (!up_q || rx.up);
      c_locked : cover (rx.eof && rx.cap_fall == 1'b0);
      c_locked_fall_late : cover (rx.eof && rx.cap_fall && rx.cap_late);
      c_locked_fall_early : cover (rx.eof && rx.cap_fall && !rx.cap_late);
      c_slip : cover (rx_bitslip);
    end
  end

  // ===========================================================================
  // Helper invariants for induction
  // ===========================================================================

  logic [2:0] age;
  logic       settled;
  logic       past_align;
  logic       word1_now;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      age <= '0;
    end else if (age != '1) begin
      age <= age + 1'b1;
    end
  end

  assign settled    = age == '1;
  assign past_align = rx.state inside {LANE_PHASE, LANE_CHECK, LANE_UP};
  assign word1_now  = !(late_expected ? word0_seen[2] : word0_seen[1]);

  always_ff @(posedge clk_core) begin
    if (rst_core_n && !first) begin
      h_copies : assert (search_copies_equal && lock_copies_equal);
      h_resets : assert (!settled || (u_lane.u_rx_reset.stage == '1
          && u_lane.u_cross.u_active_sync.stage == '1 && u_lane.u_search.rx_live));
      h_path : assert (!settled || (u_lane.u_cross.phase_sub_q == sub_held
          && u_lane.u_cross.phase_rest_q == phase_rest
          && u_lane.u_cross.phase_ok && u_lane.u_cross.path_fall == prefer_fall
          && !u_lane.u_cross.path.reselect_wait));
      h_prediction : assert (prediction_clear);
      h_path_valid : assert (u_lane.u_cross.path_valid == past_align
          || rx.state == LANE_PHASE);
      h_hold : assert (!(past_align || u_lane.u_lock.lock.probing)
          || u_lane.u_search.search.state == 2'd3);
      h_quiet : assert (!past_align || (boundary == '0
          && !u_lane.u_lock.lock.search_req
          && u_lane.u_lock.lock.parity_set && !u_lane.u_lock.lock.avoid_valid
          && u_lane.u_lock.lock.bad_count == '0));
      h_parity : assert (!past_align || u_lane.u_lock.lock.in_word1 == word1_now);
    end
  end

  // ===========================================================================
  // Progress of the search
  // ===========================================================================

  // attempt_cycles counts core cycles since the last bitslip, or since the
  // start, and is not used once the lane is up
  logic [6:0] attempt_cycles;

  always_ff @(posedge clk_core) begin
    if (first || !rst_core_n || rx_bitslip) begin
      attempt_cycles <= '0;
    end else if (attempt_cycles != '1) begin
      attempt_cycles <= attempt_cycles + 1'b1;
    end
  end

`ifdef RX_FV_PROGRESS
  always_ff @(posedge clk_core) begin
    if (rst_core_n && !first) begin
      a_slip_state : assert (!rx_bitslip || slip_state_ok);
      a_no_slip_at_zero : assert (!rx_bitslip || boundary != '0);
      a_attempt_limit : assert (rx.up || 32'(attempt_cycles) < ATTEMPT_LIMIT);
    end
  end
`endif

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
  s_boundary : assert property (rx.up |-> boundary == '0);
  s_stays_up : assert property (rx.up |=> rx.up);
  s_slip_state : assert property (rx_bitslip |-> slip_state_ok);
  s_no_slip_at_zero : assert property (rx_bitslip |-> boundary != '0);
  s_attempt_limit : assert property (!rx.up |-> 32'(attempt_cycles) < ATTEMPT_LIMIT);
  s_prediction : assert property (prediction_clear);
`endif

endmodule
