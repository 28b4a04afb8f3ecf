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
           nsk_lane_tx_if.lane                       tx,
           nsk_step_if.tx                            step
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
  // Scheduled update and series of steps
  // ===========================================================================

  // Unused on the upstream lane
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         has_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         use_idle;
  logic        [EQ_DEPTH_W-1:0] use_depth;
  logic                         use_parity;
  logic                         use_switch;
  logic                         use_done;
  step_slot_e                   use_step;
  logic signed [           3:0] use_codes;
  logic        [EQ_DEPTH_W-1:0] read_depth;
  logic                         read_parity;
  logic                         series_busy;
  logic                         series_cancel;
  logic                         series_upset;
  logic                         series_fatal;

  assign has_cmd = ((tx.fc.code != CODE_NONE) && |(tx.fc.mask & tx.dmask)) ||
                   ((tx.shared.kind == DN_KIND_CMDS) &&
                    (((tx.shared.payload[CMDS_POS1_MSB-:CODE_W] != CODE_NONE) &&
                      |(tx.shared.payload[CMDS_POS1_MSB-CODE_W-:MAX_DOMAINS] & tx.dmask)) ||
                     ((tx.shared.payload[CMDS_POS2_MSB-:CODE_W] != CODE_NONE) &&
                      |(tx.shared.payload[CMDS_POS2_MSB-CODE_W-:MAX_DOMAINS] & tx.dmask))));

  // The upstream lane has no buffer and is never given an update
  if (!UPLINK) begin : g_series

    nsk_tx_series u_series (
        .clk_core    (clk_core),
        .rst_core_n  (rst_core_n),
        .assemble    (assemble),
        .slot_valid  (tx.valid),
        .slot_count  (tx.frame_count),
        .slot_cmd    (tx.valid && has_cmd),
        .slot_idle   (!tx.valid || (tx.shared.kind == DN_KIND_IDLE)),
        .sel_count   (ftime.frame_count),
        .sel         (ftime.sel),
        .reload      (ftime.reload),
        .push        (tx.eq_push),
        .push_frame  (tx.eq_frame),
        .push_depth  (tx.eq_depth),
        .push_parity (tx.eq_parity),
        .push_fine   (tx.eq_fine),
        .push_size   (tx.eq_size),
        .push_spacing(tx.eq_spacing),
        .offset      (step.offset),
        .use_depth   (use_depth),
        .use_parity  (use_parity),
        .use_idle    (use_idle),
        .use_switch  (use_switch),
        .use_done    (use_done),
        .use_step    (use_step),
        .use_codes   (use_codes),
        .read_depth  (read_depth),
        .read_parity (read_parity),
        .drop_window (tx.drop_window),
        .cancel      (series_cancel),
        .busy        (series_busy),
        .steps       (tx.eq_steps),
        .end_frame   (tx.eq_end),
        .stopped     (tx.eq_stopped),
        .range       (tx.eq_range),
        .carry_wait  (tx.eq_carry_wait),
        .upset       (series_upset),
        .upset_fatal (series_fatal)
    );

  end else begin : g_no_series

    assign use_depth        = '0;
    assign use_parity       = 1'b0;
    assign use_idle         = 1'b0;
    assign use_switch       = 1'b0;
    assign use_done         = 1'b0;
    assign use_step         = STEP_NONE;
    assign use_codes        = '0;
    assign read_depth       = '0;
    assign read_parity      = 1'b0;
    assign tx.drop_window   = 1'b0;
    assign series_cancel    = 1'b0;
    assign series_busy      = 1'b0;
    assign tx.eq_steps      = '0;
    assign tx.eq_end        = '0;
    assign tx.eq_stopped    = 1'b0;
    assign tx.eq_range      = 1'b0;
    assign tx.eq_carry_wait = 1'b0;
    assign series_upset     = 1'b0;
    assign series_fatal     = 1'b0;

  end

  // ===========================================================================
  // Payload register and equalization buffer
  // ===========================================================================

  source_e           source;
  source_e           s_source;
  logic              s_parity;
  logic              s_switch;
  logic              s_done;
  step_slot_e        s_step;
  logic signed [3:0] s_codes;
  logic              h_parity;
  logic              h_switch;
  logic              h_done;
  step_slot_e        h_step;
  logic signed [3:0] h_codes;
  logic              h_perr;
  logic              s_perr;

  always_comb begin
    if (use_idle) begin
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
      s_done   <= 1'b0;
      s_step   <= STEP_NONE;
      s_codes  <= '0;
      h_parity <= 1'b0;
      h_switch <= 1'b0;
      h_done   <= 1'b0;
      h_step   <= STEP_NONE;
      h_codes  <= '0;
      h_perr   <= 1'b0;
    end else if (assemble) begin
      s_source <= source;
      s_parity <= use_parity;
      s_switch <= use_switch;
      s_done   <= use_done;
      s_step   <= use_step;
      s_codes  <= use_codes;
    end else begin
      h_parity <= s_parity;
      h_switch <= s_switch;
      h_done   <= s_done;
      h_step   <= s_step;
      h_codes  <= s_codes;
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

  // A carry moves the word grid by one cycle. Upward, the word of the cycle
  // before is presented again. Downward, word 0 of the step's empty frame is
  // never presented, and a carry from parity 0 leaves one filler word.
  logic                     load_s0;
  logic                     load_h0;
  logic                     load_h1;
  logic                     hold;
  logic                     apply;
  logic signed [       3:0] apply_codes;
  logic                     apply_done;
  logic                     word0_sent;
  logic                     load0;
  logic        [WORD_W-1:0] word0;
  logic        [WORD_W-1:0] word1;
  logic        [ CRC_W-1:0] crc0;
  logic        [ CRC_W-1:0] crc0_q;
  logic                     load_perr;
  logic                     load_switch;
  logic                     load_done;
  logic                     load_echo;
  logic                     launch_q;
  logic                     perr_q;
  logic                     done_q;
  logic                     take_q;
  logic signed [       3:0] take_codes_q;

  always_comb begin
    if (present) begin
      load_s0 = !s_parity && (s_step != STEP_DOWN_LATE);
      load_h0 = 1'b0;
      load_h1 = word0_sent && ((s_parity && h_parity) || (s_step == STEP_DOWN_LATE));
      hold = s_step == STEP_UP_EARLY;
      apply   = ((s_step == STEP_PLAIN) && !s_parity) ||
                (s_step == STEP_UP_EARLY) || (s_step == STEP_DOWN_EARLY);
      apply_codes = s_codes;
      apply_done = s_done;
    end else begin
      load_s0 = 1'b0;
      load_h0 = h_parity && (h_step != STEP_UP_LATE);
      load_h1 = word0_sent && !h_parity;
      hold = h_step == STEP_UP_LATE;
      apply   = ((h_step == STEP_PLAIN) && h_parity) ||
                (h_step == STEP_UP_LATE) || (h_step == STEP_DOWN_LATE);
      apply_codes = h_codes;
      apply_done = h_done;
    end
  end

  assign load0       = load_s0 || load_h0;

  assign word0       = {FRAME_HEADER, load_s0 ? s_word0 : h_word0};
  assign load_perr   = load_s0 ? s_perr : h_perr;
  assign load_switch = load_s0 ? s_switch : h_switch;
  assign load_done   = load_s0 ? s_done : h_done;
  assign load_echo   = load_s0 ? s_echo : h_echo;
  assign crc0        = crc16_word0(word0) ^ {CRC_W{load_perr}};
  assign word1       = {h_word1, crc0_q ^ crc16_word1(h_word1)};

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      tx_word      <= '0;
      crc0_q       <= '0;
      launch_q     <= 1'b0;
      word0_sent   <= 1'b0;
      perr_q       <= 1'b0;
      done_q       <= 1'b0;
      take_q       <= 1'b0;
      take_codes_q <= '0;
    end else begin
      launch_q     <= load0 && load_echo;
      perr_q       <= load0 && load_perr;
      done_q       <= apply ? apply_done : (load0 && load_switch && load_done);
      take_q       <= apply;
      take_codes_q <= apply ? apply_codes : '0;

      // No word 1 leaves before the first word 0 after reset
      if (load0) word0_sent <= 1'b1;

      if (load0) begin
        tx_word <= word0;
        crc0_q  <= crc0;
      end else if (load_h1) begin
        tx_word <= word1;
      end else if (!hold) begin
        tx_word <= '0;
      end
    end
  end

  // ===========================================================================
  // Settings in force
  // ===========================================================================

  // The output side takes the read side's setting when the switch frame's
  // word 0 leaves and in the cycle a step takes effect
  typedef struct packed {
    logic [EQ_DEPTH_W-1:0] applied_depth;
    logic                  applied_parity;
    logic [FINE_W-1:0]     fine;
  } setting_t;

  setting_t setting;
  setting_t setting_next;
  logic     setting_upset;
  logic     setting_upset_fatal;

  always_comb begin
    setting_next = setting;
    if ((load0 && load_switch) || apply) begin
      setting_next.applied_depth  = read_depth;
      setting_next.applied_parity = read_parity;
    end
    if (apply) begin
      setting_next.fine = setting.fine + FINE_W'(apply_codes);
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

  assign tx_fine           = setting.fine;

  // ===========================================================================
  // Status
  // ===========================================================================

  // The step pulse is registered with the code it announces, so take is
  // high in the cycle the new code and word first show at the pins
  assign step.take         = take_q;
  assign step.codes        = take_codes_q;
  assign step.busy         = series_busy;

  assign tx.launch         = launch_q;
  assign tx.launch_fine    = tx_fine;
  assign tx.applied_depth  = setting.applied_depth;
  assign tx.applied_parity = setting.applied_parity;
  assign tx.applied_fine   = setting.fine;
  assign tx.eq_pending     = series_busy;
  assign tx.eq_done        = done_q;
  assign tx.eq_cancel      = series_cancel;
  assign tx.parity_error   = perr_q;
  assign tx.upset          = series_upset || setting_upset;
  assign tx.upset_fatal    = series_fatal || setting_upset_fatal;

endmodule
