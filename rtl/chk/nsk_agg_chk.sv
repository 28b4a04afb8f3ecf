// =============================================================================
// nsk_agg_chk.sv : bound assertions of aggregation and the upstream frame
// =============================================================================

module nsk_agg_chk
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
    input logic                        clk_core,
    input logic                        rst_core_n,
    input logic                        phase,
    input logic                        sel,
    input logic      [  NUM_PORTS-1:0] port_up,
    input logic      [  NUM_PORTS-1:0] port_eof,
    input logic      [  NUM_PORTS-1:0] port_crc_ok,
    input up_frame_t                   port_frame    [  NUM_PORTS],
    input dmask_t                      dmask         [  NUM_PORTS],
    input logic      [NUM_DOMAINS-1:0] up_almost_full,
    input logic                        up_echo_req,
    input logic                        phase_move,
    input logic                        up_valid,
    input up_kind_e                    up_kind,
    input logic                        reply_valid,
    input logic                        reply_taken,
    input logic      [            5:0] throttled     [NUM_DOMAINS],
    input logic      [NUM_DOMAINS-1:0] port_af       [  NUM_PORTS],
    input logic      [NUM_DOMAINS-1:0] port_err      [  NUM_PORTS],
    input logic      [NUM_DOMAINS-1:0] port_thr      [  NUM_PORTS],
    input logic      [            7:0] port_fill     [  NUM_PORTS][NUM_DOMAINS],
    input dmask_t                      port_mask     [  NUM_PORTS]
);

  default clocking cb @(posedge clk_core);
  endclocking

  default disable iff (!rst_core_n);

  // ===========================================================================
  // Reaction chain, upstream part
  // ===========================================================================

  // Almost-full reported by a member port whose word 1 is captured at c
  logic [  NUM_PORTS-1:0] good;
  logic [NUM_DOMAINS-1:0] reported;
  logic [NUM_DOMAINS-1:0] reported_1;
  logic [NUM_DOMAINS-1:0] reported_2;
  logic [NUM_DOMAINS-1:0] port_reported_q[NUM_PORTS];
  logic [NUM_DOMAINS-1:0] still_reported;

  always_comb begin
    reported = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      good[p] = port_up[p] && port_eof[p] && port_crc_ok[p];
      if (good[p]) reported = reported | NUM_DOMAINS'(port_frame[p].almost_full & dmask[p]);
    end
  end

  // At c+1 the bit still counts unless the port left UP or the domain, or
  // sent a newer good frame
  always_comb begin
    still_reported = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_up[p] && !good[p]) begin
        still_reported = still_reported | (port_reported_q[p] & NUM_DOMAINS'(dmask[p]));
      end
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      reported_1 <= '0;
      reported_2 <= '0;
      for (int p = 0; p < NUM_PORTS; p++) port_reported_q[p] <= '0;
    end else begin
      reported_1 <= reported;
      reported_2 <= still_reported;
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_reported_q[p] <= good[p] ? NUM_DOMAINS'(port_frame[p].almost_full & dmask[p]) : '0;
      end
    end
  end

  // The upstream lane samples word 1 in the phase-0 cycle, which is c+1 or
  // c+2, so the bit is in the frame whose word 0 leaves by c+2
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    a_af_first :
    assert property (reported_1[d] && !phase |-> up_almost_full[d]);
    a_af_second :
    assert property (reported_2[d] && !phase |-> up_almost_full[d]);
    a_thr_range :
    assert property (throttled[d] <= 6'(NUM_PORTS));
  end

  // ===========================================================================
  // Status held per port
  // ===========================================================================

  // Inputs driven from the lanes are registered here first, so every
  // assertion below compares flop outputs
  logic [1:0] live_q;

  always_ff @(posedge clk_core) begin
    live_q <= {live_q[0], rst_core_n};
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [  NUM_DOMAINS-1:0] af;
    logic [  NUM_DOMAINS-1:0] err;
    logic [  NUM_DOMAINS-1:0] thr;
    logic [3*NUM_DOMAINS-1:0] status;
    logic [3*NUM_DOMAINS-1:0] frame_status;
    logic [8*NUM_DOMAINS-1:0] fill_all;
    logic [8*NUM_DOMAINS-1:0] mask_bytes;
    logic                     up_q;
    logic                     good_q;
    logic [3*NUM_DOMAINS-1:0] status_q;
    logic [3*NUM_DOMAINS-1:0] status_2q;
    logic [3*NUM_DOMAINS-1:0] frame_status_q;
    logic [8*NUM_DOMAINS-1:0] fill_q;
    logic [8*NUM_DOMAINS-1:0] mask_bytes_q;

    assign af = port_af[p];
    assign err = port_err[p];
    assign thr = port_thr[p];
    assign status = {af, err, thr};
    assign frame_status = {
      port_frame[p].almost_full[NUM_DOMAINS-1:0],
      port_frame[p].error[NUM_DOMAINS-1:0],
      port_frame[p].throttled[NUM_DOMAINS-1:0]
    };

    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_fill
      assign fill_all[8*d+:8]   = port_fill[p][d];
      assign mask_bytes[8*d+:8] = {8{port_mask[p][d]}};
    end

    always_ff @(posedge clk_core) begin
      up_q           <= port_up[p];
      good_q         <= good[p];
      status_q       <= status;
      status_2q      <= status_q;
      frame_status_q <= frame_status;
      fill_q         <= fill_all;
      mask_bytes_q   <= mask_bytes;
    end

    a_down_zero :
    assert property (live_q[0] && !up_q |-> status_q == '0);
    a_down_fill :
    assert property (live_q[0] && !up_q |-> fill_all == '0);
    a_good_taken :
    assert property (live_q[0] && good_q |-> status_q == frame_status_q);
    a_failed_held :
    assert property (live_q[1] && up_q && !good_q |-> status_q == status_2q);
    a_fill_in_mask :
    assert property (live_q[0] |-> (fill_all & ~mask_bytes_q) == '0);
    a_failed_fill_held :
    assert property (live_q[1] && up_q && !good_q |-> fill_all == (fill_q & mask_bytes_q));
  end

  // ===========================================================================
  // Upstream frame
  // ===========================================================================

  a_valid_after_sel :
  assert property (up_valid == $past(sel));
  a_reply_taken :
  assert property (reply_taken |-> reply_valid && sel);

  // Reply body in the frame right after its head
  up_kind_e last_kind_q;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      last_kind_q <= UP_KIND_IDLE;
    end else if (up_valid) begin
      last_kind_q <= up_kind;
    end
  end

  a_body_after_head :
  assert property (up_valid && last_kind_q == UP_KIND_REPLY_HEAD |-> up_kind[UP_KIND_BODY_BIT]);
  a_body_has_head :
  assert property (up_valid && up_kind[UP_KIND_BODY_BIT] |-> last_kind_q == UP_KIND_REPLY_HEAD);

  // The echo reply leaves ECHO_TURNAROUND cycles after the request's word 0,
  // so its contents are valid 13 cycles after the request's eof cycle. A
  // phase move in between shifts it by one word and is skipped.
  localparam int ECHO_CYCLES = ECHO_TURNAROUND - 3;

  logic [ECHO_CYCLES-1:0] echo_hist;
  logic [ECHO_CYCLES-2:0] echo_moved_hist;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      echo_hist       <= '0;
      echo_moved_hist <= '0;
    end else begin
      echo_hist       <= {echo_hist[ECHO_CYCLES-2:0], up_echo_req};
      echo_moved_hist <= {echo_moved_hist[ECHO_CYCLES-3:0], phase_move};
    end
  end

  a_echo_turn :
  assert property (echo_hist[ECHO_CYCLES-1] && echo_moved_hist == '0
                   |-> up_valid && up_kind == UP_KIND_ECHO_REPLY);

endmodule

bind nsk_agg nsk_agg_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
) u_agg_chk (
    .clk_core      (clk_core),
    .rst_core_n    (rst_core_n),
    .phase         (ftime.phase),
    .sel           (ftime.sel),
    .port_up       (dn_rx.up),
    .port_eof      (dn_rx.eof),
    .port_crc_ok   (dn_rx.crc_ok),
    .port_frame    (dn_rx.frame),
    .dmask         (member.dmask),
    .up_almost_full(up_tx.almost_full[NUM_DOMAINS-1:0]),
    .up_echo_req   (echo_in.valid),
    .phase_move    (up_rx.up && up_rx.sof && ftime.phase),
    .up_valid      (up_tx.valid),
    .up_kind       (up_tx.up_shared.kind),
    .reply_valid   (upreply.valid),
    .reply_taken   (upreply.taken),
    .throttled     (thr_sum_q),
    .port_af       (port_af),
    .port_err      (port_err),
    .port_thr      (port_thr),
    .port_fill     (port_fill_q),
    .port_mask     (port_mask)
);
