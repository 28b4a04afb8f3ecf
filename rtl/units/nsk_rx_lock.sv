// =============================================================================
// nsk_rx_lock.sv : receive lane framing, CRC and lock state machine
// =============================================================================

module nsk_rx_lock
  import nsk_pkg::*;
(
  input logic clk_core,
  input logic rst_core_n,

  // Crossing and capture path
  input logic [WORD_W-1:0] cap_word,
  input logic              cap_live,
  input logic              cap_skip,
  input logic              rx_active,
  input logic              search_ack_core,
  input logic              phase_ready,
  input logic              path_valid,
  input logic              cap_moved,
  input logic              phase_taken,
  input logic [       7:0] lock_good,
  input logic [       7:0] loss_bad,

  // Fine code in force on the port's own transmit lane, and its steps
  input logic [FINE_W-1:0] tx_fine,
  input logic              step_take,

  // Lock and frames
  output lane_state_e               state,
  output logic                      search_req,
  output logic                      lane_up,
  output logic                      frame_start,
  output logic                      frame_end,
  output logic                      crc_ok,
  output logic        [FRAME_W-1:0] frame,
  output logic                      hdr_err_q,
  output logic                      crc_err_q,
  output logic                      relock_q,
  output logic                      lost_q,
  output logic                      follow_hold,
  output logic                      realign,
  output logic                      frame_cut,
  output logic                      cut_end,
  output logic                      upset,
  output logic                      upset_fatal
);

  localparam int PROBE_FRAMES = 2;
  localparam logic [7:0] PROBE_LIMIT = 8'd7;

  localparam int HDR_MSB = WORD_W - 1;
  localparam int HDR_LSB = WORD_W - HEADER_W;
  localparam int LOCK_CNT_W = 8;
  localparam int FOLLOW_W = 2;
  localparam logic [FOLLOW_W-1:0] FOLLOW_CHECK = FOLLOW_W'(2);
  localparam logic [FOLLOW_W-1:0] FOLLOW_LAST = FOLLOW_W'(3);

  typedef struct packed {
    lane_state_e           state;
    logic                  search_req;
    logic                  probing;
    logic                  probe_retry;
    logic                  in_word1;
    logic                  parity_set;
    logic                  word_phase;
    logic                  pick_phase;
    logic                  avoid_valid;
    logic                  avoid_phase;
    logic [LOCK_CNT_W-1:0] good_count;
    logic [LOCK_CNT_W-1:0] bad_count;
    logic [FINE_W-1:0]     fine;
    logic                  follow;
    logic [FOLLOW_W-1:0]   follow_count;
    logic                  retry;
  } lock_t;

  localparam int LOCK_W = $bits(lock_t);

  // verilog_format: off
  localparam lock_t LOCK_RESET = '{
    state       : LANE_DOWN,
    search_req  : 1'b0,
    probing     : 1'b0,
    probe_retry : 1'b0,
    in_word1    : 1'b0,
    parity_set  : 1'b0,
    word_phase  : 1'b0,
    pick_phase  : 1'b0,
    avoid_valid : 1'b0,
    avoid_phase : 1'b0,
    good_count  : '0,
    bad_count   : '0,
    fine        : '0,
    follow      : 1'b0,
    follow_count: '0,
    retry       : 1'b0
  };
  // verilog_format: on

  // ===========================================================================
  // Word alignment and CRC
  // ===========================================================================

  logic              hdr_hit;
  logic [WORD_W-1:0] word0_q;
  logic [ CRC_W-1:0] crc0_q;
  logic              hdr0_q;
  logic              live0_q;
  logic              crc_match;
  logic              frame_good;

  assign hdr_hit = cap_live && (cap_word[HDR_MSB:HDR_LSB] == FRAME_HEADER);

  // Word-0 CRC part registered alongside the held word 0. A word repeated
  // at a capture jump is passed over, so the frame pairs the words around it.
  // The repeated word carries the live bit of its original, so live0_q
  // follows every word.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      word0_q <= '0;
      crc0_q  <= '0;
      hdr0_q  <= 1'b0;
      live0_q <= 1'b0;
    end else begin
      live0_q <= cap_live;
      if (!cap_skip) begin
        word0_q <= cap_word;
        crc0_q  <= crc16_word0(cap_word);
        hdr0_q  <= hdr_hit;
      end
    end
  end

  assign frame      = {word0_q, cap_word};
  assign crc_match  = (crc0_q ^ crc16_word1(cap_word[WORD_W-1:CRC_W])) == cap_word[CRC_W-1:0];
  assign frame_good = hdr0_q && live0_q && cap_live && crc_match;

  // ===========================================================================
  // Lock state machine
  // ===========================================================================

  lock_t       lock;
  lock_t       lock_next;
  lane_state_e state_next;
  logic        pick_ok;
  logic        picking;
  logic        keep_parity;
  logic        good_done;
  logic        bad_done;
  logic        eof_slot;
  logic        probe_done;
  logic        frame_drop;

  assign state = lock.state;
  assign search_req = lock.search_req;
  assign picking = (state == LANE_CHECK || lock.probing) && !lock.parity_set && !cap_skip;
  assign pick_ok = hdr_hit && !(lock.avoid_valid && (lock.word_phase == lock.avoid_phase));
  assign keep_parity = (state_next == LANE_UP) ||
                       (state == LANE_ALIGN && state_next == LANE_PHASE) ||
                       (state == LANE_PHASE && state_next == LANE_CHECK);
  assign probe_done = lock.good_count == LOCK_CNT_W'(PROBE_FRAMES - 1);
  assign eof_slot = lock.in_word1 && lock.parity_set && !cap_skip;
  assign frame_drop = (state == LANE_CHECK || state == LANE_UP) && !cap_live;
  assign good_done = ({1'b0, lock.good_count} + 1'b1) >= {1'b0, lock_good};
  assign bad_done = ({1'b0, lock.bad_count} + 1'b1) >= {1'b0, loss_bad};

  // The frame after a failed one is tried one word later
  assign realign = lock.follow && lock.retry && (state == LANE_UP) && frame_good && !cap_skip;
  assign follow_hold = lock.follow && (lock.follow_count < FOLLOW_CHECK);

  always_comb begin
    state_next = state;
    if (!rx_active || frame_drop) begin
      state_next = LANE_DOWN;
    end else begin
      case (state)
        LANE_DOWN: state_next = LANE_ALIGN;
        LANE_ALIGN: begin
          if (lock.probing && eof_slot && frame_good && probe_done) state_next = LANE_PHASE;
        end
        LANE_PHASE: begin
          if (phase_ready && path_valid) state_next = LANE_CHECK;
        end
        LANE_CHECK: begin
          if (!path_valid) begin
            state_next = LANE_PHASE;
          end else if (!cap_moved && eof_slot) begin
            if (frame_good && good_done) begin
              state_next = LANE_UP;
            end else if (!frame_good && bad_done) begin
              state_next = LANE_ALIGN;
            end
          end
        end
        LANE_UP: begin
          if (cap_moved && !lock.follow) begin
            state_next = LANE_CHECK;
          end else if (eof_slot && !frame_good && bad_done) begin
            state_next = LANE_ALIGN;
          end
        end
        default:   state_next = LANE_DOWN;
      endcase
    end
  end

  // Frame position and lock counters
  always_comb begin
    lock_next            = lock;
    lock_next.state      = state_next;
    lock_next.search_req = (state == LANE_ALIGN) && !search_ack_core && !lock.probing;
    lock_next.word_phase = lock.word_phase ^ !cap_skip;
    lock_next.retry      = cap_skip ? lock.retry : frame_cut;

    // Follow window of a step or fine-code change on the port's own
    // transmit lane
    lock_next.fine       = tx_fine;
    if (tx_fine != lock.fine || step_take) begin
      lock_next.follow       = 1'b1;
      lock_next.follow_count = '0;
    end else if (state == LANE_UP && state_next != LANE_UP) begin
      lock_next.follow = 1'b0;
    end else if (lock.follow && phase_taken) begin
      lock_next.follow       = lock.follow_count != FOLLOW_LAST;
      lock_next.follow_count = lock.follow_count + 1'b1;
    end

    // Probe of a found boundary: PROBE_FRAMES frames with good CRC on the
    // path at hand, or a new search at once. A false boundary in repeated
    // frames would otherwise cost a whole phase wait.
    if (state != LANE_ALIGN) begin
      lock_next.probing = 1'b0;
    end else if (!lock.probing) begin
      lock_next.probing = lock.search_req && search_ack_core;
    end else if ((eof_slot && !frame_good && lock.probe_retry) ||
                 (picking && lock.bad_count == PROBE_LIMIT)) begin
      lock_next.probing = 1'b0;
    end

    if (picking) begin
      lock_next.in_word1   = pick_ok;
      lock_next.parity_set = pick_ok;
      if (pick_ok) lock_next.pick_phase = lock.word_phase;
    end else begin
      lock_next.in_word1 = lock.in_word1 ^ !cap_skip;
    end

    // The word parity is kept from the probe to LANE_UP. A frame that
    // fails moves the next pick to the other parity, because both words
    // of a repeated frame can show the header pattern. In CHECK it moves
    // only when the failed word 1 shows the pattern, so that a run of bad
    // frames at the right parity is counted frame by frame.
    if (state_next != state) begin
      lock_next.parity_set  = keep_parity;
      lock_next.avoid_valid = 1'b0;
      lock_next.probe_retry = 1'b0;
      lock_next.good_count  = '0;
      lock_next.bad_count   = '0;
    end else if (state == LANE_CHECK && cap_moved) begin
      lock_next.parity_set  = 1'b0;
      lock_next.avoid_valid = 1'b0;
      lock_next.good_count  = '0;
    end else if (state == LANE_ALIGN && !lock.probing) begin
      lock_next.parity_set  = 1'b0;
      lock_next.avoid_valid = 1'b0;
      lock_next.probe_retry = 1'b0;
      lock_next.good_count  = '0;
      lock_next.bad_count   = '0;
    end else if (realign) begin
      lock_next.in_word1   = 1'b0;
      lock_next.good_count = lock.good_count + 1'b1;
      lock_next.bad_count  = '0;
    end else if (eof_slot && (lock.probing || state == LANE_CHECK || state == LANE_UP)) begin
      if (frame_good) begin
        lock_next.avoid_valid = 1'b0;
        lock_next.good_count  = lock.good_count + 1'b1;
        lock_next.bad_count   = lock.probing ? lock.bad_count : '0;
      end else begin
        lock_next.good_count = '0;
        lock_next.bad_count  = lock.probing ? '0 : lock.bad_count + 1'b1;
        if (state != LANE_UP) begin
          lock_next.parity_set  = 1'b0;
          lock_next.avoid_valid = lock.probing || hdr_hit;
          lock_next.avoid_phase = lock.pick_phase;
          lock_next.probe_retry = lock.probing;
        end
      end
    end else if (picking) begin
      // The avoided parity is skipped for one word only. Word 1 of an idle
      // frame never shows the header, so a longer block would leave a lane
      // whose failed frame had the right parity with no word to pick.
      if (lock.avoid_valid && lock.word_phase == lock.avoid_phase) lock_next.avoid_valid = 1'b0;
      if (lock.probing) lock_next.bad_count = lock.bad_count + 1'b1;
    end
  end

  // State, frame position and counters are voted together, so an upset of
  // one copy moves neither the lock nor the word parity
  nsk_tmr_reg #(
    .WIDTH      (LOCK_W),
    .RESET_VALUE(LOCK_RESET)
  ) u_lock (
    .clk          (clk_core),
    .rst_n        (rst_core_n),
    .load         (1'b1),
    .d            (lock_next),
    .q            (lock),
    .mismatch     (upset),
    .uncorrectable(upset_fatal)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic slot_end;
  logic slot_passed;

  // A failed frame in a follow window ends one word late, after the check
  // one word off. Its eof is then either the realigned frame or a bad frame
  // end, so slow control sees every failed frame and a reply head still
  // survives a word captured twice.
  assign lane_up     = state == LANE_UP;
  assign slot_end    = lane_up && lock.in_word1 && cap_live && live0_q && !cap_skip;
  assign frame_cut   = slot_end && lock.follow && !frame_good;
  assign slot_passed = (slot_end && !frame_cut) || realign;
  assign cut_end     = lane_up && lock.retry && cap_live && !cap_skip && !realign;
  assign frame_start = lane_up && !lock.in_word1 && cap_live && !realign && !cap_skip;
  assign frame_end   = slot_passed || cut_end;
  assign crc_ok      = slot_passed && frame_good;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      hdr_err_q <= 1'b0;
      crc_err_q <= 1'b0;
      relock_q  <= 1'b0;
      lost_q    <= 1'b0;
    end else begin
      hdr_err_q <= slot_end && !hdr0_q;
      crc_err_q <= slot_end && hdr0_q && !crc_match;
      relock_q  <= (state_next == LANE_UP) && !lane_up;
      lost_q    <= lane_up && (state_next != LANE_UP);
    end
  end

endmodule
