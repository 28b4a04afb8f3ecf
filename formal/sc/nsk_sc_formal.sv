// =============================================================================
// nsk_sc_formal.sv : reply buffer proof harness at four ports
// =============================================================================

module nsk_sc_formal
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS    = 4,
    parameter int NUM_DOMAINS  = 2,
    parameter int REPLY_WORDS  = 16,
    parameter int REPLY_WINDOW = 2,
    parameter bit FAR_END      = 1'b0,
    parameter bit FAR_KEPT     = 1'b0
) (
    input logic                      clk_core,
    input logic                      rst_core_n,
    // Lanes
    input logic                      up_eof,
    input logic                      up_crc_ok,
    input dn_frame_t                 up_dn,
    input logic      [NUM_PORTS-1:0] dn_eof,
    input logic      [NUM_PORTS-1:0] dn_crc_ok,
    input up_frame_t                 dn_frame        [NUM_PORTS],
    input logic      [NUM_PORTS-1:0] dn_lost,
    input logic                      up_take,
    // Forwarder side of the allocation interface
    input logic                      rsv_valid,
    input logic                      rsv_domain,
    input logic                      rsv_two,
    input logic                      complete_valid,
    input logic                      complete_domain,
    input logic                      complete_release,
    input logic                      complete_drop,
    input logic                      lookup_hit,
    input logic                      lookup_domain,
    input logic                      lookup_release,
    input logic                      lookup_drop,
    input logic      [NUM_PORTS-1:0] reset_start,
    input logic                      orphans_held,
    // Far ends, used with FAR_END set
    input logic      [NUM_PORTS-1:0] far_start,
    input logic      [NUM_PORTS-1:0] far_head,
    input logic      [NUM_PORTS-1:0] far_ack,
    input logic      [NUM_PORTS-1:0] far_dn_send,
    input logic      [NUM_PORTS-1:0] far_dn_reset,
    input logic      [NUM_PORTS-1:0] far_dn_arrive,
    input logic      [ CREDIT_W-1:0] far_kept_sent,
    input logic      [ CREDIT_W-1:0] far_kept_grant,
    input logic                      far_kept_id
);

  localparam int CELLS = REPLY_WORDS / 2;

  nsk_cfg_if #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) cfg ();
  nsk_lane_rx_if up_rx ();
  nsk_dn_rx_if #(.NUM_PORTS(NUM_PORTS)) dn_rx ();
  nsk_scdn_if #(.NUM_PORTS(NUM_PORTS)) scdn ();
  nsk_sc_alloc_if #(.NUM_PORTS(NUM_PORTS)) alloc ();
  nsk_upreply_if upreply ();
  nsk_credit_if #(.NUM_PORTS(NUM_PORTS)) credit ();
  nsk_stat_if #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) stat ();

  // ===========================================================================
  // Lanes and upstream, free
  // ===========================================================================

  assign up_rx.eof    = up_eof;
  assign up_rx.sof    = 1'b0;
  assign up_rx.crc_ok = up_crc_ok;
  assign up_rx.dn     = up_dn;
  assign up_rx.lost   = 1'b0;

  up_frame_t far_frame[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign dn_rx.frame[p] = FAR_END ? far_frame[p] : dn_frame[p];
  end

  assign dn_rx.up      = '1;
  assign dn_rx.sof     = '0;
  assign dn_rx.eof     = dn_eof;
  assign dn_rx.crc_ok  = dn_crc_ok;
  assign dn_rx.relock  = '0;
  assign dn_rx.lost    = dn_lost;
  assign upreply.taken = up_take && upreply.valid;
  assign scdn.valid    = '0;
  assign scdn.taken    = '0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_scdn
    assign scdn.frame[p] = '0;
  end

  // ===========================================================================
  // Configuration: free initial values, held, within the cells
  // ===========================================================================

  logic [ 9:0] min_cells  [NUM_DOMAINS];
  logic [11:0] pool_cells;

`ifdef FORMAL
  always_ff @(posedge clk_core) begin
    min_cells  <= min_cells;
    pool_cells <= pool_cells;
  end
`else
  // The simulation twin runs one configuration that uses every cell
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) min_cells[d] = 10'd1;
    pool_cells = 12'(CELLS - 2 * NUM_DOMAINS);
  end
`endif

  always_comb begin
    cfg.glb            = '0;
    cfg.glb.pool_cells = pool_cells;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      cfg.dom[d]           = '0;
      cfg.dom[d].weight    = 4'(d + 1);
      cfg.dom[d].min_cells = min_cells[d];
    end
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p] = '0;
  end

  always_comb begin
    assume (32'(min_cells[0]) + 32'(min_cells[1]) + 32'(pool_cells) <= CELLS - NUM_DOMAINS);
  end

  logic init = 1'b1;
  always_ff @(posedge clk_core) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_core_n);
  end

  // ===========================================================================
  // Forwarder contract: it writes at most the cells it reserved
  // ===========================================================================

  logic [4:0] owed[NUM_DOMAINS];  // reserved cells not yet written

  assign alloc.rsv_valid        = rsv_valid;
  assign alloc.rsv_domain       = 3'(rsv_domain);
  assign alloc.rsv_cells        = rsv_two ? 5'd2 : 5'd1;
  assign alloc.complete_valid   = complete_valid;
  assign alloc.complete_domain  = 3'(complete_domain);
  assign alloc.complete_tag     = '0;
  assign alloc.complete_gen     = '0;
  assign alloc.complete_status  = ST_TIMEOUT;
  assign alloc.complete_data    = '0;
  assign alloc.complete_release = 5'(complete_release);
  assign alloc.complete_drop    = complete_drop;
  assign alloc.lookup_hit       = lookup_hit && alloc.lookup_valid;
  assign alloc.lookup_domain    = 3'(lookup_domain);
  assign alloc.lookup_up_tag    = '0;
  assign alloc.lookup_up_gen    = '0;
  assign alloc.lookup_up_status = ST_OK;
  assign alloc.lookup_release   = 5'(lookup_release);
  assign alloc.lookup_drop      = lookup_drop;
  assign alloc.reset_start      = reset_start;
  assign alloc.orphans_held     = orphans_held;

  // Payload bits that carry only data are held at zero to keep the proof small
  always_comb begin
    assume (up_dn.payload[33:0] == '0);
    assume (up_dn.fc == '0);
    for (int p = 0; p < NUM_PORTS && !FAR_END; p++) begin
      assume (dn_frame[p].payload[21:16] == '0);
      assume (dn_frame[p].payload[10:0] == '0);
      assume (dn_frame[p].throttled == '0 && dn_frame[p].fill == '0);
      assume (dn_frame[p].fill_dom == '0 && dn_frame[p].almost_full == '0);
      assume (dn_frame[p].error == '0);
    end
  end

  logic contract_ok;

  assign contract_ok = (!complete_valid || owed[complete_domain] >= 5'(1) + 5'(complete_release))
      && (!lookup_hit || owed[lookup_domain] >= 5'(1) + 5'(lookup_release))
      && !(complete_valid && lookup_hit && complete_domain == lookup_domain);

  // The twin samples this at the clock, because its inputs and the state
  // change on opposite edges
`ifdef FORMAL
  always_comb assume (contract_ok);
`else
  always @(posedge clk_core) assume (contract_ok);
`endif

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_owed
    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        owed[d] <= '0;
      end else begin
        owed[d] <= owed[d]
                   + ((alloc.rsv_ready && 32'(rsv_domain) == d) ? alloc.rsv_cells : 5'd0)
                   - ((alloc.complete_ready && 32'(complete_domain) == d)
                      ? 5'd1 + 5'(complete_release) : 5'd0)
                   - ((alloc.lookup_hit && 32'(lookup_domain) == d)
                      ? 5'd1 + 5'(lookup_release) : 5'd0);
      end
    end
  end

  // ===========================================================================
  // Reserved cells per domain
  // ===========================================================================

  // A reservation is owed by the forwarder, then in the write stage, then on
  // a list, then in a read, until the read gives it back
  logic [31:0] cells_placed[NUM_DOMAINS];
  logic        owed_match;

  always_comb begin
    owed_match = 1'b1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      cells_placed[d] = 32'(owed[d]) + 32'(u_merge.list_count[d])
                        + 32'(u_merge.rd_pend && 32'(u_merge.rd_dom) == d);
      if (u_merge.wr_valid && 32'(u_merge.wr_dom) == d) begin
        cells_placed[d] = cells_placed[d] + 32'd1 + 32'(u_merge.wr_release);
      end
      owed_match = owed_match && cells_placed[d] == 32'(stat.sc_dom_cells[d]);
    end
  end

  // A reservation inside the unused minimum is always granted
  logic [11:0] min_free;
  assign min_free = 12'(min_cells[rsv_domain]) - u_merge.min_used[rsv_domain];

  logic min_granted;
  assign min_granted = !(rsv_valid && 12'(alloc.rsv_cells) <= min_free) || alloc.rsv_ready;

  always_ff @(posedge clk_core) begin
    if (rst_core_n) begin
      a_owed_match : assert (owed_match);
      a_min_granted : assert (min_granted);
    end
  end

`ifndef FORMAL
  s_owed_match :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) owed_match);
  s_min_granted :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) min_granted);
`endif

  // ===========================================================================
  // Reachability
  // ===========================================================================

  logic [31:0] cells_listed;
  always_comb begin
    cells_listed = 32'(u_merge.rd_pend);
    for (int d = 0; d < NUM_DOMAINS; d++) cells_listed = cells_listed + 32'(u_merge.list_count[d]);
  end

  always_ff @(posedge clk_core) begin
    if (rst_core_n && !FAR_END) begin
      c_all_held : cover (cells_listed == 32'(CELLS - NUM_DOMAINS));
      c_last_cell : cover (u_merge.write_now && u_merge.free_map == '0 && u_merge.queue_count == 1);
      c_map_return : cover (u_merge.rd_pend && u_merge.free_map != '0 && u_merge.queue_count == 3);
      c_long_read : cover (u_merge.rd_pend && u_merge.list_count[1] == 12'd3);
    end
  end

  // ===========================================================================
  // Far ends on the credit rule, with their invariants
  // ===========================================================================

  localparam int COUNT_W = $clog2(REPLY_WINDOW + 1) + 1;
  localparam int SLOTS = 4;
  localparam int PTR_W = $clog2(REPLY_WINDOW) + 1;

  if (FAR_END) begin : g_far
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      logic                head_now;
      logic                body_now;
      logic                ack_now;
      logic                fresh;
      logic [CREDIT_W-1:0] sent;
      logic [CREDIT_W-1:0] grant;
      logic [ COUNT_W-1:0] pending;
      logic [ COUNT_W-1:0] old_left;
      logic [   SEQ_W-1:0] seq;
      logic                body_next;
      logic                ack_owed;
      logic                ack_id;
      logic                last_id;
      logic                chan_valid;
      logic                chan_reset;
      logic                chan_id;
      logic [CREDIT_W-1:0] chan_credit;

      nsk_sc_far_end #(
          .REPLY_WINDOW(REPLY_WINDOW),
          .KEPT        (FAR_KEPT),
          .COUNT_W     (COUNT_W)
      ) u_far (
          .clk_core     (clk_core),
          .rst_core_n   (rst_core_n),
          .kept_sent    (far_kept_sent),
          .kept_grant   (far_kept_grant),
          .kept_id      (far_kept_id),
          .start        (far_start[p]),
          .send_head    (far_head[p]),
          .send_ack     (far_ack[p]),
          .dn_send      (far_dn_send[p]),
          .dn_send_reset(far_dn_reset[p]),
          .dn_arrive    (far_dn_arrive[p]),
          .credit_count (credit.count[p]),
          .resetting    (alloc.reset_busy[p]),
          .reset_id     (alloc.reset_id[p]),
          .eof          (dn_eof[p]),
          .frame        (far_frame[p]),
          .head_now     (head_now),
          .body_now     (body_now),
          .ack_now      (ack_now),
          .fresh        (fresh),
          .sent         (sent),
          .grant        (grant),
          .pending      (pending),
          .old_left     (old_left),
          .seq          (seq),
          .body_next    (body_next),
          .ack_owed     (ack_owed),
          .ack_id       (ack_id),
          .last_id      (last_id),
          .chan_valid   (chan_valid),
          .chan_reset   (chan_reset),
          .chan_id      (chan_id),
          .chan_credit  (chan_credit)
      );

      // Hub state of the port
      logic                resetting;
      logic                reset_id;
      logic                twice;
      logic                head_held;
      logic [CREDIT_W-1:0] granted;
      logic [CREDIT_W-1:0] base;
      logic [   SEQ_W-1:0] expect_seq;
      logic [        31:0] occ;
      logic                push;

      assign resetting  = u_merge.u_receive.g_rx[p].u_rx.resetting;
      assign reset_id   = u_merge.u_receive.g_rx[p].u_rx.reset_id;
      assign twice      = u_merge.u_receive.g_rx[p].u_rx.twice;
      assign head_held  = u_merge.u_receive.g_rx[p].u_rx.head_held;
      assign granted    = u_merge.u_receive.g_rx[p].u_rx.granted;
      assign base       = u_merge.u_receive.g_rx[p].u_rx.base;
      assign expect_seq = u_merge.u_receive.g_rx[p].u_rx.expect_seq;
      assign occ        = 32'(u_merge.stage_occ[p]);
      assign push       = u_merge.push[p];

      // A frame ends at most every second cycle
      logic [2:0] since_eof;
      logic [2:0] since_push;

      always_ff @(posedge clk_core) begin
        if (!rst_core_n) begin
          since_eof  <= '1;
          since_push <= '1;
        end else begin
          since_eof  <= dn_eof[p] ? 3'd1 : since_eof + 3'(since_eof != '1);
          since_push <= push ? 3'd1 : since_push + 3'(since_push != '1);
        end
      end

      logic eof_gap;
      assign eof_gap = !(rst_core_n && dn_eof[p]) || since_eof >= 3'd2;

`ifdef FORMAL
      always_comb assume (eof_gap);
`else
      always @(posedge clk_core) assume (eof_gap);
`endif

      // Heads sent outside a credit reset and lost before the hub
      logic [COUNT_W-1:0] unseen;
      logic               hub_head;

      assign hub_head = dn_eof[p] && dn_crc_ok[p] && far_frame[p].kind == UP_KIND_REPLY_HEAD;

      always_ff @(posedge clk_core) begin
        if (!rst_core_n || resetting) begin
          unseen <= '0;
        end else if (hub_head) begin
          unseen <= '0;
        end else if (head_now) begin
          unseen <= unseen + 1'b1;
        end
      end

      // Credits as seen from the far end's count of replies started
      logic [CREDIT_W-1:0] left_true;
      logic [CREDIT_W-1:0] left_far;
      logic [CREDIT_W-1:0] left_chan;
      logic [        31:0] live;
      logic                synced;
      logic                waiting;
      logic                taken;

      assign left_true = credit.count[p] - sent;
      assign left_far  = grant - sent;
      assign left_chan = chan_credit - sent;
      assign live      = occ + 32'(pending) + 32'(head_held);
      assign synced    = !fresh && !resetting;
      assign waiting   = !fresh && resetting && last_id != reset_id;
      assign taken     = !fresh && resetting && last_id == reset_id;

      // Staging entries of the port, member p of the only group
      logic [31:0] staged;
      logic        hold_valid;
      logic [ 1:0] slot_wait;

      assign hold_valid = u_merge.u_receive.g_group[0].u_stage.hold_valid[p];
      assign staged = 32'(hold_valid)
          + 32'(PTR_W'(u_merge.u_receive.g_group[0].u_stage.write_ptr[p]
                       - u_merge.u_receive.g_group[0].u_stage.read_ptr[p]))
          + 32'(u_merge.u_receive.g_group[0].u_stage.read_pend
                && u_merge.u_receive.g_group[0].u_stage.pend_member == 3'(p))
          + 32'(u_merge.u_receive.g_group[0].u_stage.out_valid
                && u_merge.u_receive.g_group[0].u_stage.out_member == 3'(p));
      assign slot_wait = 2'(p) - u_merge.u_receive.slot;

      // Properties, each one expression
      logic no_overflow;
      logic hold_empty;
      logic staged_ok;
      logic hold_slot;
      logic head_gap;
      logic push_eof;
      logic head_body;
      logic ack_id_ok;
      logic chan_id_ok;
      logic twice_ok;
      logic chan_base;
      logic pending_ok;
      logic fresh_ok;
      logic windows_ok;
      logic synced_ok;
      logic waiting_ok;
      logic taken_ok;

      assign no_overflow = resetting || !u_merge.stage_overflow[p];
      assign hold_empty = !push || !hold_valid || u_merge.hold_write[p];
      assign staged_ok = occ == staged;
      assign hold_slot = !hold_valid || (since_push >= 3'd1 && since_push <= 3'd4
                                         && 32'(slot_wait) <= 32'(SLOTS) - 32'(since_push));
      assign head_gap = !head_held || (since_push >= 3'd2
                                       && (since_push == '1 || since_push >= since_eof + 3'd2));
      assign push_eof = since_push == '1 || since_push >= since_eof;
      assign head_body = !head_held || body_next;
      assign ack_id_ok = !ack_owed || ack_id == last_id;
      assign chan_id_ok = !(chan_valid && chan_reset && chan_id != reset_id)
                          || (!fresh && last_id == chan_id);
      assign twice_ok = !twice || (resetting ? !reset_id : reset_id && fresh);
      assign chan_base = !(chan_valid && chan_reset && chan_id == reset_id && resetting)
                         || chan_credit == base;
      assign pending_ok = old_left <= pending && 32'(pending) <= REPLY_WINDOW;
      assign fresh_ok = !fresh || (pending == '0 && !body_next && !ack_owed && occ == 0
                                   && !head_held && twice && granted == '0 && base == '0
                                   && expect_seq == '0 && unseen == '0 && reset_id == !resetting
                                   && (!chan_valid || chan_credit == '0)
                                   && (!(chan_valid && chan_reset) || !chan_id));
      assign windows_ok = fresh || (32'(left_true) <= REPLY_WINDOW && left_far <= left_true
                                    && (!chan_valid || (left_far <= left_chan
                                                        && left_chan <= left_true)));
      assign synced_ok = !synced || (last_id == reset_id && old_left == '0 && !twice
                                     && SEQ_W'(expect_seq + SEQ_W'(unseen)) == seq
                                     && 32'(left_true) + live + 32'(unseen) <= REPLY_WINDOW);
      assign waiting_ok = !waiting || 32'(left_true) + live <= REPLY_WINDOW;
      assign taken_ok = !taken || (sent == base && grant == base
                                   && (!chan_valid || chan_credit == base)
                                   && pending == old_left && (old_left != '0 || seq == '0)
                                   && live <= REPLY_WINDOW);

      always_ff @(posedge clk_core) begin
        if (rst_core_n) begin
          a_no_overflow : assert (no_overflow);
          a_hold_empty : assert (hold_empty);
`ifndef FAR_GOALS_ONLY
          h_staged : assert (staged_ok);
          h_hold_slot : assert (hold_slot);
          h_head_gap : assert (head_gap);
          h_push_eof : assert (push_eof);
          h_head_body : assert (head_body);
          h_ack_id : assert (ack_id_ok);
          h_chan_id : assert (chan_id_ok);
          h_twice : assert (twice_ok);
          h_chan_base : assert (chan_base);
          h_pending : assert (pending_ok);
          h_fresh : assert (fresh_ok);
          h_windows : assert (windows_ok);
          h_synced : assert (synced_ok);
          h_waiting : assert (waiting_ok);
          h_taken : assert (taken_ok);
`endif
        end
      end

`ifndef FORMAL
      // Same properties as concurrent SVA, for the simulation twin
      s_no_overflow :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) no_overflow);
      s_hold_empty :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) hold_empty);
`ifndef FAR_GOALS_ONLY
      s_staged :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) staged_ok);
      s_hold_slot :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) hold_slot);
      s_head_gap :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) head_gap);
      s_push_eof :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) push_eof);
      s_head_body :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) head_body);
      s_ack_id :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) ack_id_ok);
      s_chan_id :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) chan_id_ok);
      s_twice :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) twice_ok);
      s_chan_base :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) chan_base);
      s_pending :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) pending_ok);
      s_fresh :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) fresh_ok);
      s_windows :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) windows_ok);
      s_synced :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) synced_ok);
      s_waiting :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) waiting_ok);
      s_taken :
      assert property (@(posedge clk_core) disable iff (!rst_core_n) taken_ok);
`endif
`endif

      // The ports are alike, so port 0 alone is covered
      always_ff @(posedge clk_core) begin
        if (rst_core_n && p == 0) begin
          c_window_full : cover (occ == REPLY_WINDOW && synced);
          c_gap_counted : cover (hub_head && synced && unseen != '0 && !dn_lost[p]);
          c_reset_staged : cover (u_merge.u_receive.ack_taken[p] && !twice && occ != 0);
          c_first_ack : cover (u_merge.u_receive.ack_taken[p] && twice);
        end
      end
    end

    // Read stage of the staging group
    logic read_out;
    logic members_ok;

    assign read_out = !u_merge.u_receive.g_group[0].u_stage.read_pend
                      || (!u_merge.u_receive.g_group[0].u_stage.out_valid && !u_merge.u_receive.slot[0]);
    assign members_ok = u_merge.u_receive.g_group[0].u_stage.pend_member < 3'(NUM_PORTS)
                        && u_merge.u_receive.g_group[0].u_stage.out_member < 3'(NUM_PORTS)
                        && u_merge.u_receive.g_group[0].u_stage.rr_member < 3'(NUM_PORTS);

    always_ff @(posedge clk_core) begin
      if (rst_core_n) begin
        h_read_out : assert (read_out);
        h_members : assert (members_ok);
      end
    end

`ifndef FORMAL
    s_read_out :
    assert property (@(posedge clk_core) disable iff (!rst_core_n) read_out);
    s_members :
    assert property (@(posedge clk_core) disable iff (!rst_core_n) members_ok);
`endif
  end

  // ===========================================================================
  // Merger
  // ===========================================================================

  nsk_sc_merge #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .REPLY_WORDS (REPLY_WORDS),
      .REPLY_WINDOW(REPLY_WINDOW),
      .CELL_W      ($clog2(CELLS))
  ) u_merge (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .cfg       (cfg),
      .up_rx     (up_rx),
      .dn_rx     (dn_rx),
      .alloc     (alloc),
      .scdn      (scdn),
      .upreply   (upreply),
      .credit    (credit),
      .stat      (stat)
  );

endmodule
