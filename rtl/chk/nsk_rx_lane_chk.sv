// =============================================================================
// nsk_rx_lane_chk.sv : receive lane assertions
// =============================================================================

module nsk_rx_lane_chk
  import nsk_pkg::*;
(
  input logic              clk_core,
  input logic              rst_core_n,
  input logic              rx_clk,
  input logic              rx_rst_n,
  input logic              rx_rst_src_n,
  input logic              rx_bitslip,
  input logic        [1:0] search_state,
  input logic              search_req,
  input logic              search_ack_core,
  input lane_state_e       state,
  input logic              lane_up,
  input logic              rx_active,
  input logic              cap_live,
  input logic              frame_start,
  input logic              frame_end,
  input logic              crc_ok,
  input logic              realign,
  input logic              frame_cut,
  input logic              relock,
  input logic              lost,
  input logic              switch_pulse,
  input logic              path_valid,
  input logic              path_fall
);

  localparam logic [1:0] SEARCH_SETTLE = 2'd0;

  // ===========================================================================
  // Frame timing
  // ===========================================================================

  // Word 1 follows word 0 unless a receive reset or a follow window cuts
  // the frame
  a_eof_after_sof :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    frame_start |=> frame_end || frame_cut || !lane_up || !cap_live);

  // A frame passed one word off follows the failed frame's eof
  a_sof_before_eof :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) frame_end && !realign |-> $past(
    frame_start
  ));

  a_realign_after_cut :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) realign |-> crc_ok && $past(
    frame_cut
  ));

  a_cut_not_passed :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) frame_cut |-> !frame_end);

  a_no_back_to_back :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !(frame_start && frame_end));

  a_crc_ok_in_eof :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) crc_ok |-> frame_end);

  // No transfer from a receive domain in reset
  a_live_transfer :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    (frame_start || frame_end) |-> cap_live && lane_up);

  // ===========================================================================
  // Lock state machine
  // ===========================================================================

  a_state_legal :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    state inside {LANE_DOWN, LANE_ALIGN, LANE_PHASE, LANE_CHECK, LANE_UP});

  a_relock_or_lost :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !(relock && lost));

  a_up_needs_path :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) lane_up |-> path_valid);

  a_down_when_inactive :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !rx_active |=> state == LANE_DOWN);

  // Search request held until acknowledged or abandoned
  a_req_held :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    search_req && !search_ack_core && state == LANE_ALIGN |=> search_req || state != LANE_ALIGN);

  a_switch_moves_path :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
    switch_pulse |-> path_fall != $past(
      path_fall
  ));

  // ===========================================================================
  // Receive domain
  // ===========================================================================

  // The receive domain holds random state until its reset synchronizer has
  // seen a first rx_clk edge, so a core reset also disables these. A
  // simulation that starts with the lock low sees no edge on the reset
  // source, and a random synchronizer can then read as released until the
  // first rx_clk edge, so the reset source disables them as well.
  a_slip_settles :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n || !rx_rst_src_n || !rst_core_n)
    rx_bitslip |-> search_state == SEARCH_SETTLE);

  a_slip_pulse :
  assert property (@(posedge rx_clk) disable iff (!rx_rst_n || !rx_rst_src_n || !rst_core_n)
    rx_bitslip |=> !rx_bitslip);

endmodule

bind nsk_rx_lane nsk_rx_lane_chk u_chk (
  .clk_core       (clk_core),
  .rst_core_n     (rst_core_n),
  .rx_clk         (rx_clk),
  .rx_rst_n       (rx_rst_n),
  .rx_rst_src_n   (rx_rst_src_n),
  .rx_bitslip     (rx_bitslip),
  .search_state   (search_state),
  .search_req     (search_req),
  .search_ack_core(search_ack_core),
  .state          (state),
  .lane_up        (lane_up),
  .rx_active      (rx_active),
  .cap_live       (cap_live),
  .frame_start    (frame_start),
  .frame_end      (frame_end),
  .crc_ok         (rx.crc_ok),
  .realign        (realign),
  .frame_cut      (frame_cut),
  .relock         (relock_q),
  .lost           (lost_q),
  .switch_pulse   (switch_pulse),
  .path_valid     (path_valid),
  .path_fall      (path_fall)
);
