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
         nsk_step_if.rx                            step,
         nsk_lane_rx_if.lane                       rx
);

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
  // Header search in the receive domain
  // ===========================================================================

  logic [WORD_W-1:0] rx_data;
  logic              rx_live;
  logic              search_req;
  logic              search_ack;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       1:0] search_state;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              upset_flip;
  logic              fatal_flip;

  nsk_rx_search u_search (
    .rx_clk      (rx_clk),
    .rx_rst_n    (rx_rst_n),
    .rx_word     (rx_word),
    .search_req  (search_req),
    .rx_data     (rx_data),
    .rx_live     (rx_live),
    .search_ack  (search_ack),
    .rx_bitslip  (rx_bitslip),
    .search_state(search_state),
    .upset_flip  (upset_flip),
    .fatal_flip  (fatal_flip)
  );

  // ===========================================================================
  // Crossing and capture path
  // ===========================================================================

  logic                           force_path;
  logic                           force_fall;
  logic                           rx_active;
  logic                           search_ack_core;
  logic                           search_upset;
  logic                           search_upset_fatal;
  logic                           phase_ready;
  logic                           phase_taken;
  logic                           follow_hold;
  logic                           path_valid;
  logic                           path_fall;
  logic                           switch_pulse;
  logic                           cap_late_q;
  logic                           cap_moved;
  logic                           cap_hold;
  logic        [CAP_OFFSET_W-1:0] offset_q;
  logic        [      WORD_W-1:0] cap_word;
  logic                           cap_live;
  logic                           cap_skip;
  logic                           step_take;
  logic signed [             3:0] step_codes;
  logic                           path_upset;
  logic                           path_upset_fatal;
  logic        [      FINE_W-1:0] follow_fine;
  lane_state_e                    state;

  if (UPLINK) begin : g_up_force
    assign force_path = cfg.up_cap_force;
    assign force_fall = cfg.up_cap_force_fall;
  end else begin : g_dn_force
    assign force_path = cfg.port[LANE].cap_force;
    assign force_fall = cfg.port[LANE].cap_force_fall;
  end

  // The upstream lane never follows a fine-code change and takes no step
  assign follow_fine = UPLINK ? '0 : rx.tx_fine;
  assign step_take   = UPLINK ? 1'b0 : step.take;
  assign step_codes  = UPLINK ? '0 : step.codes;

  nsk_rx_cross #(
    .HOLD(!UPLINK)
  ) u_cross (
    .clk_core        (clk_core),
    .rst_core_n      (rst_core_n),
    .rx_rst_n        (rx_rst_n),
    .rx_data         (rx_data),
    .rx_live         (rx_live),
    .search_ack      (search_ack),
    .upset_flip      (upset_flip),
    .fatal_flip      (fatal_flip),
    .phase_in        (phase.phase[LANE]),
    .phase_sub_in    (phase.sub[LANE]),
    .phase_valid_in  (phase.valid[LANE]),
    .phase_update_in (phase.update[LANE]),
    .force_path      (force_path),
    .force_fall      (force_fall),
    .reselect        (cfg.cap_reselect[LANE]),
    .follow_hold     (follow_hold),
    .state           (state),
    .step_take       (step_take),
    .step_codes      (step_codes),
    .rx_active       (rx_active),
    .search_ack_core (search_ack_core),
    .rx_upset        (search_upset),
    .rx_upset_fatal  (search_upset_fatal),
    .phase_ready     (phase_ready),
    .phase_taken     (phase_taken),
    .path_valid      (path_valid),
    .path_fall       (path_fall),
    .switch_pulse    (switch_pulse),
    .cap_late_q      (cap_late_q),
    .cap_moved       (cap_moved),
    .cap_hold        (cap_hold),
    .offset_q        (offset_q),
    .cap_word        (cap_word),
    .cap_live        (cap_live),
    .cap_skip        (cap_skip),
    .path_upset      (path_upset),
    .path_upset_fatal(path_upset_fatal)
  );

  // ===========================================================================
  // Framing and lock
  // ===========================================================================

  logic               lane_up;
  logic               frame_start;
  logic               frame_end;
  logic               crc_ok;
  logic [FRAME_W-1:0] frame;
  logic               hdr_err_q;
  logic               crc_err_q;
  logic               relock_q;
  logic               lost_q;
  logic               lock_upset;
  logic               lock_upset_fatal;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic               realign;
  logic               frame_cut;
  logic               cut_end;
  /* verilator lint_on UNUSEDSIGNAL */

  nsk_rx_lock u_lock (
    .clk_core       (clk_core),
    .rst_core_n     (rst_core_n),
    .cap_word       (cap_word),
    .cap_live       (cap_live),
    .cap_skip       (cap_skip),
    .rx_active      (rx_active),
    .search_ack_core(search_ack_core),
    .phase_ready    (phase_ready),
    .path_valid     (path_valid),
    .cap_moved      (cap_moved),
    .phase_taken    (phase_taken),
    .lock_good      (cfg.glb.lock_good),
    .loss_bad       (cfg.glb.loss_bad),
    .tx_fine        (follow_fine),
    .step_take      (step_take),
    .state          (state),
    .search_req     (search_req),
    .lane_up        (lane_up),
    .frame_start    (frame_start),
    .frame_end      (frame_end),
    .crc_ok         (crc_ok),
    .frame          (frame),
    .hdr_err_q      (hdr_err_q),
    .crc_err_q      (crc_err_q),
    .relock_q       (relock_q),
    .lost_q         (lost_q),
    .follow_hold    (follow_hold),
    .realign        (realign),
    .frame_cut      (frame_cut),
    .cut_end        (cut_end),
    .upset          (lock_upset),
    .upset_fatal    (lock_upset_fatal)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign rx.state       = state;
  assign rx.up          = lane_up;
  assign rx.sof         = frame_start;
  assign rx.eof         = frame_end;
  assign rx.crc_ok      = crc_ok;
  assign rx.dn          = dn_unpack(frame);
  assign rx.up_fields   = up_unpack(frame);
  assign rx.cap_offset  = offset_q;
  assign rx.cap_fall    = path_fall;
  assign rx.cap_late    = cap_late_q;
  assign rx.cap_hold    = cap_hold;
  assign step.offset    = offset_q;
  assign rx.crc_err     = crc_err_q;
  assign rx.hdr_err     = hdr_err_q;
  assign rx.relock      = relock_q;
  assign rx.lost        = lost_q;
  assign rx.cap_switch  = switch_pulse;
  assign rx.upset       = lock_upset || search_upset || path_upset;
  assign rx.upset_fatal = lock_upset_fatal || search_upset_fatal || path_upset_fatal;

endmodule
