// =============================================================================
// nsk_agg.sv : status aggregation and upstream frame contents
// =============================================================================

module nsk_agg
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
    input logic               clk_core,
    input logic               rst_core_n,
          nsk_cfg_if.unit     cfg,
          nsk_lane_rx_if.core up_rx,
          nsk_dn_rx_if.user   dn_rx,
          nsk_time_if.user    ftime,
          nsk_member_if.user  member,
          nsk_agg_if.agg      agg,
          nsk_upreply_if.agg  upreply,
          nsk_lane_tx_if.core up_tx,
          nsk_stat_if.agg     stat
);

  // Sel edges between the upstream eof register and the selector stage
  localparam int PAD_FRAMES = 5;
  localparam int DOM_PTR_W = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1;
  localparam int COUNT_W = 6;
  localparam int VALID_DELAY = 4;

  logic sel;

  assign sel = ftime.sel;

  // ===========================================================================
  // Status held per port
  // ===========================================================================

  // A port keeps the status of its last good frame while its lane is up. The
  // frame that passes CRC is taken in its own eof cycle, ahead of the held
  // copy, so the reduction below is not a cycle later than the capture.
  logic [  NUM_PORTS-1:0] port_good;
  logic [NUM_DOMAINS-1:0] port_af   [NUM_PORTS];
  logic [NUM_DOMAINS-1:0] port_err  [NUM_PORTS];
  logic [NUM_DOMAINS-1:0] port_thr  [NUM_PORTS];
  logic [NUM_DOMAINS-1:0] held_af_q [NUM_PORTS];
  logic [NUM_DOMAINS-1:0] held_err_q[NUM_PORTS];
  logic [NUM_DOMAINS-1:0] held_thr_q[NUM_PORTS];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_good[p] = dn_rx.up[p] && dn_rx.eof[p] && dn_rx.crc_ok[p];
      if (!dn_rx.up[p]) begin
        port_af[p]  = '0;
        port_err[p] = '0;
        port_thr[p] = '0;
      end else if (port_good[p]) begin
        port_af[p]  = dn_rx.frame[p].almost_full[NUM_DOMAINS-1:0];
        port_err[p] = dn_rx.frame[p].error[NUM_DOMAINS-1:0];
        port_thr[p] = dn_rx.frame[p].throttled[NUM_DOMAINS-1:0];
      end else begin
        port_af[p]  = held_af_q[p];
        port_err[p] = held_err_q[p];
        port_thr[p] = held_thr_q[p];
      end
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        held_af_q[p]  <= '0;
        held_err_q[p] <= '0;
        held_thr_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        held_af_q[p]  <= port_af[p];
        held_err_q[p] <= port_err[p];
        held_thr_q[p] <= port_thr[p];
      end
    end
  end

  // ===========================================================================
  // Almost-full and error, one register stage
  // ===========================================================================

  logic [NUM_DOMAINS-1:0] af_now;
  logic [NUM_DOMAINS-1:0] err_now;
  logic [NUM_DOMAINS-1:0] af_q;
  logic [NUM_DOMAINS-1:0] err_q;

  always_comb begin
    af_now  = '0;
    err_now = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      af_now  = af_now | (port_af[p] & member.dmask[p][NUM_DOMAINS-1:0]);
      err_now = err_now | (port_err[p] & member.dmask[p][NUM_DOMAINS-1:0]);
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      af_q  <= '0;
      err_q <= '0;
    end else begin
      af_q  <= af_now;
      err_q <= err_now;
    end
  end

  assign agg.almost_full = af_q;
  assign agg.error       = err_q;

  // ===========================================================================
  // Throttled count, two register stages
  // ===========================================================================

  // Each half of the ports is counted in the first stage and the halves are
  // added in the second
  localparam int LOW_PORTS = NUM_PORTS / 2;

  logic [COUNT_W-1:0] thr_low_now [NUM_DOMAINS];
  logic [COUNT_W-1:0] thr_high_now[NUM_DOMAINS];
  logic [COUNT_W-1:0] thr_low_q   [NUM_DOMAINS];
  logic [COUNT_W-1:0] thr_high_q  [NUM_DOMAINS];
  logic [COUNT_W-1:0] thr_sum_q   [NUM_DOMAINS];

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      thr_low_now[d]  = '0;
      thr_high_now[d] = '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (p < LOW_PORTS) begin
          thr_low_now[d] = thr_low_now[d] + COUNT_W'(port_thr[p][d] && member.dmask[p][d]);
        end else begin
          thr_high_now[d] = thr_high_now[d] + COUNT_W'(port_thr[p][d] && member.dmask[p][d]);
        end
      end
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        thr_low_q[d]  <= '0;
        thr_high_q[d] <= '0;
        thr_sum_q[d]  <= '0;
      end
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        thr_low_q[d]  <= thr_low_now[d];
        thr_high_q[d] <= thr_high_now[d];
        thr_sum_q[d]  <= thr_low_q[d] + thr_high_q[d];
      end
    end
  end

  // ===========================================================================
  // Maximum fill
  // ===========================================================================

  // The last fill each port reported for each domain is kept, because a
  // trunk port names one domain per frame in turn. A port with one domain
  // counts for it whatever domain the frame names. Loads follow the
  // configured mask rather than the membership, so that a port coming back
  // from a fence or a disable brings no fill from before it.
  logic   [          7:0] port_fill_q[  NUM_PORTS] [NUM_DOMAINS];
  logic   [          7:0] leaf       [NUM_DOMAINS] [  NUM_PORTS];
  logic   [          7:0] max_fill   [NUM_DOMAINS];
  dmask_t                 port_mask  [  NUM_PORTS];
  logic   [NUM_PORTS-1:0] single;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_mask[p] = cfg.port[p].dmask & dmask_t'((1 << NUM_DOMAINS) - 1);
      single[p]    = (port_mask[p] != '0) && ((port_mask[p] & (port_mask[p] - 1'b1)) == '0);
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int d = 0; d < NUM_DOMAINS; d++) port_fill_q[p][d] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (!dn_rx.up[p] || !port_mask[p][d]) begin
            port_fill_q[p][d] <= '0;
          end else if (port_good[p] && (single[p] || (dn_rx.frame[p].fill_dom == DOM_IDX_W'(d)))) begin
            port_fill_q[p][d] <= dn_rx.frame[p].fill;
          end
        end
      end
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_max
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_leaf
      assign leaf[d][p] = member.dmask[p][d] ? port_fill_q[p][d] : '0;
    end

    nsk_agg_max #(
        .NUM_INPUTS(NUM_PORTS),
        .WIDTH     (8)
    ) u_max (
        .clk_core  (clk_core),
        .rst_core_n(rst_core_n),
        .value     (leaf[d]),
        .max_value (max_fill[d])
    );
  end

  logic [VALID_DELAY-1:0] valid_q;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) valid_q <= '0;
    else valid_q <= {valid_q[VALID_DELAY-2:0], 1'b1};
  end

  assign agg.reduce_valid = valid_q[VALID_DELAY-1];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_out
    assign agg.max_fill[d]       = max_fill[d];
    assign stat.agg_max_fill[d]  = max_fill[d];
    assign stat.agg_throttled[d] = thr_sum_q[d];
  end

  assign stat.agg_almost_full = agg.almost_full;
  assign stat.agg_error       = agg.error;

  // ===========================================================================
  // Upstream echo reply, padded to the selector stage
  // ===========================================================================

  typedef struct packed {
    logic                 valid;
    logic [ECHO_ID_W-1:0] id;
    logic [9:0]           offset;
  } echo_t;

  echo_t echo_in;
  echo_t echo_in_q;
  echo_t echo_pad_q[PAD_FRAMES];
  echo_t echo_due;

  assign echo_in.valid  = up_rx.up && up_rx.eof && up_rx.crc_ok
                       && (up_rx.dn.kind == DN_KIND_ECHO_REQ);
  assign echo_in.id = up_rx.dn.payload[DN_PAYLOAD_W-1-:ECHO_ID_W];
  assign echo_in.offset = up_rx.cap_offset;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      echo_in_q <= '0;
      for (int s = 0; s < PAD_FRAMES; s++) echo_pad_q[s] <= '0;
    end else begin
      if (up_rx.eof) echo_in_q <= echo_in;
      else if (sel) echo_in_q.valid <= 1'b0;
      if (sel) begin
        echo_pad_q[0] <= echo_in_q;
        for (int s = 1; s < PAD_FRAMES; s++) echo_pad_q[s] <= echo_pad_q[s-1];
      end
    end
  end

  assign echo_due = echo_pad_q[PAD_FRAMES-1];

  // ===========================================================================
  // Upstream frame contents
  // ===========================================================================

  logic                          tx_valid_q;
  logic       [LANE_COUNT_W-1:0] tx_count_q;
  dmask_t                        tx_throttled_q;
  logic       [             7:0] tx_fill_q;
  logic       [   DOM_PTR_W-1:0] fill_ptr_q;
  logic       [   DOM_PTR_W-1:0] tx_fill_dom_q;
  up_shared_t                    tx_shared_q;
  up_shared_t                    echo_reply;
  dmask_t                        throttled_any;

  // The turnaround runs from the launching rx_clk edge of the request to the
  // launch of the reply, ECHO_TURNAROUND core cycles after its capture.
  assign echo_reply.kind = UP_KIND_ECHO_REPLY;
  assign echo_reply.payload = {
    echo_due.id, ECHO_TURN_W'(ECHO_TURNAROUND * FINE_STEPS) + ECHO_TURN_W'(echo_due.offset)
  };

  always_comb begin
    throttled_any = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) throttled_any[d] = (thr_sum_q[d] != '0);
  end

  // A reply body must follow its head in the next frame, so a head waits
  // when an echo reply is due in that frame
  logic head_blocked;
  logic reply_take;

  assign head_blocked  = (upreply.frame.kind == UP_KIND_REPLY_HEAD)
                      && echo_pad_q[PAD_FRAMES-2].valid;
  assign reply_take = upreply.valid && !echo_due.valid && !head_blocked;
  assign upreply.taken = sel && reply_take;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      tx_valid_q     <= 1'b0;
      tx_count_q     <= '0;
      tx_throttled_q <= '0;
      tx_fill_q      <= '0;
      fill_ptr_q     <= '0;
      tx_fill_dom_q  <= '0;
      tx_shared_q    <= '{kind: UP_KIND_IDLE, payload: '0};
    end else begin
      tx_valid_q <= sel;
      if (sel) begin
        tx_count_q     <= ftime.frame_count[LANE_COUNT_W-1:0];
        tx_throttled_q <= throttled_any;
        tx_fill_q      <= max_fill[fill_ptr_q];
        tx_fill_dom_q  <= fill_ptr_q;
        fill_ptr_q     <= (fill_ptr_q == DOM_PTR_W'(NUM_DOMAINS - 1)) ? '0 : fill_ptr_q + 1'b1;
        if (echo_due.valid) tx_shared_q <= echo_reply;
        else if (reply_take) tx_shared_q <= upreply.frame;
        else tx_shared_q <= '{kind: UP_KIND_IDLE, payload: '0};
      end
    end
  end

  assign up_tx.valid       = tx_valid_q;
  assign up_tx.frame_count = tx_count_q;
  assign up_tx.throttled   = tx_throttled_q;
  assign up_tx.fill        = tx_fill_q;
  assign up_tx.fill_dom    = DOM_IDX_W'(tx_fill_dom_q);
  assign up_tx.up_shared   = tx_shared_q;
  assign up_tx.almost_full = dmask_t'(agg.almost_full);
  assign up_tx.error       = dmask_t'(agg.error);

  // Downstream-format fields and updates are unused on the upstream lane
  assign up_tx.fc          = '0;
  assign up_tx.shared      = '{kind: DN_KIND_IDLE, payload: '0};
  assign up_tx.credit      = '0;
  assign up_tx.dmask       = '0;
  assign up_tx.eq_push     = 1'b0;
  assign up_tx.eq_frame    = '0;
  assign up_tx.eq_depth    = '0;
  assign up_tx.eq_parity   = 1'b0;
  assign up_tx.eq_fine     = '0;
  assign up_tx.eq_size     = '0;
  assign up_tx.eq_spacing  = '0;

  // ===========================================================================
  // Upstream commands lost to CRC errors
  // ===========================================================================

  logic crc_cmd_drop_q;

  // The fields of a bad frame are a best guess, so the count covers bad
  // frames that appear to carry a command.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      crc_cmd_drop_q <= 1'b0;
    end else begin
      crc_cmd_drop_q <= up_rx.up && up_rx.eof && !up_rx.crc_ok
                     && ((up_rx.dn.fc.code != CODE_NONE) || (up_rx.dn.kind == DN_KIND_CMDS));
    end
  end

  assign stat.up_crc_cmd_drop = crc_cmd_drop_q;

endmodule
