// =============================================================================
// nsk_cal_echo.sv : echo launch and reply times, round trip
// =============================================================================

module nsk_cal_echo
  import nsk_pkg::*;
  import nsk_cal_pkg::*;
#(
    parameter  int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS,
    localparam int PORT_W    = $clog2(NUM_PORTS)
) (
    input  logic                             clk_core,
    input  logic                             rst_core_n,
           nsk_phase_if.user                 phase,
           nsk_dn_rx_if.user                 dn_rx,
    input  cal_state_e                       state,
    input  logic             [   PORT_W-1:0] port,
    input  logic             [ECHO_ID_W-1:0] req_id,
    input  logic             [NUM_PORTS-1:0] launch,
    input  logic             [   FINE_W-1:0] launch_fine_in[NUM_PORTS],
    output logic                             reply_hit,
    output logic signed      [    ACC_W-1:0] round_trip
);

  // Phase (T/239 counts, PHASE_FRAC_W fraction bits) to T/256 units with
  // FRAC_W fraction bits: multiply by round(2^24 / 239), then shift by 20
  // verilog_format: off
  localparam int                 SCALE_SHIFT = PHASE_SUB_SHIFT - FRAC_W;
  localparam logic [16:0]        SCALE       = PHASE_SUB_MULT;
  localparam int                 PRODUCT_W   = PHASE_W + 17;
  localparam longint             ROUND_HALF  = 1 << (SCALE_SHIFT - 1);
  localparam int                 LATE_FX     = FINE_STEPS << FRAC_W;
  // verilog_format: on

  // ===========================================================================
  // Cycle counter
  // ===========================================================================

  logic [CYCLE_W-1:0] cycle;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + CYCLE_W'(1);
    end
  end

  // ===========================================================================
  // Selected port views
  // ===========================================================================

  logic     [ ECHO_TURN_W-1:0] reply_turn;
  logic     [CAP_OFFSET_W-1:0] reply_offset;
  logic     [     CYCLE_W-1:0] reply_cycle;
  logic     [     PHASE_W-1:0] port_phase;
  up_kind_e                    port_kind;
  logic     [UP_PAYLOAD_W-1:0] port_payload;
  logic     [   ECHO_ID_W-1:0] port_id;
  logic                        port_good;
  logic                        port_reply;

  assign port_kind    = dn_rx.frame[port].kind;
  assign port_payload = dn_rx.frame[port].payload;
  assign port_id      = port_payload[UP_PAYLOAD_W-1-:ECHO_ID_W];
  assign port_good    = dn_rx.eof[port] && dn_rx.crc_ok[port];
  assign port_reply   = port_kind == UP_KIND_ECHO_REPLY && port_id == req_id;

  // The frame fields are combinational from the lane in its eof cycle, so
  // they are registered before any use
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      reply_hit    <= 1'b0;
      reply_turn   <= '0;
      reply_offset <= '0;
      reply_cycle  <= '0;
      port_phase   <= '0;
    end else begin
      reply_hit    <= port_good && port_reply;
      reply_turn   <= port_payload[ECHO_TURN_W-1:0];
      reply_offset <= dn_rx.cap_offset[port];
      reply_cycle  <= cycle;
      port_phase   <= phase.phase[port];
    end
  end

  // ===========================================================================
  // Round trip of one echo
  // ===========================================================================

  logic        [     CYCLE_W-1:0] launch_cycle;
  logic        [      FINE_W-1:0] launch_fine;
  logic        [     CYCLE_W-1:0] capture_cycle;
  logic        [     CYCLE_W-1:0] gap;
  logic        [ ECHO_TURN_W-1:0] far_turn;
  logic        [CAP_OFFSET_W-1:0] hub_offset;
  // Low product bits are the rounding remainder of the constant multiply
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   PRODUCT_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  PHASE_FX_W-1:0] phase_fx;
  logic        [             8:0] phase_whole;
  // Only the whole cycles of the gap are used
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [CAP_OFFSET_W-1:0] whole_gap;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [             1:0] whole_cycles;
  logic signed [       ACC_W-1:0] hub_fx;
  logic signed [       ACC_W-1:0] coarse;

  // Taken modulo the counter width before it is widened
  assign gap = capture_cycle - launch_cycle;

  // The lane's whole-step offset tells a late capture and the held cycle by
  // 256 extra steps each. It is compared with the fine phase instead of read
  // from its upper bits, so a phase just either side of the 0/239 wrap gives
  // the same capture time.
  always_comb begin
    product      = PRODUCT_W'(port_phase) * PRODUCT_W'(SCALE) + PRODUCT_W'(ROUND_HALF);
    coarse       = $signed(ACC_W'(gap) << FINE_W) - $signed(ACC_W'(launch_fine));
    coarse       = coarse - $signed(ACC_W'(far_turn));
    phase_whole  = phase_fx[FRAC_W+:9];
    whole_gap    = hub_offset - CAP_OFFSET_W'(phase_whole) + CAP_OFFSET_W'(128);
    whole_cycles = whole_gap[CAP_OFFSET_W-1-:2];
    hub_fx       = $signed(ACC_W'(phase_fx)) + $signed(ACC_W'(whole_cycles) * ACC_W'(LATE_FX));
    round_trip   = (coarse <<< FRAC_W) - hub_fx;
  end

  // ===========================================================================
  // Measurement registers
  // ===========================================================================

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      launch_cycle  <= '0;
      launch_fine   <= '0;
      capture_cycle <= '0;
      far_turn      <= '0;
      hub_offset    <= '0;
      phase_fx      <= '0;
    end else begin
      if (state == CAL_LAUNCH && launch[port]) begin
        launch_cycle <= cycle;
        launch_fine  <= launch_fine_in[port];
      end
      // Word 0 was captured in the sof cycle, one before the eof cycle seen
      if (state == CAL_REPLY && reply_hit) begin
        capture_cycle <= reply_cycle - CYCLE_W'(1);
        far_turn      <= reply_turn;
        hub_offset    <= reply_offset;
      end
      if (state == CAL_CONVERT) begin
        phase_fx <= product[SCALE_SHIFT+:PHASE_FX_W];
      end
    end
  end

endmodule
