// =============================================================================
// nsk_tx_lane_tb.sv : transmit lane against an independent frame encoder
// =============================================================================

`timescale 1ns / 1ps

module nsk_tx_lane_tb #(
  parameter bit UPLINK = 1'b0,
  parameter int SEED   = 1
);
  import nsk_pkg::*;

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int NUM_PORTS = 4;
  localparam int LANE = UPLINK ? NUM_PORTS : 2;
  localparam int WATCHDOG = 3_000_000;
  localparam int HISTORY = 1 << 20;
  localparam logic [MAX_DOMAINS-1:0] PORT_DOMAINS = 8'h05;

  // ===========================================================================
  // Design under test
  // ===========================================================================

  logic              clk_core = 1'b0;
  logic              rst_core_n = 1'b0;
  logic [WORD_W-1:0] tx_word;
  logic [FINE_W-1:0] tx_fine;

  nsk_time_if ftime ();
  nsk_lane_tx_if tx ();
  nsk_step_if step ();

  nsk_tx_lane #(
    .LANE     (LANE),
    .NUM_PORTS(NUM_PORTS),
    .UPLINK   (UPLINK)
  ) dut (
    .clk_core  (clk_core),
    .rst_core_n(rst_core_n),
    .tx_word   (tx_word),
    .tx_fine   (tx_fine),
    .ftime     (ftime),
    .tx        (tx),
    .step      (step)
  );

  always #6.25 clk_core = !clk_core;

  // ===========================================================================
  // Independent encoder
  // ===========================================================================

  // CRC-16 0x1021 by long division over the 64 bits ahead of the CRC
  function automatic logic [15:0] ref_crc(input logic [63:0] msg);
    logic [79:0] rem;
    rem = {msg, 16'h0000};
    for (int i = 79; i >= 16; i--) begin
      if (rem[i]) rem[i-:17] = rem[i-:17] ^ 17'h1_1021;
    end
    return rem[15:0];
  endfunction

  function automatic logic [79:0] ref_frame(input logic [59:0] fields, input bit invert);
    logic [63:0] msg;
    msg = {4'b0101, fields ^ 60'hB4E_1D2C_96A5_3F0D};
    return {msg, ref_crc(msg) ^ (invert ? 16'hFFFF : 16'h0000)};
  endfunction

  // ===========================================================================
  // Stimulus and expectation records
  // ===========================================================================

  typedef struct {
    bit                       valid;
    logic [FRAME_COUNT_W-1:0] count;
    cmd_t                     fc;
    dn_shared_t               shared;
    dmask_t                   throttled;
    logic [7:0]               fill;
    logic [DOM_IDX_W-1:0]     fill_dom;
    up_shared_t               up_shared;
  } slot_t;

  typedef struct {
    bit    used;
    slot_t slot;
    int    word;
    bit    invert;
    bit    is_switch;
    int    fine;
    bit    any;
  } expect_t;

  int                     errors = 0;
  int                     passed = 0;
  int                     failed = 0;
  int                     cyc = 0;
  logic    [CREDIT_W-1:0] credit_at         [HISTORY];
  dmask_t                 af_at             [HISTORY];
  dmask_t                 err_at            [HISTORY];
  expect_t                expected          [int];
  int                     words_checked = 0;
  int                     launches_seen = 0;
  int                     dones_seen = 0;
  int                     cancels_seen = 0;
  int                     perr_seen = 0;
  int                     idle_words = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 40) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // Applied settings in the model, and the plan of the pending update
  int     cur_depth = 0;
  int     cur_parity = 0;
  int     cur_fine = 0;
  bit     plan_on = 1'b0;
  longint plan_frame = 0;
  int     plan_depth = 0;
  int     plan_parity = 0;
  int     plan_fine = 0;
  bit     plan_applies = 1'b0;
  longint plan_cancel_frame = -1;
  int     plan_drop = 0;
  bit     plan_cmd_in_window = 1'b0;
  int     expect_done_cycle = -1;
  int     expect_cancel_cycle = -1;
  int     inject_parity_frames = 0;
  longint last_slot_frame = -1;
  int     reload_remaining = -1;
  longint reload_step = 0;
  int     window_frames_seen = 0;

  // Series in the model: walk chosen at the request, steps from frame A
  int     plan_walk = 0;
  int     plan_size = 2;
  int     plan_spacing = 1024;
  bit     plan_replaced = 1'b0;
  int     step_size = 2;
  int     step_spacing = 1024;
  int     offset = 200;
  bit     ser_on = 1'b0;
  int     ser_rest = 0;
  int     ser_left = 0;
  int     ser_size = 2;
  int     ser_spacing = 1024;
  longint ser_next = 0;
  longint ser_wait_from = -1;
  longint last_step_frame = -1_000_000;
  int     last_step_cycle = -1;
  int     last_step_codes = 0;
  int     mdl_w = 0;
  int     mdl_fine = 0;
  int     steps_seen = 0;
  int     carries_up = 0;
  int     carries_down = 0;
  int     stops_seen = 0;
  bit     expect_range = 1'b0;
  int     refuse_cancels = 0;
  bit     hold_sel = 1'b0;
  longint hold_frames = 0;
  bit     busy_frames = 1'b0;
  int     step_cycles[$];
  int     step_codes[$];
  int     takes_seen = 0;

  // ===========================================================================
  // Frame time
  // ===========================================================================

  longint count_base = 1000;
  int     idle_permille = 0;
  int     cmd_permille = 300;

  function automatic longint frame_of_cycle(input int c);
    return count_base + (c + 1) / 2;
  endfunction

  function automatic slot_t random_slot(input longint count);
    slot_t s;
    s.valid = 1'b1;
    s.count = FRAME_COUNT_W'(count);
    s.fc.code = ($urandom_range(0, 999) < cmd_permille) ? code_t'($urandom_range(1, 255)) :
        CODE_NONE;
    s.fc.mask = dmask_t'($urandom);
    s.shared.kind = dn_kind_e'($urandom_range(0, 6));
    s.shared.payload = DN_PAYLOAD_W'({$urandom, $urandom});
    s.throttled = dmask_t'($urandom);
    s.fill = 8'($urandom);
    s.fill_dom = 3'($urandom);
    s.up_shared.kind = up_kind_e'($urandom_range(0, 7));
    s.up_shared.payload = 22'($urandom);
    if (s.shared.kind == DN_KIND_CMDS && $urandom_range(0, 999) >= cmd_permille) begin
      s.shared.payload[CMDS_POS1_MSB-:CODE_W] = CODE_NONE;
      s.shared.payload[CMDS_POS2_MSB-:CODE_W] = CODE_NONE;
    end
    return s;
  endfunction

  function automatic void clear_cmds(ref slot_t s);
    s.fc.code = CODE_NONE;
    if (s.shared.kind == DN_KIND_CMDS) s.shared.kind = DN_KIND_IDLE;
  endfunction

  // ===========================================================================
  // Model of one assembled frame
  // ===========================================================================

  function automatic bit port_cmd(input slot_t s);
    bit found;
    found = s.fc.code != CODE_NONE && (s.fc.mask & PORT_DOMAINS) != '0;
    if (s.shared.kind == DN_KIND_CMDS) begin
      found |= s.shared.payload[CMDS_POS1_MSB-:CODE_W] != CODE_NONE &&
               (s.shared.payload[CMDS_POS1_MSB-CODE_W-:MAX_DOMAINS] & PORT_DOMAINS) != '0;
      found |= s.shared.payload[CMDS_POS2_MSB-:CODE_W] != CODE_NONE &&
               (s.shared.payload[CMDS_POS2_MSB-CODE_W-:MAX_DOMAINS] & PORT_DOMAINS) != '0;
    end
    return s.valid && found;
  endfunction

  function automatic bit empty_frame(input slot_t s, input longint n);
    return !port_cmd(s) && (!s.valid || s.shared.kind == DN_KIND_IDLE) && (n % 8192) != 0;
  endfunction

  function automatic int ceil_div(input int a, input int b);
    return (a + b - 1) / b;
  endfunction

  function automatic void place(input slot_t s, input int k);
    int      out0;
    int      w_old;
    int      codes;
    int      fine;
    int      carry;
    int      magnitude;
    bit      sw;
    bit      step_now;
    longint  n;
    expect_t e;
    n     = longint'(s.count);
    sw    = plan_on && plan_applies && (n == plan_frame);
    carry = 0;
    step_now = 1'b0;

    // Frames of the drop window are never sent
    if (plan_on && plan_applies && plan_drop > 0 && n < plan_frame && n >= plan_frame - plan_drop)
      return;

    // Frame A: the depth moves, the rest is a series
    if (sw) begin
      mdl_w = 2 * plan_depth + (mdl_w % 2);
      if (plan_walk != 0) begin
        ser_on        = 1'b1;
        ser_rest      = plan_walk;
        ser_size      = plan_size;
        ser_spacing   = plan_spacing;
        ser_left      = ceil_div(plan_walk < 0 ? -plan_walk : plan_walk, plan_size);
        ser_next      = n;
        ser_wait_from = -1;
        if (last_step_frame + plan_spacing > n) ser_next = last_step_frame + plan_spacing;
      end
    end

    // Step of this frame, a downward carry only in an empty frame
    w_old = mdl_w;
    if (ser_on && n >= ser_next) begin
      magnitude = ser_rest < 0 ? -ser_rest : ser_rest;
      codes     = magnitude < ser_size ? magnitude : ser_size;
      if (ser_rest < 0) codes = -codes;
      fine  = mdl_fine + codes;
      carry = fine > 255 ? 1 : fine < 0 ? -1 : 0;
      if (carry < 0 && !empty_frame(s, n)) begin
        carry = 0;
        if (ser_wait_from < 0) ser_wait_from = ser_next;
        if (n - ser_wait_from >= 64) begin
          ser_on              = 1'b0;
          ser_wait_from       = -1;
          expect_cancel_cycle = k + 1;
          stops_seen++;
        end else begin
          ser_next = n + 1;
        end
      end else begin
        step_now        = 1'b1;
        mdl_fine        = (fine + 256) % 256;
        mdl_w          += carry;
        ser_rest       -= codes;
        ser_left--;
        ser_wait_from   = -1;
        last_step_frame = n;
        last_step_cycle = k + 2 + w_old;
        last_step_codes = codes;
        step_cycles.push_back(k + 2 + w_old);
        step_codes.push_back(codes);
        steps_seen++;
        if (carry > 0) carries_up++;
        if (carry < 0) carries_down++;
        if (ser_left == 0) begin
          ser_on            = 1'b0;
          expect_done_cycle = k + 2 + w_old;
        end else begin
          ser_next = n + ser_spacing;
        end
      end
    end

    // The word at the old word-0 time of a carry is a repeat or belongs to
    // the lost frame
    e.used      = 1'b1;
    e.slot      = s;
    e.invert    = 1'b0;
    e.fine      = mdl_fine;
    e.any       = 1'b0;
    if (carry != 0) begin
      e.any               = 1'b1;
      e.word              = 1;
      e.is_switch         = 1'b0;
      expected[k + 2 + w_old] = e;
      e.any               = 1'b0;
      if (carry < 0) return;
    end
    out0             = k + 2 + mdl_w;
    e.is_switch      = sw;
    e.word           = 0;
    expected[out0]   = e;
    e.word           = 1;
    e.is_switch      = 1'b0;
    expected[out0+1] = e;
    if (sw && plan_walk == 0) expect_done_cycle = out0;
    if (sw) plan_on = 1'b0;
  endfunction

  function automatic logic [79:0] encode(input expect_t e, input int out0);
    logic [59:0] fields;
    if (UPLINK) begin
      fields = {
        e.slot.throttled,
        e.slot.fill,
        e.slot.fill_dom,
        e.slot.up_shared.kind,
        e.slot.up_shared.payload[21:8],
        af_at[out0%HISTORY],
        err_at[out0%HISTORY],
        e.slot.up_shared.payload[7:0]
      };
    end else begin
      fields = {e.slot.fc, credit_at[(out0-1)%HISTORY], e.slot.shared.kind, e.slot.shared.payload};
    end
    return ref_frame(fields, e.invert);
  endfunction

  // ===========================================================================
  // Cycle process: outputs of cycle cyc are checked, inputs of cycle cyc driven
  // ===========================================================================
  bit push_now = 1'b0;
  int push_lead;
  int push_depth;
  int push_parity;
  int push_fine;
  bit push_cmd;
  bit push_cmd_first = 1'b0;
  bit expect_jump_cancel = 1'b0;

  initial begin
    ftime.phase       = 1'b0;
    ftime.sel         = 1'b0;
    ftime.frame_count = '0;
    ftime.reload      = 1'b0;
    ftime.msg_valid   = 1'b0;
    ftime.msg         = '0;
    ftime.timed_valid = 1'b0;
    ftime.timed_cmd   = '0;
    ftime.timed_taken = 1'b0;
    ftime.timed_late  = 1'b0;
    tx.valid          = 1'b0;
    tx.frame_count    = '0;
    tx.fc             = '0;
    tx.shared         = '0;
    tx.credit         = '0;
    tx.dmask          = PORT_DOMAINS;
    tx.throttled      = '0;
    tx.fill           = '0;
    tx.fill_dom       = '0;
    tx.up_shared      = '0;
    tx.almost_full    = '0;
    tx.error          = '0;
    tx.eq_push        = 1'b0;
    tx.eq_frame       = '0;
    tx.eq_depth       = '0;
    tx.eq_parity      = 1'b0;
    tx.eq_fine        = '0;
    tx.eq_size        = EQ_SIZE_W'(2);
    tx.eq_spacing     = EQ_SPACING_W'(1024);
    step.offset       = '0;
  end

  always @(negedge clk_core) begin
    if (rst_core_n) check_outputs(cyc);
    drive_inputs(cyc);
  end

  always @(posedge clk_core) begin
    cyc++;
    if (cyc > WATCHDOG) begin
      $display("ERROR watchdog expired");
      $display("tx_lane: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic check_outputs(input int c);
    expect_t        e;
    logic    [79:0] f;
    logic    [39:0] w;
    bit             exp_launch;
    bit             exp_perr;

    exp_launch = 1'b0;
    exp_perr   = 1'b0;
    if (expected.exists(c)) begin
      e = expected[c];
      f = encode(e, (e.word == 0) ? c : c - 1);
      w = (e.word == 0) ? f[79:40] : f[39:0];
      words_checked++;
      if (!e.any && tx_word !== w) begin
        fail($sformatf("frame %0d word %0d: got %h expected %h", e.slot.count, e.word, tx_word, w));
      end
      if (e.word == 0 && !e.any) begin
        exp_launch = !UPLINK && e.slot.shared.kind == DN_KIND_ECHO_REQ;
        exp_perr   = e.invert;
        if (tx_fine !== FINE_W'(e.fine))
          fail($sformatf("tx_fine %0d, expected %0d", tx_fine, e.fine));
      end
      expected.delete(c);
    end else begin
      check_fill(c);
    end

    if (tx.launch !== exp_launch)
      fail($sformatf("launch %0b, expected %0b", tx.launch, exp_launch));
    if (tx.launch && tx.launch_fine !== tx_fine)
      fail("launch_fine differs from the applied fine code");
    if (tx.launch) launches_seen++;
    if (tx.parity_error !== exp_perr)
      fail($sformatf("parity_error %0b, expected %0b", tx.parity_error, exp_perr));
    if (tx.parity_error) perr_seen++;

    if (tx.eq_done !== (c == expect_done_cycle))
      fail($sformatf("eq_done %0b, expected at cycle %0d", tx.eq_done, expect_done_cycle));
    if (tx.eq_done) begin
      dones_seen++;
      if (tx.applied_depth !== EQ_DEPTH_W'(mdl_w / 2) || tx.applied_parity !== 1'(mdl_w % 2) ||
          tx.applied_fine !== FINE_W'(mdl_fine))
        fail($sformatf("applied %0d/%0d/%0d, model %0d/%0d/%0d", tx.applied_depth, tx.applied_parity,
                       tx.applied_fine, mdl_w / 2, mdl_w % 2, mdl_fine));
    end
    // Step pulses in the cycle the new code shows, with the step's codes
    if (step.take) begin
      takes_seen++;
      if (step_cycles.size() == 0 || step_cycles[0] != c || step_codes[0] != int'(step.codes))
        fail($sformatf("step of %0d codes taken, model %0d codes at cycle %0d", step.codes,
                       step_codes.size() > 0 ? step_codes[0] : 0, step_cycles.size() > 0 ? step_cycles[0] : -1));
      if (step_cycles.size() > 0) begin
        void'(step_cycles.pop_front());
        void'(step_codes.pop_front());
      end
    end else if (step_cycles.size() > 0 && step_cycles[0] < c) begin
      fail($sformatf("step of cycle %0d not taken", step_cycles[0]));
      void'(step_cycles.pop_front());
      void'(step_codes.pop_front());
    end

    if (tx.eq_cancel !== (c == expect_cancel_cycle))
      fail($sformatf("eq_cancel %0b, expected at cycle %0d", tx.eq_cancel, expect_cancel_cycle));
    if (tx.eq_cancel) cancels_seen++;

  endtask

  // Frames held at the selector stage: the drop window of a decrease and
  // the frames from a downward carry's frame until it is taken
  function automatic bit carry_next();
    int magnitude;
    magnitude = ser_rest < 0 ? -ser_rest : ser_rest;
    return ser_rest < 0 && mdl_fine < (magnitude < ser_size ? magnitude : ser_size);
  endfunction

  always @(posedge clk_core) begin
    if (rst_core_n && ftime.sel && !UPLINK) begin
      bit     exp_window;
      longint fc;
      fc         = longint'(ftime.frame_count);
      exp_window = plan_on && plan_drop > 0 && fc >= plan_frame - plan_drop && fc < plan_frame;
      if (plan_on && plan_cancel_frame >= 0) exp_window = exp_window && fc <= plan_cancel_frame;
      exp_window |= ser_on && fc >= ser_next && carry_next();
      if (tx.drop_window) window_frames_seen++;
      if (tx.drop_window && ser_on) hold_frames++;
      hold_sel = tx.drop_window;
      if (tx.drop_window !== exp_window)
        fail($sformatf("drop_window %0b at frame %0d, expected %0b", tx.drop_window, fc, exp_window));
    end
  end

  // Words outside every expected frame: fill frames, or one zero word
  // where the word parity changes
  logic [79:0] fill_frame;
  bit          fill_next = 1'b0;

  task automatic check_fill(input int c);
    idle_words++;

    if (fill_next) begin
      if (tx_word !== fill_frame[39:0])
        fail($sformatf("fill frame word 1: got %h expected %h", tx_word, fill_frame[39:0]));
      fill_next = 1'b0;
      return;
    end
    fill_frame = ref_frame(
        UPLINK ? {36'h0, af_at[c % HISTORY], err_at[c % HISTORY], 8'h00}
               : {CMD_W'(0), credit_at[(c - 1) % HISTORY], (PAYLOAD_W - CMD_W - CREDIT_W)'(0)},
        1'b0
    );
    if (tx_word === fill_frame[79:40]) begin
      fill_next = 1'b1;
    end else if (tx_word !== '0) begin
      fail($sformatf("unexpected word %h outside the expected frames", tx_word));
    end
  endtask

  task automatic drive_inputs(input int c);
    longint f;
    slot_t  s;
    bit     reload_now;

    // A reload lands in a selector cycle, reload_remaining frames before A
    if (c[0] && reload_remaining >= 0) begin
      count_base += plan_frame - longint'(reload_remaining) - frame_of_cycle(c);
      reload_remaining = -1;
    end
    if (c[0] && reload_step != 0) begin
      count_base += reload_step;
      reload_step = 0;
    end

    // Frame time: phase 0 on even cycles, selector in odd cycles
    ftime.phase          = c[0];
    ftime.sel            = c[0];
    f                    = frame_of_cycle(c);
    ftime.frame_count    = FRAME_COUNT_W'(f);

    credit_at[c%HISTORY] = CREDIT_W'($urandom);
    af_at[c%HISTORY]     = dmask_t'($urandom);
    err_at[c%HISTORY]    = dmask_t'($urandom);
    tx.credit            = credit_at[c%HISTORY];
    tx.almost_full       = af_at[c%HISTORY];
    tx.error             = err_at[c%HISTORY];

    // Scheduled update, planned by the model from the frame at the selector
    tx.eq_push           = push_now && c[0];
    tx.eq_size           = EQ_SIZE_W'(step_size);
    tx.eq_spacing        = EQ_SPACING_W'(step_spacing);
    step.offset          = CAP_OFFSET_W'(offset);
    if (push_now && c[0]) begin
      plan_update(c, f);
      push_now = 1'b0;
    end

    // The time unit's reload event comes with the slot of the first frame
    // of the new count, whether that slot is used or not
    tx.valid     = 1'b0;
    ftime.reload = 1'b0;
    if (!c[0] && rst_core_n) begin
      reload_now      = last_slot_frame >= 0 && f != last_slot_frame + 1;
      last_slot_frame = f;
      ftime.reload    = reload_now;
      s = random_slot(f);
      if (expect_jump_cancel && f > plan_frame) begin
        expect_cancel_cycle = c + 1;
        expect_jump_cancel  = 1'b0;
      end
      if (plan_on && plan_drop > 0 && f >= plan_frame - plan_drop && f < plan_frame) begin
        if (!plan_cmd_in_window || f != plan_cancel_frame) clear_cmds(s);
        if (plan_cmd_in_window && f == plan_cancel_frame) begin
          s.fc.code           = CODE_FIFO_CLEAR;
          s.fc.mask           = PORT_DOMAINS;
          expect_cancel_cycle = c + 1;
        end
      end
      if (hold_sel && s.shared.kind inside {DN_KIND_ECHO_REQ, DN_KIND_SC_HEAD, DN_KIND_SC_BODY,
                                            DN_KIND_CREDIT_RESET, DN_KIND_RSVD7})
        s.shared.kind = DN_KIND_IDLE;
      if (busy_frames) begin
        s.fc.code = CODE_FIFO_CLEAR;
        s.fc.mask = PORT_DOMAINS;
      end
      if ($urandom_range(0, 999) < idle_permille) begin
        s.valid     = 1'b0;
        s.fc        = '0;
        s.shared    = '0;
        s.throttled = '0;
        s.fill      = '0;
        s.fill_dom  = '0;
        s.up_shared = '0;
      end
      // A reload that changes the count cancels the pending update
      if (reload_now && plan_on && plan_applies) begin
        expect_cancel_cycle = c + 1;
        plan_applies        = 1'b0;
        plan_cancel_frame   = f;
      end
      if (reload_now && ser_on) begin
        expect_cancel_cycle = c + 1;
        ser_on              = 1'b0;
        stops_seen++;
      end

      tx.valid       = s.valid;
      tx.frame_count = s.count[LANE_COUNT_W-1:0];
      tx.fc          = s.fc;
      tx.shared      = s.shared;
      tx.throttled   = s.throttled;
      tx.fill        = s.fill;
      tx.fill_dom    = s.fill_dom;
      tx.up_shared   = s.up_shared;
      place(s, c);
    end

  endtask

  function automatic int abs_of(input int value);
    return value < 0 ? -value : value;
  endfunction

  // Depth choice among D' - 1, D' and D' + 1: the shortest walk that keeps
  // the offset at or below 576, the later of two of the same size
  function automatic void plan_update(input int c, input longint now);
    int r;
    int start;
    int best;
    int best_depth;
    int walks[3];
    int depths[3];
    tx.eq_frame  = LANE_COUNT_W'(now + push_lead);
    tx.eq_depth  = EQ_DEPTH_W'(push_depth);
    tx.eq_parity = push_parity[0];
    tx.eq_fine   = FINE_W'(push_fine);
    expect_range = 1'b0;
    if (push_lead < EQ_LEAD_FRAMES || push_lead >= 32768) begin
      expect_cancel_cycle = c + 2;
      refuse_cancels++;
      return;
    end
    r      = 256 * (push_parity - mdl_w % 2) + push_fine - mdl_fine;
    start  = offset - ((last_step_cycle > c + 1) ? last_step_codes : 0);
    walks  = '{r + 512, r, r - 512};
    depths = '{push_depth - 1, push_depth, push_depth + 1};
    best   = -1;
    for (int i = 0; i < 3; i++) begin
      if (depths[i] < 0 || depths[i] > 63) continue;
      if (walks[i] < 0 && start - walks[i] > 576) continue;
      if (best < 0 || abs_of(walks[i]) < abs_of(walks[best])) best = i;
    end
    if (best < 0) begin
      expect_cancel_cycle = c + 2;
      expect_range        = 1'b1;
      refuse_cancels++;
      return;
    end
    best_depth         = depths[best];
    plan_replaced      = plan_on || ser_on;
    ser_on             = 1'b0;
    ser_wait_from      = -1;
    plan_on            = 1'b1;
    plan_frame         = now + push_lead;
    plan_depth         = best_depth;
    plan_walk          = walks[best];
    plan_size          = step_size;
    plan_spacing       = step_spacing;
    plan_drop          = (best_depth < mdl_w / 2) ? mdl_w / 2 - best_depth : 0;
    plan_cmd_in_window = push_cmd && plan_drop > 0;
    plan_applies       = !plan_cmd_in_window;
    plan_cancel_frame  = !plan_cmd_in_window ? -1 :
                         push_cmd_first ? plan_frame - plan_drop : plan_frame - 1;
  endfunction

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic cycles(input int n);
    repeat (n) @(negedge clk_core);
  endtask

  // Schedule an update lead frames ahead; the model decides what must happen
  task automatic schedule(input int lead, input int depth, input int parity, input int fine,
                          input bit cmd_in_window);
    push_lead   = lead;
    push_depth  = UPLINK ? 0 : depth;
    push_parity = UPLINK ? 0 : parity;
    push_fine   = fine;
    push_cmd    = cmd_in_window;
    push_now    = 1'b1;
    while (push_now) @(posedge clk_core);
    cycles(2);
  endtask

  task automatic wait_plan();
    int n;
    n = 0;
    while ((plan_on || ser_on) && n < 1_500_000) begin
      @(negedge clk_core);
      n++;
      if (plan_cancel_frame >= 0 && frame_of_cycle(cyc) > plan_frame + 2) plan_on = 1'b0;
    end
    if (plan_on || ser_on) fail("update neither ended nor cancelled");
    plan_on           = 1'b0;
    plan_cancel_frame = -1;
    cycles(2 * 70);
  endtask

  // A move of E by the given codes from the model's setting
  task automatic move(input int lead, input int codes, input bit cmd_in_window);
    int total;
    total = mdl_w * 256 + mdl_fine + codes;
    schedule(lead, total / 512, (total / 256) % 2, total % 256, cmd_in_window);
  endtask

  task automatic series_step(input int size, input int spacing);
    step_size    = size;
    step_spacing = spacing;
  endtask

  // Reload of the count after the given frames, the given frames before A
  task automatic reload_after(input int frames, input int remaining);
    cycles(2 * frames);
    reload_remaining = remaining;
    while (reload_remaining >= 0) @(negedge clk_core);
    wait_plan();
  endtask

  // Reload of the count by a whole step, in the next selector cycle
  task automatic reload_by(input longint step);
    reload_step = step;
    while (reload_step != 0) @(negedge clk_core);
  endtask

  task automatic report(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // Parity bit flips in the buffer, a few frames after now
  localparam int RAM_BIT = 60;

  if (!UPLINK) begin : g_inject
    always @(negedge clk_core) begin
      if (inject_parity_frames > 0 && dut.g_dn.ram_en && dut.g_dn.ram_we && rst_core_n) begin
        automatic int     a = int'(dut.g_dn.ram_addr);
        automatic longint f = longint'(dut.g_series.u_series.asm_count);
        @(posedge clk_core);
        #1;
        dut.g_dn.u_buffer.mem[a][RAM_BIT] = !dut.g_dn.u_buffer.mem[a][RAM_BIT];
        mark_invert(f);
        inject_parity_frames--;
      end
    end
  end

  function automatic void mark_invert(input longint f);
    foreach (expected[k]) begin
      if (longint'(expected[k].slot.count) == f) expected[k].invert = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Upsets of one voted copy
  // ===========================================================================

  int upsets_seen = 0;
  int fatal_seen = 0;

  always @(posedge clk_core) begin
    if (rst_core_n && tx.upset) upsets_seen++;
    if (rst_core_n && tx.upset_fatal) fatal_seen++;
  end

  // Index of one voted register in the upset registry
  task automatic voted(input string name, output int index);
    int found[$];
    nsk_upset_pkg::registry::match(name, found);
    index = found.size() == 1 ? found[0] : -1;
    if (index < 0) fail($sformatf("%0d voted registers named %s", found.size(), name));
  endtask

  // The bound checker flips the queued bits at the next falling edge and the
  // vote repairs them at the rising edge after
  task automatic flip_bits(input int index, input nsk_upset_pkg::copy_e copy, input int first,
                           input int count);
    for (int b = first; b < first + count; b++) begin
      if (!nsk_upset_pkg::registry::flip(index, copy, b)) fail($sformatf("flip of bit %0d refused", b));
    end
    @(negedge clk_core);
    #1;
  endtask

  // Every bit of one copy of the pending update
  task automatic upset_pending(input nsk_upset_pkg::copy_e copy);
    int index;
    voted("dut.g_series.u_series.u_pending", index);
    if (index < 0) return;
    flip_bits(index, copy, 0, nsk_upset_pkg::registry::width(index));
  endtask

  // Copies a and b hit in different bits of an idle register: no two copies
  // agree, yet the vote keeps its value
  task automatic upset_two_copies();
    int index;
    voted("dut.g_series.u_series.u_pending", index);
    if (index < 0) return;
    void'(nsk_upset_pkg::registry::flip(index, nsk_upset_pkg::COPY_A, 0));
    flip_bits(index, nsk_upset_pkg::COPY_B, 1, 1);
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  initial begin
    int e0;
    void'($urandom(SEED));
    repeat (4) @(negedge clk_core);
    rst_core_n    = 1'b1;

    // Base latency and framing at depth zero, with idle slots
    e0            = errors;
    idle_permille = 100;
    cycles(2 * 300);
    idle_permille = 0;
    if (words_checked < 500) fail("too few words checked at depth zero");
    report("depth0_latency", e0);

    if (!UPLINK) begin

      // Depth changes alone during traffic
      e0 = errors;
      schedule(70, 5, 0, 0, 1'b0);
      wait_plan();
      schedule(66, 63, 0, 0, 1'b0);
      wait_plan();
      report("update_increase", e0);

      // Parity errors in the buffer invert the CRC
      e0                   = errors;
      inject_parity_frames = 3;
      cycles(2 * 150);
      if (perr_seen != 3) fail($sformatf("%0d parity errors reported, 3 injected", perr_seen));
      report("parity_error", e0);

      // Decreases drop the window frames, which carry no command
      e0 = errors;
      schedule(90, 10, 0, 0, 1'b0);
      wait_plan();
      schedule(64, 9, 0, 0, 1'b0);
      wait_plan();
      report("update_decrease", e0);

      // A command in the first or last frame of the drop window cancels
      e0             = errors;
      push_cmd_first = 1'b1;
      schedule(100, 2, 0, 0, 1'b1);
      wait_plan();
      push_cmd_first = 1'b0;
      if (tx.eq_stopped) fail("a cancelled update that replaced nothing set STOPPED");
      schedule(2000, 9, 0, 0, 1'b0);
      schedule(100, 3, 0, 0, 1'b1);
      wait_plan();
      if (tx.applied_depth !== 6'd9) fail("cancelled update changed the depth");
      if (!tx.eq_stopped) fail("a cancelled replacing update did not set STOPPED");
      report("cancel_on_command", e0);

      // Leads below 64 or of 2^15 frames and more are refused at once
      e0 = errors;
      schedule(63, 20, 0, 5, 1'b0);
      cycles(2 * 70);
      schedule(32768, 20, 0, 5, 1'b0);
      cycles(2 * 10);
      schedule(32767, 21, 0, 0, 1'b0);
      cycles(2 * 10);
      if (!tx.eq_pending) fail("update 32767 frames ahead not pending");
      schedule(70, 9, 0, 0, 1'b0);
      wait_plan();
      report("lead_limits", e0);

      // Steps up and down by 1, 3, 128 and 255 codes
      e0 = errors;
      series_step(2, 128);
      move(70, 1, 1'b0);
      wait_plan();
      move(70, -1, 1'b0);
      wait_plan();
      series_step(3, 128);
      move(70, 3, 1'b0);
      wait_plan();
      move(70, -3, 1'b0);
      wait_plan();
      move(80, 128, 1'b0);
      wait_plan();
      move(80, -128, 1'b0);
      wait_plan();
      if (tx_fine !== 8'd0) fail("code not back at 0");
      report("steps_small_and_128", e0);

      e0 = errors;
      move(70, 100, 1'b0);
      wait_plan();
      move(70, 255, 1'b0);
      wait_plan();
      if (tx.applied_depth !== 6'd9 || tx.applied_parity !== 1'b1 || tx_fine !== 8'd99)
        fail("255 codes up did not carry into the parity");
      move(70, -255, 1'b0);
      wait_plan();
      report("steps_255", e0);

      // Across the wrap both ways, from either parity
      e0 = errors;
      series_step(3, 128);
      move(70, 152, 1'b0);
      wait_plan();
      move(70, 7, 1'b0);
      wait_plan();
      move(70, 256, 1'b0);
      wait_plan();
      move(70, -7, 1'b0);
      wait_plan();
      move(70, -256, 1'b0);
      wait_plan();
      if (carries_up < 2 || carries_down < 2)
        fail($sformatf("%0d upward and %0d downward carries", carries_up, carries_down));
      report("carries_both_ways", e0);

      // A later request replaces the series between two steps
      e0 = errors;
      series_step(2, 200);
      move(70, 40, 1'b0);
      cycles(2 * 900);
      move(80, -20, 1'b0);
      wait_plan();
      report("replaced_mid_series", e0);

      // A reload stops the series at the setting in force
      e0 = errors;
      series_step(2, 128);
      move(70, 30, 1'b0);
      cycles(2 * 600);
      reload_by(500);
      wait_plan();
      if (!tx.eq_stopped) fail("STOPPED not set after a reload");
      if (tx.eq_steps !== '0) fail("steps left after a stopped series");

      // A reload by 65,536 frames leaves the low count bits in step and
      // cancels a pending update all the same
      begin
        int cancels_before;
        cancels_before = cancels_seen;
        schedule(300, 6, 0, 0, 1'b0);
        cycles(2 * 20);
        reload_by(65536);
        wait_plan();
        if (cancels_seen != cancels_before + 1) fail("reload by 65,536 frames did not cancel");
        if (tx.applied_depth === 6'd6) fail("update applied after a reload by 65,536 frames");
      end
      report("reload_stops_series", e0);

      // A downward carry waits for an empty frame, and stops its series
      // when 64 frames in a row carry a command
      e0 = errors;
      begin
        int stops_before;
        series_step(2, 128);
        move(70, 4 - mdl_fine, 1'b0);
        wait_plan();
        cmd_permille = 900;
        move(70, -8, 1'b0);
        wait_plan();
        cmd_permille = 300;
        if (hold_frames == 0) fail("no frame held for the downward carry");
        move(70, 8, 1'b0);
        wait_plan();
        stops_before = stops_seen;
        move(70, -8, 1'b0);
        while (!(ser_on && carry_next() && frame_of_cycle(cyc) + 4 >= ser_next) && (plan_on || ser_on))
          @(negedge clk_core);
        busy_frames = 1'b1;
        wait_plan();
        busy_frames = 1'b0;
        if (stops_seen != stops_before + 1) fail("a carry with no empty frame did not stop");
        if (!tx.eq_stopped) fail("STOPPED not set after a carry that found no empty frame");
      end
      report("carry_postponed_and_stopped", e0);

      // Walks of more than 256 codes go the short way round through the
      // next depth, and a high offset forces the long way
      e0 = errors;
      begin
        int depth_before;
        series_step(3, 128);
        move(70, 1024 + 300 - (mdl_w * 256 + mdl_fine) % 256, 1'b0);
        wait_plan();
        move(70, 300, 1'b0);
        wait_plan();
        move(70, -300, 1'b0);
        wait_plan();
        move(70, -256, 1'b0);
        wait_plan();
        offset       = 560;
        depth_before = mdl_w / 2;
        move(70, -100, 1'b0);
        wait_plan();
        if (mdl_w / 2 != depth_before - 1 || steps_seen == 0)
          fail("a high offset did not force the walk through the lower depth");
        offset = 200;
      end
      report("depth_choice", e0);

      // No depth keeps a walk to an earlier arrival within reach
      e0 = errors;
      begin
        int total;
        offset = 500;
        total  = mdl_w * 256 + mdl_fine;
        schedule(70, 0, 0, 0, 1'b0);
        cycles(2 * 10);
        if (total < 512 && !tx.eq_range) fail("RANGE not set");
        wait_plan();
        offset = 200;
      end
      report("range_refused", e0);

      // Core reset in mid-traffic, first slot right after the release
      e0 = errors;
      schedule(70, 7, 0, 0, 1'b0);
      wait_plan();
      cycles(11);
      @(posedge clk_core);
      #1;
      rst_core_n = 1'b0;
      expected.delete();
      step_cycles.delete();
      step_codes.delete();
      mdl_w    = 0;
      mdl_fine = 0;
      last_step_frame = -1_000_000;
      repeat (3) @(posedge clk_core);
      #1;
      rst_core_n = 1'b1;
      cycles(2 * 100);
      report("core_reset_mid_traffic", e0);

      // One copy of the pending update upset while it waits
      e0 = errors;
      begin
        int upsets_before;
        upsets_before = upsets_seen;
        schedule(120, 11, 0, 0, 1'b0);
        cycles(2 * 20);
        upset_pending(nsk_upset_pkg::COPY_A);
        cycles(2 * 30);
        upset_pending(nsk_upset_pkg::COPY_B);
        wait_plan();
        if (tx.applied_depth !== 6'd11) fail("update upset while pending not applied");
        cycles(4);
        if (upsets_seen - upsets_before != 2)
          fail($sformatf("%0d upsets reported, 2 made", upsets_seen - upsets_before));
        if (fatal_seen != 0) fail("uncorrectable upset reported for single copies");
        upset_two_copies();
        cycles(2 * 20);
        if (fatal_seen != 1) fail($sformatf("%0d uncorrectable upsets reported, 1 made", fatal_seen));
      end
      report("pending_update_upsets", e0);

      e0 = errors;
      if (launches_seen == 0) fail("no echo launch seen");
      if (steps_seen < 100) fail($sformatf("only %0d steps taken", steps_seen));
      report("coverage_counts", e0);
    end

    $display("words checked %0d, launches %0d, updates %0d, cancels %0d, steps %0d (%0d taken), carries %0d up %0d down, held %0d, idle words %0d",
             words_checked, launches_seen, dones_seen, cancels_seen, steps_seen, takes_seen, carries_up, carries_down,
             hold_frames, idle_words);
    $display("tx_lane: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
