// =============================================================================
// nsk_rx_lane.sv : receive lane, alignment, crossing and lock
// =============================================================================

module nsk_rx_lane
  import nsk_pkg::*;
#(
  parameter int LANE      = 0,
  parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS,
  parameter bit UPLINK    = 1'b0
) (
  input  logic                                     clk_core,
  input  logic                                     rst_core_n,
  input  logic                                     rx_clk,
  input  logic                                     rx_lock,
  input  logic               [nsk_pkg::WORD_W-1:0] rx_word,
  output logic                                     rx_bitslip,
         nsk_cfg_if.unit                           cfg,
         nsk_phase_if.user                         phase,
         nsk_lane_rx_if.lane                       rx
);

  // Phase thresholds in T/239 units with PHASE_FRAC_W fraction bits
  localparam int PERIOD = DDMTD_N * (1 << PHASE_FRAC_W);
  localparam int EIGHTH = PERIOD / 8;
  localparam logic [PHASE_W-1:0] PH_1_8 = PHASE_W'(EIGHTH);
  localparam logic [PHASE_W-1:0] PH_2_8 = PHASE_W'(2 * EIGHTH);
  localparam logic [PHASE_W-1:0] PH_3_8 = PHASE_W'(3 * EIGHTH);
  localparam logic [PHASE_W-1:0] PH_4_8 = PHASE_W'(4 * EIGHTH);
  localparam logic [PHASE_W-1:0] PH_5_8 = PHASE_W'(5 * EIGHTH);
  localparam logic [PHASE_W-1:0] PH_6_8 = PHASE_W'(6 * EIGHTH);
  localparam logic [PHASE_W-1:0] PH_7_8 = PHASE_W'(7 * EIGHTH);

  // Header search in the receive domain
  localparam int SETTLE_WORDS = 8;
  localparam int VERIFY_FRAMES = 4;
  localparam int SEARCH_CNT_W = 4;

  // Lock sequence in the core
  localparam int PROBE_FRAMES = 2;
  localparam logic [7:0] PROBE_LIMIT = 8'd7;
  localparam int PHASE_UPDATES = 2;
  localparam int FRESH_W = 2;

  localparam int HDR_MSB = WORD_W - 1;
  localparam int HDR_LSB = WORD_W - HEADER_W;
  localparam int LOCK_CNT_W = 8;

  if (!UPLINK && LANE >= NUM_PORTS) begin : g_bad_lane
    $error("nsk_rx_lane: downstream lane index out of range");
  end

  // ===========================================================================
  // Receive domain reset
  // ===========================================================================

  logic rx_rst_src_n;
  logic rx_rst_n;

  // Held in reset while the SerDes is out of lock. The SerDes keeps rx_clk
  // running from its reference while unlocked, so the release is synchronous.
  assign rx_rst_src_n = rx_lock && rst_core_n;

  nsk_sync_reset #(
    .STAGES(2)
  ) u_rx_reset (
    .clk      (rx_clk),
    .rst_in_n (rx_rst_src_n),
    .rst_out_n(rx_rst_n)
  );

  // ===========================================================================
  // Input register
  // ===========================================================================

  // rx_live marks words launched outside reset, so the core never takes a
  // transfer from a receive domain in reset
  logic [WORD_W-1:0] rx_data;
  logic              rx_live;

  always_ff @(posedge rx_clk) begin
    if (!rx_rst_n) begin
      rx_data <= '0;
      rx_live <= 1'b0;
    end else begin
      rx_data <= rx_word;
      rx_live <= 1'b1;
    end
  end

  // ===========================================================================
  // Header search and bitslip
  // ===========================================================================

  typedef enum logic [1:0] {
    SEARCH_SETTLE = 2'd0,
    SEARCH_LOOK   = 2'd1,
    SEARCH_VERIFY = 2'd2,
    SEARCH_HOLD   = 2'd3
  } search_state_e;

  search_state_e                    search_state;
  logic          [SEARCH_CNT_W-1:0] search_count;
  logic                             search_miss;
  logic                             search_expect;
  logic                             search_req;
  logic                             search_req_rx;
  logic                             search_ack;
  logic                             rx_hdr_hit;

  assign rx_hdr_hit = rx_data[HDR_MSB:HDR_LSB] == FRAME_HEADER;

  nsk_sync_bit #(
    .STAGES     (2),
    .RESET_VALUE(1'b0)
  ) u_req_sync (
    .clk  (rx_clk),
    .rst_n(rx_rst_n),
    .d    (search_req),
    .q    (search_req_rx)
  );

  always_ff @(posedge rx_clk) begin
    if (!rx_rst_n) begin
      search_state  <= SEARCH_SETTLE;
      search_count  <= SEARCH_CNT_W'(SETTLE_WORDS - 1);
      search_miss   <= 1'b0;
      search_expect <= 1'b0;
      search_ack    <= 1'b0;
      rx_bitslip    <= 1'b0;
    end else begin
      rx_bitslip <= 1'b0;

      case (search_state)

        // Slip taking effect
        SEARCH_SETTLE: begin
          search_miss <= 1'b0;
          if (search_count == '0) begin
            search_state <= SEARCH_LOOK;
          end else begin
            search_count <= search_count - 1'b1;
          end
        end

        // Header at either word parity, else slip
        SEARCH_LOOK: begin
          if (search_req_rx && !search_ack) begin
            if (rx_hdr_hit) begin
              search_state  <= SEARCH_VERIFY;
              search_count  <= SEARCH_CNT_W'(1);
              search_expect <= 1'b0;
            end else if (search_miss) begin
              search_state <= SEARCH_SETTLE;
              search_count <= SEARCH_CNT_W'(SETTLE_WORDS - 1);
              rx_bitslip   <= 1'b1;
            end else begin
              search_miss <= 1'b1;
            end
          end
        end

        // Header every second word
        SEARCH_VERIFY: begin
          search_expect <= !search_expect;
          if (search_expect) begin
            if (!rx_hdr_hit) begin
              search_state <= SEARCH_SETTLE;
              search_count <= SEARCH_CNT_W'(SETTLE_WORDS - 1);
              rx_bitslip   <= 1'b1;
            end else if (search_count == SEARCH_CNT_W'(VERIFY_FRAMES - 1)) begin
              search_state <= SEARCH_HOLD;
              search_ack   <= search_req_rx;
            end else begin
              search_count <= search_count + 1'b1;
            end
          end
        end

        // Boundary kept until the core asks again. A new request means the
        // core rejected this boundary, so the search starts one bit later.
        SEARCH_HOLD: begin
          if (!search_req_rx) begin
            search_ack <= 1'b0;
          end else if (!search_ack) begin
            search_state <= SEARCH_SETTLE;
            search_count <= SEARCH_CNT_W'(SETTLE_WORDS - 1);
            rx_bitslip   <= 1'b1;
          end
        end

        default: search_state <= SEARCH_SETTLE;

      endcase
    end
  end

  // ===========================================================================
  // Status into the core domain
  // ===========================================================================

  logic rx_active;
  logic search_ack_core;

  nsk_sync_bit #(
    .STAGES     (2),
    .RESET_VALUE(1'b0)
  ) u_active_sync (
    .clk  (clk_core),
    .rst_n(rst_core_n),
    .d    (rx_rst_n),
    .q    (rx_active)
  );

  nsk_sync_bit #(
    .STAGES     (2),
    .RESET_VALUE(1'b0)
  ) u_ack_sync (
    .clk  (clk_core),
    .rst_n(rst_core_n),
    .d    (search_ack),
    .q    (search_ack_core)
  );

  // ===========================================================================
  // Capture path selection
  // ===========================================================================

  lane_state_e                  state;
  logic                         lane_up;
  logic                         force_path;
  logic                         force_fall;
  logic                         reselect;
  logic        [   PHASE_W-1:0] phase_q;
  logic                         phase_ok;
  logic                         phase_update;
  logic        [   FRESH_W-1:0] phase_fresh;
  logic                         phase_ready;
  logic                         reselect_wait;
  logic                         path_valid;
  logic                         path_fall;
  logic                         prefer_fall;
  logic                         low_margin;
  logic                         cap_late;
  logic                         cap_late_q;
  logic        [SUBCYCLE_W-1:0] offset_q;
  logic        [SUBCYCLE_W-1:0] phase_sub_q;

  logic                         switch_pulse;

  if (UPLINK) begin : g_up_force
    assign force_path = cfg.up_cap_force;
    assign force_fall = cfg.up_cap_force_fall;
  end else begin : g_dn_force
    assign force_path = cfg.port[LANE].cap_force;
    assign force_fall = cfg.port[LANE].cap_force_fall;
  end

  assign reselect = cfg.cap_reselect[LANE];

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      phase_q      <= '0;
      phase_sub_q  <= '0;
      phase_ok     <= 1'b0;
      phase_update <= 1'b0;
    end else begin
      phase_q      <= phase.phase[LANE];
      phase_sub_q  <= phase.sub[LANE];
      phase_ok     <= phase.valid[LANE];
      phase_update <= phase.update[LANE] && phase.valid[LANE];
    end
  end

  // Averaged results that may hold samples from before the boundary was
  // found are not trusted: every lock sequence waits for PHASE_UPDATES new
  // ones before the path is checked or chosen
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      phase_fresh <= '0;
    end else if (state == LANE_DOWN || state == LANE_ALIGN) begin
      phase_fresh <= '0;
    end else if (phase_update && !phase_ready) begin
      phase_fresh <= phase_fresh + 1'b1;
    end
  end

  assign phase_ready = phase_fresh == FRESH_W'(PHASE_UPDATES);

  // Direct path inside [T/4, 3T/4), falling-edge path elsewhere. A path keeps
  // at least T/8 from both launch edges before it is switched.
  assign prefer_fall = !(phase_q >= PH_2_8 && phase_q < PH_6_8);
  assign low_margin  = path_fall ? (phase_q > PH_3_8 && phase_q < PH_5_8)
                                 : (phase_q < PH_1_8 || phase_q > PH_7_8);

  // A software reselect waits for a trusted phase while the lane is up, and
  // otherwise leaves the choice to the next pass through LANE_PHASE
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      path_valid    <= 1'b0;
      path_fall     <= 1'b0;
      switch_pulse  <= 1'b0;
      reselect_wait <= 1'b0;
    end else begin
      switch_pulse <= 1'b0;
      if (force_path) begin
        path_valid    <= 1'b1;
        path_fall     <= force_fall;
        reselect_wait <= 1'b0;
      end else if ((reselect || reselect_wait) && lane_up) begin
        reselect_wait <= !(phase_ready && phase_ok);
        if (phase_ready && phase_ok) path_fall <= prefer_fall;
      end else if (reselect || reselect_wait) begin
        path_valid    <= 1'b0;
        reselect_wait <= 1'b0;
      end else if (state == LANE_PHASE && phase_ready && phase_ok && !path_valid) begin
        path_valid <= 1'b1;
        path_fall  <= prefer_fall;
      end else if (state == LANE_ALIGN && phase_ok && !path_valid) begin
        path_fall <= prefer_fall;
      end else if (lane_up && phase_ready && phase_ok && low_margin) begin
        path_fall    <= !path_fall;
        switch_pulse <= 1'b1;
      end
    end
  end

  // Falling-edge capture of a phase below T/2 lands on the second core edge
  assign cap_late = path_fall && (phase_q < PH_4_8);

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      offset_q   <= '0;
      cap_late_q <= 1'b0;
    end else begin
      offset_q   <= phase_sub_q;
      cap_late_q <= cap_late;
    end
  end

  // ===========================================================================
  // Register crossing
  // ===========================================================================

  logic [  WORD_W:0] launch;
  logic [  WORD_W:0] fall_q;
  logic [  WORD_W:0] cap_q;
  logic [WORD_W-1:0] cap_word;
  logic              cap_live;

  assign launch = {rx_live, rx_data};

  // The falling-edge flop is the second capture path of the crossing, it
  // holds data only and is retimed into cap_q on the next rising edge
  always_ff @(negedge clk_core) begin
    fall_q <= launch;
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      cap_q <= '0;
    end else begin
      cap_q <= path_fall ? fall_q : launch;
    end
  end

  assign cap_word = cap_q[WORD_W-1:0];
  assign cap_live = cap_q[WORD_W];

  // ===========================================================================
  // Word alignment and CRC
  // ===========================================================================

  logic               hdr_hit;
  logic [ WORD_W-1:0] word0_q;
  logic [  CRC_W-1:0] crc0_q;
  logic               hdr0_q;
  logic               live0_q;
  logic               in_word1;
  logic               parity_set;
  logic               word_phase;
  logic               pick_phase;
  logic               pick_ok;
  logic               avoid_valid;
  logic               avoid_phase;
  logic               probe_retry;
  logic               keep_parity;
  logic               picking;
  logic               crc_match;
  logic               frame_good;
  logic [FRAME_W-1:0] frame;

  assign hdr_hit = cap_live && (cap_word[HDR_MSB:HDR_LSB] == FRAME_HEADER);

  // Word-0 CRC part registered alongside the held word 0
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      word0_q <= '0;
      crc0_q  <= '0;
      hdr0_q  <= 1'b0;
      live0_q <= 1'b0;
    end else begin
      word0_q <= cap_word;
      crc0_q  <= crc16_word0(cap_word);
      hdr0_q  <= hdr_hit;
      live0_q <= cap_live;
    end
  end

  assign frame      = {word0_q, cap_word};
  assign crc_match  = (crc0_q ^ crc16_word1(cap_word[WORD_W-1:CRC_W])) == cap_word[CRC_W-1:0];
  assign frame_good = hdr0_q && live0_q && cap_live && crc_match;

  // ===========================================================================
  // Lock state machine
  // ===========================================================================

  lane_state_e                  state_next;
  logic        [           2:0] state_voted;

  // The vote repairs a single upset by itself; per-lane mismatches are not
  // reported, to keep the status block small
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         state_mismatch;
  logic                         state_uncorrectable;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [LOCK_CNT_W-1:0] good_count;
  logic        [LOCK_CNT_W-1:0] bad_count;
  logic                         good_done;
  logic                         bad_done;
  logic                         eof_slot;
  logic                         late_moved;
  logic                         probing;
  logic                         probe_done;
  logic                         frame_drop;

  assign state = lane_state_e'(state_voted);
  assign picking = (state == LANE_CHECK || probing) && !parity_set;
  assign pick_ok = hdr_hit && !(avoid_valid && (word_phase == avoid_phase));
  assign keep_parity = (state_next == LANE_UP) ||
                       (state == LANE_ALIGN && state_next == LANE_PHASE) ||
                       (state == LANE_PHASE && state_next == LANE_CHECK);
  assign probe_done = good_count == LOCK_CNT_W'(PROBE_FRAMES - 1);
  assign eof_slot = in_word1 && parity_set;
  assign late_moved = cap_late != cap_late_q;
  assign frame_drop = (state == LANE_CHECK || state == LANE_UP) && !cap_live;
  assign good_done = ({1'b0, good_count} + 1'b1) >= {1'b0, cfg.glb.lock_good};
  assign bad_done = ({1'b0, bad_count} + 1'b1) >= {1'b0, cfg.glb.loss_bad};

  always_comb begin
    state_next = state;
    if (!rx_active || frame_drop) begin
      state_next = LANE_DOWN;
    end else begin
      case (state)
        LANE_DOWN: state_next = LANE_ALIGN;
        LANE_ALIGN: begin
          if (probing && eof_slot && frame_good && probe_done) state_next = LANE_PHASE;
        end
        LANE_PHASE: begin
          if (phase_ready && path_valid) state_next = LANE_CHECK;
        end
        LANE_CHECK: begin
          if (!path_valid) begin
            state_next = LANE_PHASE;
          end else if (!late_moved && eof_slot) begin
            if (frame_good && good_done) begin
              state_next = LANE_UP;
            end else if (!frame_good && bad_done) begin
              state_next = LANE_ALIGN;
            end
          end
        end
        LANE_UP: begin
          if (late_moved) begin
            state_next = LANE_CHECK;
          end else if (eof_slot && !frame_good && bad_done) begin
            state_next = LANE_ALIGN;
          end
        end
        default:   state_next = LANE_DOWN;
      endcase
    end
  end

  nsk_tmr_reg #(
    .WIDTH      (3),
    .RESET_VALUE(LANE_DOWN)
  ) u_state (
    .clk     (clk_core),
    .rst_n   (rst_core_n),
    .load    (1'b1),
    .d       (state_next),
    .q       (state_voted),
    .mismatch     (state_mismatch),
    .uncorrectable(state_uncorrectable)
  );

  // Frame position and lock counters
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      in_word1    <= 1'b0;
      parity_set  <= 1'b0;
      word_phase  <= 1'b0;
      pick_phase  <= 1'b0;
      avoid_valid <= 1'b0;
      avoid_phase <= 1'b0;
      probe_retry <= 1'b0;
      good_count  <= '0;
      bad_count   <= '0;
      search_req  <= 1'b0;
      probing     <= 1'b0;
    end else begin
      search_req <= (state == LANE_ALIGN) && !search_ack_core && !probing;
      word_phase <= !word_phase;

      // Probe of a found boundary: PROBE_FRAMES frames with good CRC on the
      // path at hand, or a new search at once. A false boundary in repeated
      // frames would otherwise cost a whole phase wait.
      if (state != LANE_ALIGN) begin
        probing <= 1'b0;
      end else if (!probing) begin
        probing <= search_req && search_ack_core;
      end else if ((eof_slot && !frame_good && probe_retry) ||
                   (picking && bad_count == PROBE_LIMIT)) begin
        probing <= 1'b0;
      end

      if (picking) begin
        in_word1   <= pick_ok;
        parity_set <= pick_ok;
        if (pick_ok) pick_phase <= word_phase;
      end else begin
        in_word1 <= !in_word1;
      end

      // The word parity is kept from the probe to LANE_UP. A frame that
      // fails moves the next pick to the other parity, because both words
      // of a repeated frame can show the header pattern.
      if (state_next != state) begin
        parity_set  <= keep_parity;
        avoid_valid <= 1'b0;
        probe_retry <= 1'b0;
        good_count  <= '0;
        bad_count   <= '0;
      end else if (state == LANE_CHECK && late_moved) begin
        parity_set  <= 1'b0;
        avoid_valid <= 1'b0;
        good_count  <= '0;
      end else if (state == LANE_ALIGN && !probing) begin
        parity_set  <= 1'b0;
        avoid_valid <= 1'b0;
        probe_retry <= 1'b0;
        good_count  <= '0;
        bad_count   <= '0;
      end else if (eof_slot && (probing || state == LANE_CHECK || state == LANE_UP)) begin
        if (frame_good) begin
          avoid_valid <= 1'b0;
          good_count  <= good_count + 1'b1;
          bad_count   <= probing ? bad_count : '0;
        end else begin
          good_count <= '0;
          bad_count  <= probing ? '0 : bad_count + 1'b1;
          if (state != LANE_UP) begin
            parity_set  <= 1'b0;
            avoid_valid <= 1'b1;
            avoid_phase <= pick_phase;
            probe_retry <= probing;
          end
        end
      end else if (picking) begin
        // The avoided parity is skipped for one word only. Word 1 of an idle
        // frame never shows the header, so a longer block would leave a lane
        // whose failed frame had the right parity with no word to pick.
        if (avoid_valid && word_phase == avoid_phase) avoid_valid <= 1'b0;
        if (probing) bad_count <= bad_count + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic frame_start;
  logic frame_end;
  logic hdr_err_q;
  logic crc_err_q;
  logic relock_q;
  logic lost_q;

  assign lane_up     = state == LANE_UP;
  assign frame_start = lane_up && !in_word1 && cap_live;
  assign frame_end   = lane_up && in_word1 && cap_live && live0_q;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      hdr_err_q <= 1'b0;
      crc_err_q <= 1'b0;
      relock_q  <= 1'b0;
      lost_q    <= 1'b0;
    end else begin
      hdr_err_q <= frame_end && !hdr0_q;
      crc_err_q <= frame_end && hdr0_q && !crc_match;
      relock_q  <= (state_next == LANE_UP) && !lane_up;
      lost_q    <= lane_up && (state_next != LANE_UP);
    end
  end

  assign rx.state      = state;
  assign rx.up         = lane_up;
  assign rx.sof        = frame_start;
  assign rx.eof        = frame_end;
  assign rx.crc_ok     = frame_end && frame_good;
  assign rx.dn         = dn_unpack(frame);
  assign rx.up_fields  = up_unpack(frame);
  assign rx.cap_offset = {1'b0, cap_late_q, offset_q};
  assign rx.cap_fall   = path_fall;
  assign rx.cap_late   = cap_late_q;
  assign rx.crc_err    = crc_err_q;
  assign rx.hdr_err    = hdr_err_q;
  assign rx.relock     = relock_q;
  assign rx.lost       = lost_q;
  assign rx.cap_switch = switch_pulse;

endmodule
