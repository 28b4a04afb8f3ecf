// =============================================================================
// nsk_tx_lane.sv : transmit lane, equalization and framing
// =============================================================================

module nsk_tx_lane
  import nsk_pkg::*;
#(
  parameter int LANE      = 0,
  parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS,
  parameter bit UPLINK    = 1'b0
) (
  input  logic                                     clk_core,
  input  logic                                     rst_core_n,
  output logic               [nsk_pkg::WORD_W-1:0] tx_word,
  output logic               [nsk_pkg::FINE_W-1:0] tx_fine,
         nsk_time_if.user                          ftime,
         nsk_lane_tx_if.lane                       tx
);

  // Buffer entry: fast-control slot and shared slot, one parity bit per group.
  // The entry is zero-extended to whole groups so that the buffer keeps the
  // 64 x 64 macro shape.
  localparam int ENTRY_W = CMD_W + KIND_W + DN_PAYLOAD_W;
  localparam int PARITY_W = 8;
  localparam int GROUP_W = (ENTRY_W + PARITY_W - 1) / PARITY_W;
  localparam int STORE_W = GROUP_W * PARITY_W;
  localparam int RAM_W = STORE_W + PARITY_W;
  localparam int UP_ENTRY_W = MAX_DOMAINS + 8 + DOM_IDX_W + KIND_W + UP_PAYLOAD_W;
  localparam int UP_LOW_W = 8;  // payload bits carried in word 1

  localparam int W0_DATA_W = WORD_W - HEADER_W;
  localparam int W1_DATA_W = WORD_W - CRC_W;
  localparam int REL_W = 8;
  localparam int QUIET_LEAD = EQ_QUIET_FRAMES + 1;  // least lead of a lower fine code past its drop

  localparam logic [W0_DATA_W-1:0] WHITEN_W0 = WHITEN_PATTERN[PAYLOAD_W-1:W1_DATA_W];
  localparam logic [W1_DATA_W-1:0] WHITEN_W1 = WHITEN_PATTERN[W1_DATA_W-1:0];

  typedef enum logic [1:0] {
    SRC_IDLE   = 2'd0,
    SRC_BYPASS = 2'd1,
    SRC_RAM    = 2'd2
  } source_e;

  if (!UPLINK && LANE >= NUM_PORTS) begin : g_bad_lane
    $error("nsk_tx_lane: downstream lane index out of range");
  end

  // ===========================================================================
  // Frame grid
  // ===========================================================================

  // Phase-0 cycles take the slot and decide what leaves, phase-1 cycles
  // write the buffer and present the chosen entry
  logic assemble;
  logic present;

  assign assemble = !ftime.phase;
  assign present  = ftime.phase;

  // ===========================================================================
  // Scheduled update
  // ===========================================================================

  logic [LANE_COUNT_W-1:0] asm_count;
  logic [LANE_COUNT_W-1:0] next_count;
  logic [LANE_COUNT_W-1:0] rel_full;
  logic [LANE_COUNT_W-1:0] lead_full;
  logic                    lead_near;
  logic [       REL_W-1:0] lead_room;
  logic [LANE_COUNT_W-1:0] sel_rel_full;
  logic [       REL_W-1:0] rel;
  logic [       REL_W-1:0] sel_rel;
  logic                    rel_near;
  logic                    sel_rel_near;

  typedef struct packed {
    logic                    valid;
    logic [LANE_COUNT_W-1:0] frame;
    logic [EQ_DEPTH_W-1:0]   depth;
    logic                    parity;
    logic [FINE_W-1:0]       fine;
    logic                    inc;
    logic                    dec;
    logic [EQ_DEPTH_W-1:0]   drop;
    logic                    seen;
  } pending_t;

  pending_t                    pending;
  pending_t                    pending_next;
  logic                        pend;
  logic     [LANE_COUNT_W-1:0] pend_frame;
  logic     [  EQ_DEPTH_W-1:0] pend_depth;
  logic                        pend_parity;
  logic     [      FINE_W-1:0] pend_fine;
  logic                        pend_inc;
  logic                        pend_dec;
  logic     [  EQ_DEPTH_W-1:0] pend_drop;
  logic                        pend_seen;
  logic                        in_flight;
  logic                        upset;
  logic                        upset_fatal;

  typedef struct packed {
    logic [EQ_DEPTH_W-1:0] sched_depth;
    logic                  sched_parity;
    logic [FINE_W-1:0]     sched_fine;
    logic [EQ_DEPTH_W-1:0] applied_depth;
    logic                  applied_parity;
    logic [FINE_W-1:0]     fine;
  } setting_t;

  setting_t                    setting;
  setting_t                    setting_next;
  logic                        setting_upset;
  logic                        setting_upset_fatal;
  logic     [  EQ_DEPTH_W-1:0] sched_depth;
  logic                        sched_parity;
  logic     [      FINE_W-1:0] sched_fine;
  logic                        fine_down;
  logic     [       REL_W-1:0] quiet_span;

  logic     [  EQ_DEPTH_W-1:0] push_depth;
  logic                        push_parity;
  logic                        push_ok;
  logic                        push_short;
  logic                        short_sched;
  logic                        short_pend;
  logic                        push_take;
  logic                        do_switch;
  logic                        do_gap;
  logic                        take_switch;
  logic                        take_gap;
  logic                        cancel_jump;
  logic                        past_switch;
  logic                        past_frame;
  logic                        cancel_cmd;
  logic                        jump;
  logic                        cancel_now;
  logic                        in_window;
  logic                        has_cmd;
  logic                        cancel_q;
  logic                        done_q;
  logic     [  EQ_DEPTH_W-1:0] use_depth;
  logic     [  EQ_DEPTH_W-1:0] base_depth;
  logic                        use_parity;

  // The upstream lane has no buffer and takes only the fine code
  assign push_depth = UPLINK ? '0 : tx.eq_depth;
  assign push_parity = UPLINK ? 1'b0 : tx.eq_parity;

  assign next_count = tx.valid ? tx.frame_count : asm_count + 1'b1;

  // Frame distance to A; only small distances matter, so compare 8 bits
  // once the upper bits show the distance is in [-128, 128)
  assign rel_full = next_count - pend_frame;
  assign rel = rel_full[REL_W-1:0];
  assign rel_near     = (rel_full[LANE_COUNT_W-1:REL_W-1] == '0) ||
                        (rel_full[LANE_COUNT_W-1:REL_W-1] == '1);
  assign sel_rel_full = ftime.frame_count[LANE_COUNT_W-1:0] - pend_frame;
  assign sel_rel = sel_rel_full[REL_W-1:0];
  assign sel_rel_near = (sel_rel_full[LANE_COUNT_W-1:REL_W-1] == '0) ||
                        (sel_rel_full[LANE_COUNT_W-1:REL_W-1] == '1);
  assign lead_full = tx.eq_frame - ftime.frame_count[LANE_COUNT_W-1:0];
  assign push_ok = !lead_full[LANE_COUNT_W-1] && (lead_full >= LANE_COUNT_W'(EQ_LEAD_FRAMES));

  // A lower fine code needs a lead of its drop plus QUIET_LEAD. Both bases
  // are compared ahead of the switch mux to keep take_switch off the adders.
  assign lead_near = (lead_full[LANE_COUNT_W-1:REL_W-1] == '0);
  assign lead_room = REL_W'(lead_full[REL_W-2:0]) + REL_W'(push_depth);
  assign short_sched = (tx.eq_fine < sched_fine) &&
                       (lead_room < REL_W'(sched_depth) + REL_W'(QUIET_LEAD));
  assign short_pend  = (tx.eq_fine < pend_fine) &&
                       (lead_room < REL_W'(pend_depth) + REL_W'(QUIET_LEAD));
  assign push_short  = !UPLINK && lead_near &&
                       ((assemble && take_switch) ? short_pend : short_sched);
  assign push_take   = tx.eq_push && push_ok && !push_short;

  // Switch when frame A leaves at its new delay, insert fill frames while
  // an increase opens the gap
  assign do_switch = pend && rel_near && (rel == REL_W'(pend_depth));
  assign do_gap    = pend && pend_inc && rel_near && !rel[REL_W-1] &&
                     (rel >= REL_W'(sched_depth)) && (rel < REL_W'(pend_depth));

  // Any reload that changes the count cancels, as the frames counted before
  // A are then no longer the frames assembled before it. The time unit's
  // event is used, because a 16-bit compare misses a reload by 65,536
  // frames and an upset of asm_count would pass for one.
  assign jump = ftime.reload;
  assign past_switch = !rel_near || rel[REL_W-1] || (rel > REL_W'(pend_depth));
  assign past_frame = !rel_full[LANE_COUNT_W-1] && (rel_full != '0);
  assign cancel_jump = pend && (jump || (pend_seen ? past_switch : past_frame));

  // Frames of the drop window must carry no command for the port
  assign in_window = pend_dec && rel_near && rel[REL_W-1] && ((-rel) <= REL_W'(pend_drop));
  assign has_cmd   = ((tx.fc.code != CODE_NONE) && |(tx.fc.mask & tx.dmask)) ||
                     ((tx.shared.kind == DN_KIND_CMDS) &&
                      (((tx.shared.payload[CMDS_POS1_MSB-:CODE_W] != CODE_NONE) &&
                        |(tx.shared.payload[CMDS_POS1_MSB-CODE_W-:MAX_DOMAINS] & tx.dmask)) ||
                       ((tx.shared.payload[CMDS_POS2_MSB-:CODE_W] != CODE_NONE) &&
                        |(tx.shared.payload[CMDS_POS2_MSB-CODE_W-:MAX_DOMAINS] & tx.dmask))));
  assign cancel_cmd = pend && tx.valid && in_window && has_cmd;

  assign cancel_now = cancel_jump || cancel_cmd;
  assign take_switch = do_switch && !cancel_now;
  assign take_gap = do_gap && !cancel_now;
  assign use_depth = take_switch ? pend_depth : sched_depth;
  assign use_parity = take_switch ? pend_parity : sched_parity;
  assign base_depth = (assemble && take_switch) ? pend_depth : sched_depth;

  assign pend = pending.valid;
  assign pend_frame = pending.frame;
  assign pend_depth = pending.depth;
  assign pend_parity = pending.parity;
  assign pend_fine = pending.fine;
  assign pend_inc = pending.inc;
  assign pend_dec = pending.dec;
  assign pend_drop = pending.drop;
  assign pend_seen = pending.seen;

  assign sched_depth  = setting.sched_depth;
  assign sched_parity = setting.sched_parity;
  assign sched_fine   = setting.sched_fine;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      asm_count <= '0;
      cancel_q  <= 1'b0;
    end else begin
      cancel_q <= 1'b0;

      // Once per frame
      if (assemble) begin
        asm_count <= next_count;
        if (cancel_now) begin
          cancel_q <= 1'b1;
        end
      end

      if (tx.eq_push && !push_take) begin
        cancel_q <= 1'b1;
      end
    end
  end

  always_comb begin
    pending_next = pending;

    // Once per frame
    if (assemble) begin
      if (cancel_now || take_switch) begin
        pending_next.valid = 1'b0;
      end else if (pend && rel_near && (rel == '0)) begin
        pending_next.seen = 1'b1;
      end
    end

    // New request, after the frame step so that it replaces a pending one
    // even in the cycle that one is applied or cancelled
    if (push_take) begin
      pending_next.valid  = 1'b1;
      pending_next.frame  = tx.eq_frame;
      pending_next.depth  = push_depth;
      pending_next.parity = push_parity;
      pending_next.fine   = tx.eq_fine;
      pending_next.inc    = !UPLINK && (tx.eq_depth > base_depth);
      pending_next.dec    = !UPLINK && (tx.eq_depth < base_depth);
      pending_next.drop   = base_depth - push_depth;
      pending_next.seen   = 1'b0;
    end
  end

  // The pending update is voted, so an upset of one copy can neither move
  // the switch frame nor change the settings it applies
  nsk_tmr_reg #(
    .WIDTH      ($bits(pending_t)),
    .RESET_VALUE('0)
  ) u_pending (
    .clk          (clk_core),
    .rst_n        (rst_core_n),
    .load         (1'b1),
    .d            (pending_next),
    .q            (pending),
    .mismatch     (upset),
    .uncorrectable(upset_fatal)
  );

  // ===========================================================================
  // Payload register and equalization buffer
  // ===========================================================================

  source_e source;
  source_e s_source;
  logic    s_parity;
  logic    s_switch;
  logic    h_parity;
  logic    h_switch;
  logic    h_perr;
  logic    s_perr;

  always_comb begin
    if (take_gap) begin
      source = SRC_IDLE;
    end else if (use_depth == '0) begin
      source = SRC_BYPASS;
    end else begin
      source = SRC_RAM;
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      s_source <= SRC_IDLE;
      s_parity <= 1'b0;
      s_switch <= 1'b0;
      h_parity <= 1'b0;
      h_switch <= 1'b0;
      h_perr   <= 1'b0;
    end else if (assemble) begin
      s_source <= source;
      s_parity <= use_parity;
      s_switch <= take_switch;
    end else begin
      h_parity <= s_parity;
      h_switch <= s_switch;
      h_perr   <= s_perr;
    end
  end

  // Per-format contents of the frame presented from S and held in H
  logic [W0_DATA_W-1:0] s_word0;
  logic [W0_DATA_W-1:0] h_word0;
  logic [W1_DATA_W-1:0] h_word1;
  logic                 s_echo;
  logic                 h_echo;

  if (!UPLINK) begin : g_dn

    logic [   ENTRY_W-1:0] entry;
    logic [   ENTRY_W-1:0] payload_q;
    logic [   STORE_W-1:0] store;
    logic [EQ_DEPTH_W-1:0] write_ptr;
    logic                  ram_en;
    logic                  ram_we;
    logic [EQ_DEPTH_W-1:0] ram_addr;
    logic [     RAM_W-1:0] ram_wdata;
    logic [     RAM_W-1:0] ram_rdata;
    logic [  PARITY_W-1:0] parity_gen;
    logic [  PARITY_W-1:0] parity_chk;
    logic [   ENTRY_W-1:0] s_entry;
    logic [   ENTRY_W-1:0] h_entry;

    assign entry = {tx.fc, tx.shared};

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        payload_q <= '0;
        write_ptr <= '0;
      end else if (assemble) begin
        payload_q <= tx.valid ? entry : '0;
        write_ptr <= write_ptr + 1'b1;
      end
    end

    // Buffer access: write in phase-1 cycles, read in phase-0 cycles
    assign store = STORE_W'(payload_q);

    for (genvar g = 0; g < PARITY_W; g++) begin : g_parity
      assign parity_gen[g] = ^store[g*GROUP_W+:GROUP_W];
      assign parity_chk[g] = ^ram_rdata[g*GROUP_W+:GROUP_W];
    end

    assign ram_en    = present || (source == SRC_RAM);
    assign ram_we    = present;
    assign ram_addr  = present ? write_ptr : write_ptr + 1'b1 - use_depth;
    assign ram_wdata = {parity_gen, store};

    nsk_ram_sp #(
      .DEPTH(EQ_FRAMES),
      .WIDTH(RAM_W)
    ) u_buffer (
      .clk  (clk_core),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
    );

    always_comb begin
      case (s_source)
        SRC_BYPASS: s_entry = payload_q;
        SRC_RAM:    s_entry = ram_rdata[ENTRY_W-1:0];
        default:    s_entry = '0;
      endcase
    end

    assign s_perr = (s_source == SRC_RAM) && (parity_chk != ram_rdata[RAM_W-1:STORE_W]);

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        h_entry <= '0;
      end else if (present) begin
        h_entry <= s_entry;
      end
    end

    // Credit count and whitening after the buffer
    assign s_word0 = {s_entry[ENTRY_W-1-:CMD_W], tx.credit,
                      s_entry[ENTRY_W-CMD_W-1:W1_DATA_W]} ^ WHITEN_W0;
    assign h_word0 = {h_entry[ENTRY_W-1-:CMD_W], tx.credit,
                      h_entry[ENTRY_W-CMD_W-1:W1_DATA_W]} ^ WHITEN_W0;
    assign h_word1 = h_entry[W1_DATA_W-1:0] ^ WHITEN_W1;
    assign s_echo = s_entry[DN_PAYLOAD_W+:KIND_W] == DN_KIND_ECHO_REQ;
    assign h_echo = h_entry[DN_PAYLOAD_W+:KIND_W] == DN_KIND_ECHO_REQ;

  end else begin : g_up

    logic [UP_ENTRY_W-1:0] entry;
    logic [UP_ENTRY_W-1:0] payload_q;
    logic [UP_ENTRY_W-1:0] s_entry;
    logic [UP_ENTRY_W-1:0] h_entry;

    assign entry = {tx.throttled, tx.fill, tx.fill_dom, tx.up_shared};

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        payload_q <= '0;
      end else if (assemble) begin
        payload_q <= tx.valid ? entry : '0;
      end
    end

    assign s_entry = (s_source == SRC_BYPASS) ? payload_q : '0;
    assign s_perr  = 1'b0;

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        h_entry <= '0;
      end else if (present) begin
        h_entry <= s_entry;
      end
    end

    // Almost-full and error are taken live, in the cycle before word 1
    // leaves; their path is register, word-1 CRC part, output register
    assign s_word0 = s_entry[UP_ENTRY_W-1:UP_LOW_W] ^ WHITEN_W0;
    assign h_word0 = h_entry[UP_ENTRY_W-1:UP_LOW_W] ^ WHITEN_W0;
    assign h_word1 = {tx.almost_full, tx.error, h_entry[UP_LOW_W-1:0]} ^ WHITEN_W1;
    assign s_echo  = 1'b0;
    assign h_echo  = 1'b0;

  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  // A parity change leaves one filler word (0 to 1) or cuts the last frame
  // of the old parity short (1 to 0); the far end realigns either way
  logic                  load_s0;
  logic                  load_h0;
  logic                  load_h1;
  logic                  word0_sent;
  logic                  load0;
  logic [    WORD_W-1:0] word0;
  logic [    WORD_W-1:0] word1;
  logic [     CRC_W-1:0] crc0;
  logic [     CRC_W-1:0] crc0_q;
  logic                  load_perr;
  logic                  load_switch;
  logic                  load_echo;
  logic                  launch_q;
  logic                  perr_q;

  assign load_s0     = present && !s_parity;
  assign load_h0     = !present && h_parity;
  assign load_h1     = word0_sent && (present ? (s_parity && h_parity) : !h_parity);
  assign load0       = load_s0 || load_h0;

  assign word0       = {FRAME_HEADER, load_s0 ? s_word0 : h_word0};
  assign load_perr   = load_s0 ? s_perr : h_perr;
  assign load_switch = load_s0 ? s_switch : h_switch;
  assign load_echo   = load_s0 ? s_echo : h_echo;
  assign crc0        = crc16_word0(word0) ^ {CRC_W{load_perr}};
  assign word1       = {h_word1, crc0_q ^ crc16_word1(h_word1)};

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      tx_word        <= '0;
      crc0_q         <= '0;
      launch_q       <= 1'b0;
      word0_sent     <= 1'b0;
      perr_q         <= 1'b0;
      done_q         <= 1'b0;
      in_flight      <= 1'b0;
    end else begin
      launch_q <= load0 && load_echo;
      perr_q   <= load0 && load_perr;
      done_q   <= load0 && load_switch;

      // No word 1 leaves before the first word 0 after reset
      if (load0) word0_sent <= 1'b1;

      if (load0) begin
        tx_word <= word0;
        crc0_q  <= crc0;
      end else if (load_h1) begin
        tx_word <= word1;
      end else begin
        tx_word <= '0;
      end

      if (load0 && load_switch) begin
        in_flight <= 1'b0;
      end else if (assemble && take_switch) begin
        in_flight <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Settings in force
  // ===========================================================================

  // Assembly takes the new settings at the switch frame, the output side
  // when that frame's word 0 leaves
  always_comb begin
    setting_next = setting;
    if (assemble && take_switch) begin
      setting_next.sched_depth  = pend_depth;
      setting_next.sched_parity = pend_parity;
      setting_next.sched_fine   = pend_fine;
    end
    if (load0 && load_switch) begin
      setting_next.applied_depth  = setting.sched_depth;
      setting_next.applied_parity = setting.sched_parity;
      setting_next.fine           = setting.sched_fine;
    end
  end

  nsk_tmr_reg #(
    .WIDTH      ($bits(setting_t)),
    .RESET_VALUE('0)
  ) u_setting (
    .clk          (clk_core),
    .rst_n        (rst_core_n),
    .load         (1'b1),
    .d            (setting_next),
    .q            (setting),
    .mismatch     (setting_upset),
    .uncorrectable(setting_upset_fatal)
  );

  assign tx_fine = setting.fine;

  // ===========================================================================
  // Status
  // ===========================================================================

  // A lower fine code moves the far end's upstream words earlier, which can
  // cost one upstream frame, so requests and echoes are held off longer
  assign fine_down  = !UPLINK && pend && (pend_fine < sched_fine);
  assign quiet_span = (pend_dec ? REL_W'(pend_drop) : '0) + REL_W'(EQ_QUIET_FRAMES);

  assign tx.drop_window    = pend && sel_rel_near && sel_rel[REL_W-1] &&
                             ((pend_dec && ((-sel_rel) <= REL_W'(pend_drop))) ||
                              (fine_down && ((-sel_rel) <= quiet_span)));
  assign tx.launch = launch_q;
  assign tx.launch_fine = tx_fine;
  assign tx.applied_depth = setting.applied_depth;
  assign tx.applied_parity = setting.applied_parity;
  assign tx.applied_fine = setting.fine;
  assign tx.eq_pending = pend || in_flight;
  assign tx.eq_done = done_q;
  assign tx.eq_cancel = cancel_q;
  assign tx.parity_error = perr_q;
  assign tx.upset = upset || setting_upset;
  assign tx.upset_fatal = upset_fatal || setting_upset_fatal;

endmodule
