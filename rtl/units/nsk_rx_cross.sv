// =============================================================================
// nsk_rx_cross.sv : receive lane crossing and capture path selection
// =============================================================================

module nsk_rx_cross
  import nsk_pkg::*;
#(
  parameter bit HOLD = 1'b1
) (
  input logic clk_core,
  input logic rst_core_n,

  // Receive domain
  input logic              rx_rst_n,
  input logic [WORD_W-1:0] rx_data,
  input logic              rx_live,
  input logic              search_ack,
  input logic              upset_flip,
  input logic              fatal_flip,

  // Phase of this lane and software control
  input logic        [   PHASE_W-1:0] phase_in,
  input logic        [SUBCYCLE_W-1:0] phase_sub_in,
  input logic                         phase_valid_in,
  input logic                         phase_update_in,
  input logic                         force_path,
  input logic                         force_fall,
  input logic                         reselect,
  input logic                         follow_hold,
  input lane_state_e                  state,

  // Equalization step of the port's own transmit lane
  input logic              step_take,
  input logic signed [3:0] step_codes,

  // Core domain
  output logic                    rx_active,
  output logic                    search_ack_core,
  output logic                    rx_upset,
  output logic                    rx_upset_fatal,
  output logic                    phase_ready,
  output logic                    phase_taken,
  output logic                    path_valid,
  output logic                    path_fall,
  output logic                    switch_pulse,
  output logic                    cap_late_q,
  output logic                    cap_moved,
  output logic                    cap_hold,
  output logic [CAP_OFFSET_W-1:0] offset_q,
  output logic [      WORD_W-1:0] cap_word,
  output logic                    cap_live,
  output logic                    cap_skip,
  output logic                    path_upset,
  output logic                    path_upset_fatal
);

  // The selection works on the phase in codes of T/256. A code is exactly
  // 239 phase units, so a step of s codes moves the code by s and leaves the
  // remainder below one code alone.
  localparam int OFFSET_W = CAP_OFFSET_W + 2;

  // verilog_format: off
  localparam logic        [SUBCYCLE_W-1:0] CODE_1_8     = SUBCYCLE_W'(32);
  localparam logic        [SUBCYCLE_W-1:0] CODE_2_8     = SUBCYCLE_W'(64);
  localparam logic        [SUBCYCLE_W-1:0] CODE_3_8     = SUBCYCLE_W'(96);
  localparam logic        [SUBCYCLE_W-1:0] CODE_4_8     = SUBCYCLE_W'(128);
  localparam logic        [SUBCYCLE_W-1:0] CODE_5_8     = SUBCYCLE_W'(160);
  localparam logic        [SUBCYCLE_W-1:0] CODE_6_8     = SUBCYCLE_W'(192);
  localparam logic        [SUBCYCLE_W-1:0] CODE_7_8     = SUBCYCLE_W'(224);
  localparam logic signed [  OFFSET_W-1:0] OFFSET_JUMP  = OFFSET_W'(64);
  localparam logic signed [  OFFSET_W-1:0] OFFSET_HALF  = OFFSET_W'(128);
  localparam logic signed [  OFFSET_W-1:0] OFFSET_FALL  = OFFSET_W'(192);
  localparam logic signed [  OFFSET_W-1:0] OFFSET_HOLD  = OFFSET_W'(320);
  localparam logic signed [  OFFSET_W-1:0] OFFSET_UPPER = OFFSET_W'(448);
  localparam logic signed [  OFFSET_W-1:0] OFFSET_LIMIT = OFFSET_W'(608);
  localparam logic        [   PHASE_W-1:0] CODE_UNITS   = PHASE_W'(DDMTD_N);

  // Selections in order of capture offset, as {hold, fall}
  localparam logic [1:0] SEL_DIRECT      = 2'b00;
  localparam logic [1:0] SEL_FALL        = 2'b01;
  localparam logic [1:0] SEL_DIRECT_HELD = 2'b10;
  localparam logic [1:0] SEL_FALL_HELD   = 2'b11;
  // verilog_format: on

  localparam int PHASE_UPDATES = 2;
  localparam int FRESH_W = 2;

  // ===========================================================================
  // Status into the core domain
  // ===========================================================================

  logic upset_flip_core;
  logic fatal_flip_core;
  logic upset_flip_q;
  logic fatal_flip_q;
  logic active_q;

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

  nsk_sync_bit #(
    .STAGES     (2),
    .RESET_VALUE(1'b0)
  ) u_upset_sync (
    .clk  (clk_core),
    .rst_n(rst_core_n),
    .d    (upset_flip),
    .q    (upset_flip_core)
  );

  nsk_sync_bit #(
    .STAGES     (2),
    .RESET_VALUE(1'b0)
  ) u_fatal_sync (
    .clk  (clk_core),
    .rst_n(rst_core_n),
    .d    (fatal_flip),
    .q    (fatal_flip_core)
  );

  // A receive reset clears both toggles, which reaches the core after
  // rx_active has fallen. Edges are taken only while the domain has been
  // active for two cycles, so that clear is never counted as an upset.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      upset_flip_q   <= 1'b0;
      fatal_flip_q   <= 1'b0;
      active_q       <= 1'b0;
      rx_upset       <= 1'b0;
      rx_upset_fatal <= 1'b0;
    end else begin
      upset_flip_q   <= upset_flip_core;
      fatal_flip_q   <= fatal_flip_core;
      active_q       <= rx_active;
      rx_upset       <= rx_active && active_q && (upset_flip_core != upset_flip_q);
      rx_upset_fatal <= rx_active && active_q && (fatal_flip_core != fatal_flip_q);
    end
  end

  // ===========================================================================
  // Predicted phase
  // ===========================================================================

  typedef struct packed {
    logic                  valid;
    logic                  fall;
    logic                  hold;
    logic                  switched;
    logic                  jump;
    logic                  reselect_wait;
    logic [SUBCYCLE_W-1:0] move_average;
    logic [SUBCYCLE_W-1:0] move_recent;
  } path_t;

  logic                         lane_up;
  logic                         path_check;
  logic        [SUBCYCLE_W-1:0] phase_sub_q;
  logic                         phase_rest_q;
  logic                         phase_ok;
  logic                         phase_update;
  logic                         average_new;
  logic        [   FRESH_W-1:0] phase_fresh;
  path_t                        path;
  path_t                        path_next;
  logic        [SUBCYCLE_W-1:0] step_move;
  logic        [SUBCYCLE_W-1:0] code;
  logic                         late_now;
  logic signed [  OFFSET_W-1:0] offset_now;
  logic signed [  OFFSET_W-1:0] offset_change;
  logic signed [  OFFSET_W-1:0] offset_step;
  logic                         step_up;
  logic                         step_down;
  logic                         hold_limit;
  logic                         now_above_limit;
  logic                         step_above_limit;
  logic                         prefer_fall;
  logic                         fall_low;
  logic                         direct_low;
  logic                         low_margin;
  logic        [           1:0] selection;

  assign lane_up     = state == LANE_UP;
  assign path_check  = state == LANE_PHASE || state == LANE_CHECK;
  assign average_new = phase_update_in && phase_valid_in;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      phase_sub_q  <= '0;
      phase_rest_q <= 1'b0;
      phase_ok     <= 1'b0;
      phase_update <= 1'b0;
    end else begin
      phase_sub_q  <= phase_sub_in;
      phase_rest_q <= phase_in != PHASE_W'(phase_sub_in * CODE_UNITS);
      phase_ok     <= phase_valid_in;
      phase_update <= average_new;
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
  assign phase_taken = phase_update;

  // The samples of an average begin after the average before it, so the
  // prediction holds the steps since the previous result. Sums are kept
  // modulo one period, 256 codes.
  assign step_move = (HOLD && step_take) ? SUBCYCLE_W'(step_codes) : '0;
  assign code = phase_sub_q - path.move_average;

  // Capture offset of the selection at the predicted phase, and after this
  // cycle's step. A step of +s lowers it by s.
  assign late_now = path.fall && (code < CODE_4_8);
  assign offset_now = {2'b00, path.hold && late_now, path.hold ^ late_now, code};
  assign offset_step = offset_now - OFFSET_W'(step_codes);
  assign step_up = step_move != '0 && step_codes < 0;
  assign step_down = step_move != '0 && step_codes > 0;

  // Above 608 by any part of a code, as the phase sits above the code
  assign now_above_limit  = offset_now > OFFSET_LIMIT || (offset_now == OFFSET_LIMIT && phase_rest_q);
  assign step_above_limit = offset_step > OFFSET_LIMIT || (offset_step == OFFSET_LIMIT && phase_rest_q);
  assign hold_limit = selection == SEL_FALL_HELD && now_above_limit;

  // ===========================================================================
  // Capture path selection
  // ===========================================================================

  // Direct path inside [T/4, 3T/4), falling-edge path elsewhere. A path keeps
  // at least T/8 from both launch edges before it is switched.
  assign prefer_fall = !(code >= CODE_2_8 && code < CODE_6_8);
  assign fall_low = (code > CODE_3_8 || (code == CODE_3_8 && phase_rest_q)) && code < CODE_5_8;
  assign direct_low = code < CODE_1_8 || code > CODE_7_8 || (code == CODE_7_8 && phase_rest_q);
  assign low_margin = path.fall ? fall_low : direct_low;
  assign selection = {path.hold, path.fall};

  // A software reselect waits for a trusted phase while the lane is up, and
  // otherwise leaves the choice to the next pass through LANE_PHASE
  always_comb begin
    path_next              = path;
    path_next.switched     = 1'b0;
    path_next.jump         = 1'b0;
    path_next.move_recent  = (average_new ? '0 : path.move_recent) + step_move;
    path_next.move_average = (average_new ? path.move_recent : path.move_average) + step_move;
    if (force_path) begin
      path_next.valid         = 1'b1;
      path_next.fall          = force_fall;
      path_next.hold          = 1'b0;
      path_next.reselect_wait = 1'b0;
    end else if ((reselect || path.reselect_wait) && lane_up) begin
      path_next.reselect_wait = !(phase_ready && phase_ok);
      if (phase_ready && phase_ok) begin
        path_next.fall = prefer_fall;
        path_next.hold = 1'b0;
      end
    end else if (reselect || path.reselect_wait) begin
      path_next.valid         = 1'b0;
      path_next.hold          = 1'b0;
      path_next.reselect_wait = 1'b0;
    end else if (state == LANE_PHASE && phase_ready && phase_ok && !path.valid) begin
      path_next.valid = 1'b1;
      path_next.fall  = prefer_fall;
      path_next.hold  = 1'b0;
    end else if (state == LANE_ALIGN && phase_ok && !path.valid) begin
      path_next.fall = prefer_fall;
    end else if (path.valid && phase_ok && (step_up || step_down)) begin
      // Neighbouring selections deliver a word at the same core edge where
      // both keep their margin, so these changes neither lose nor repeat a
      // word. The jump at 64 repeats one, which the lock discards.
      case (selection)
        SEL_DIRECT: begin
          if (step_up && offset_step >= OFFSET_FALL) begin
            path_next.fall = 1'b1;
          end else if (step_down && offset_step < OFFSET_JUMP) begin
            path_next.fall = 1'b1;
            path_next.jump = 1'b1;
          end
        end
        SEL_FALL: begin
          if (step_up && offset_step >= OFFSET_HOLD) begin
            path_next.fall = 1'b0;
            path_next.hold = HOLD;
          end else if (step_down && offset_step < OFFSET_FALL) begin
            path_next.fall = 1'b0;
          end
        end
        SEL_DIRECT_HELD: begin
          if (step_up && offset_step >= OFFSET_UPPER) begin
            path_next.fall = 1'b1;
          end else if (step_down && offset_step < OFFSET_HOLD) begin
            path_next.fall = 1'b1;
            path_next.hold = 1'b0;
          end
        end
        SEL_FALL_HELD: begin
          if (step_up && step_above_limit) begin
            path_next.fall     = 1'b0;
            path_next.switched = 1'b1;
          end else if (step_down && offset_step < OFFSET_UPPER) begin
            path_next.fall = 1'b0;
          end
        end
      endcase
    end else if (phase_ready && phase_ok && low_margin &&
                 (path_check || (lane_up && (!follow_hold || hold_limit)))) begin
      // A kept path is also checked before the lane comes up. On a path with
      // no margin the capture offset can be a cycle off the edge that took
      // word 0, and the time unit then judges a frame-phase move wrongly.
      // Above 608 the held falling-edge path moves one cycle earlier with
      // one word lost, also inside a follow window.
      path_next.fall     = !path.fall;
      path_next.switched = 1'b1;
    end
  end

  // Path selection and prediction voted, so an upset of one copy never
  // moves the capture edge
  nsk_tmr_reg #(
    .WIDTH      ($bits(path_t)),
    .RESET_VALUE('0)
  ) u_path (
    .clk          (clk_core),
    .rst_n        (rst_core_n),
    .load         (1'b1),
    .d            (path_next),
    .q            (path),
    .mismatch     (path_upset),
    .uncorrectable(path_upset_fatal)
  );

  assign path_valid   = path.valid;
  assign path_fall    = path.fall;
  assign cap_hold     = path.hold;
  assign switch_pulse = path.switched;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      offset_q   <= '0;
      cap_late_q <= 1'b0;
    end else begin
      offset_q   <= CAP_OFFSET_W'(offset_now);
      cap_late_q <= late_now;
    end
  end

  // The capture edge moves when the offset steps by a cycle. The late flag
  // alone does not tell it, because it also changes where phi wraps on the
  // falling-edge path, and the offset runs on without a step there.
  assign offset_change = offset_now - $signed({2'b00, offset_q});
  assign cap_moved     = offset_change >= OFFSET_HALF || offset_change <= -OFFSET_HALF;

  // ===========================================================================
  // Register crossing
  // ===========================================================================

  logic [WORD_W:0] launch;
  logic [WORD_W:0] fall_q;
  logic [WORD_W:0] cap_q;
  logic [WORD_W:0] held_q;
  logic [WORD_W:0] direct_or_held;
  logic            take_fall;
  logic            skip_q;

  assign launch = {rx_live, rx_data};

  // The falling-edge flop is the second capture path of the crossing, it
  // holds data only and is retimed into cap_q on the next rising edge
  always_ff @(negedge clk_core) begin
    fall_q <= launch;
  end

  // The holding register takes from the direct path in every selection but
  // the held falling-edge one, so the change at 320 finds the next word
  // already held
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      held_q <= '0;
    end else if (HOLD) begin
      held_q <= (path.hold && path.fall) ? fall_q : launch;
    end
  end

  assign take_fall      = path.fall && !path.hold;
  assign direct_or_held = (HOLD && path.hold) ? held_q : launch;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      cap_q  <= '0;
      skip_q <= 1'b0;
    end else begin
      cap_q  <= take_fall ? fall_q : direct_or_held;
      skip_q <= path.jump;
    end
  end

  assign cap_word = cap_q[WORD_W-1:0];
  assign cap_live = cap_q[WORD_W];
  assign cap_skip = skip_q;

endmodule
