// =============================================================================
// nsk_rx_cross.sv : receive lane crossing and capture path selection
// =============================================================================

module nsk_rx_cross
  import nsk_pkg::*;
(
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

  // Core domain
  output logic                  rx_active,
  output logic                  search_ack_core,
  output logic                  rx_upset,
  output logic                  rx_upset_fatal,
  output logic                  phase_ready,
  output logic                  phase_taken,
  output logic                  path_valid,
  output logic                  path_fall,
  output logic                  switch_pulse,
  output logic                  cap_late,
  output logic                  cap_late_q,
  output logic [SUBCYCLE_W-1:0] offset_q,
  output logic [    WORD_W-1:0] cap_word,
  output logic                  cap_live,
  output logic                  path_upset,
  output logic                  path_upset_fatal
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
  // Capture path selection
  // ===========================================================================

  typedef struct packed {
    logic valid;
    logic fall;
    logic switched;
    logic reselect_wait;
  } path_t;

  logic                  lane_up;
  logic                  path_check;
  logic [   PHASE_W-1:0] phase_q;
  logic                  phase_ok;
  logic                  phase_update;
  logic [   FRESH_W-1:0] phase_fresh;
  path_t                 path;
  path_t                 path_next;
  logic                  prefer_fall;
  logic                  low_margin;
  logic [SUBCYCLE_W-1:0] phase_sub_q;

  assign lane_up    = state == LANE_UP;
  assign path_check = state == LANE_PHASE || state == LANE_CHECK;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      phase_q      <= '0;
      phase_sub_q  <= '0;
      phase_ok     <= 1'b0;
      phase_update <= 1'b0;
    end else begin
      phase_q      <= phase_in;
      phase_sub_q  <= phase_sub_in;
      phase_ok     <= phase_valid_in;
      phase_update <= phase_update_in && phase_valid_in;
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

  // Direct path inside [T/4, 3T/4), falling-edge path elsewhere. A path keeps
  // at least T/8 from both launch edges before it is switched.
  assign prefer_fall = !(phase_q >= PH_2_8 && phase_q < PH_6_8);
  assign low_margin  = path_fall ? (phase_q > PH_3_8 && phase_q < PH_5_8)
                                 : (phase_q < PH_1_8 || phase_q > PH_7_8);

  // A software reselect waits for a trusted phase while the lane is up, and
  // otherwise leaves the choice to the next pass through LANE_PHASE
  always_comb begin
    path_next          = path;
    path_next.switched = 1'b0;
    if (force_path) begin
      path_next.valid         = 1'b1;
      path_next.fall          = force_fall;
      path_next.reselect_wait = 1'b0;
    end else if ((reselect || path.reselect_wait) && lane_up) begin
      path_next.reselect_wait = !(phase_ready && phase_ok);
      if (phase_ready && phase_ok) path_next.fall = prefer_fall;
    end else if (reselect || path.reselect_wait) begin
      path_next.valid         = 1'b0;
      path_next.reselect_wait = 1'b0;
    end else if (state == LANE_PHASE && phase_ready && phase_ok && !path.valid) begin
      path_next.valid = 1'b1;
      path_next.fall  = prefer_fall;
    end else if (state == LANE_ALIGN && phase_ok && !path.valid) begin
      path_next.fall = prefer_fall;
    end else if (phase_ready && phase_ok && low_margin && (path_check || (lane_up && !follow_hold))) begin
      // A kept path is also checked before the lane comes up. On a path with
      // no margin the capture offset can be a cycle off the edge that took
      // word 0, and the time unit then judges a frame-phase move wrongly.
      path_next.fall     = !path.fall;
      path_next.switched = 1'b1;
    end
  end

  // Path selection voted, so an upset of one copy never moves the capture edge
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
  assign switch_pulse = path.switched;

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

  logic [WORD_W:0] launch;
  logic [WORD_W:0] fall_q;
  logic [WORD_W:0] cap_q;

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

endmodule
