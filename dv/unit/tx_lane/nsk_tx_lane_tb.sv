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
  localparam int WATCHDOG = 400_000;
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
    .tx        (tx)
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

  function automatic void place(input slot_t s, input int k);
    int      depth;
    int      parity;
    int      fine;
    int      out0;
    bit      sw;
    bit      use_new;
    expect_t e;
    use_new = plan_on && plan_applies && (longint'(s.count) >= plan_frame);
    depth   = use_new ? plan_depth : cur_depth;
    parity  = use_new ? plan_parity : cur_parity;
    fine    = use_new ? plan_fine : cur_fine;
    sw      = use_new && (longint'(s.count) == plan_frame);

    // Frames of the drop window are never sent
    if (plan_on && plan_applies && plan_drop > 0 && longint'(s.count) < plan_frame &&
        longint'(s.count) >= plan_frame - plan_drop)
      return;

    out0             = k + 2 + 2 * depth + parity;
    e.used           = 1'b1;
    e.slot           = s;
    e.invert         = 1'b0;
    e.is_switch      = sw;
    e.fine           = fine;
    e.word           = 0;
    expected[out0]   = e;
    e.word           = 1;
    e.is_switch      = 1'b0;
    expected[out0+1] = e;
    if (sw) expect_done_cycle = out0;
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

  // A lower fine code on a downstream lane: A needs the drop plus 33 frames
  function automatic bit lead_too_short(input longint lead, input int depth, input int fine);
    int drop;
    drop = (depth < cur_depth) ? cur_depth - depth : 0;
    return !UPLINK && fine < cur_fine && lead < drop + 33;
  endfunction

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
      if (tx_word !== w) begin
        fail($sformatf("frame %0d word %0d: got %h expected %h", e.slot.count, e.word, tx_word, w));
      end
      if (e.word == 0) begin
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
      if (tx.applied_depth !== EQ_DEPTH_W'(plan_depth) || tx.applied_parity !== plan_parity[0])
        fail("applied settings differ from the update");
      cur_depth  = plan_depth;
      cur_parity = plan_parity;
      cur_fine   = plan_fine;
      plan_on    = 1'b0;
    end
    if (tx.eq_cancel !== (c == expect_cancel_cycle))
      fail($sformatf("eq_cancel %0b, expected at cycle %0d", tx.eq_cancel, expect_cancel_cycle));
    if (tx.eq_cancel) cancels_seen++;

    // Drop window, in selector cycles. A lower fine code adds 32 quiet
    // frames ahead of it on a downstream lane.
    if (ftime.sel) begin
      bit     exp_window;
      longint fc;
      longint span;
      fc         = longint'(ftime.frame_count);
      span       = plan_drop + ((!UPLINK && plan_fine < cur_fine) ? 32 : 0);
      exp_window = plan_on && span > 0 && fc >= plan_frame - span && fc < plan_frame;
      if (plan_on && plan_cancel_frame >= 0) exp_window = exp_window && fc <= plan_cancel_frame;
      if (tx.drop_window) window_frames_seen++;
      if (tx.drop_window !== exp_window)
        fail($sformatf("drop_window %0b at frame %0d, expected %0b", tx.drop_window, fc, exp_window
             ));
    end
  endtask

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
    tx.eq_push           = push_now;
    if (push_now) begin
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

  function automatic void plan_update(input int c, input longint now);
    tx.eq_frame  = LANE_COUNT_W'(now + push_lead);
    tx.eq_depth  = EQ_DEPTH_W'(push_depth);
    tx.eq_parity = push_parity[0];
    tx.eq_fine   = FINE_W'(push_fine);
    if (push_lead < EQ_LEAD_FRAMES || push_lead >= 32768 ||
        lead_too_short(push_lead, push_depth, push_fine)) begin
      expect_cancel_cycle = c + 1;
      return;
    end
    plan_on = 1'b1;
    plan_frame = now + push_lead;
    plan_depth = UPLINK ? 0 : push_depth;
    plan_parity = UPLINK ? 0 : push_parity;
    plan_fine = push_fine;
    plan_drop = (plan_depth < cur_depth) ? cur_depth - plan_depth : 0;
    plan_cmd_in_window = push_cmd && plan_drop > 0;
    plan_applies = !plan_cmd_in_window;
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
    while (plan_on && n < 2000) begin
      @(negedge clk_core);
      n++;
      if (plan_cancel_frame >= 0 && frame_of_cycle(cyc) > plan_frame + 2) plan_on = 1'b0;
    end
    if (plan_on) fail("update neither applied nor cancelled");
    plan_on           = 1'b0;
    plan_cancel_frame = -1;
    cycles(2 * 70);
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
        automatic longint f = longint'(dut.asm_count);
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
    voted("dut.u_pending", index);
    if (index < 0) return;
    flip_bits(index, copy, 0, nsk_upset_pkg::registry::width(index));
  endtask

  // Copies a and b hit in different bits of an idle register: no two copies
  // agree, yet the vote keeps its value
  task automatic upset_two_copies();
    int index;
    voted("dut.u_pending", index);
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

    // Increases during traffic, with and without a parity change
    e0 = errors;
    schedule(70, 5, 0, 17, 1'b0);
    wait_plan();
    schedule(80, 5, 1, 200, 1'b0);
    wait_plan();
    schedule(66, 63, 1, 3, 1'b0);
    wait_plan();
    report("update_increase", e0);

    // Parity errors in the buffer invert the CRC
    if (!UPLINK) begin
      e0                   = errors;
      inject_parity_frames = 3;
      cycles(2 * 150);
      if (perr_seen != 3) fail($sformatf("%0d parity errors reported, 3 injected", perr_seen));
      report("parity_error", e0);
    end

    // Decreases drop the window frames, which carry no command
    e0 = errors;
    schedule(90, 10, 0, 40, 1'b0);
    wait_plan();
    schedule(64, 9, 0, 41, 1'b0);
    wait_plan();
    report("update_decrease", e0);

    // A command in the first or last frame of the drop window cancels
    e0             = errors;
    push_cmd_first = 1'b1;
    schedule(100, 2, 1, 77, 1'b1);
    wait_plan();
    push_cmd_first = 1'b0;
    schedule(100, 3, 0, 78, 1'b1);
    wait_plan();
    if (!UPLINK && tx.applied_depth !== 6'd9) fail("cancelled update changed the depth");
    report("cancel_on_command", e0);

    // Too little lead is rejected at once
    e0 = errors;
    schedule(63, 20, 0, 5, 1'b0);
    cycles(2 * 70);
    report("reject_short_lead", e0);

    // Leads of 2^15 frames or more are rejected too; just below is taken and
    // then replaced by the next request
    e0 = errors;
    schedule(32768, 20, 0, 5, 1'b0);
    cycles(2 * 10);
    schedule(40000, 20, 0, 5, 1'b0);
    cycles(2 * 10);
    schedule(32767, 21, 0, 6, 1'b0);
    cycles(2 * 10);
    if (!tx.eq_pending) fail("update 32767 frames ahead not pending");
    report("lead_limits", e0);

    // A count reload past A cancels the update
    e0 = errors;
    schedule(80, 20, 0, 9, 1'b0);
    cycles(2 * 20);
    plan_applies       = 1'b0;
    expect_jump_cancel = 1'b1;
    count_base += 200;
    cycles(2 * 20);
    plan_on = 1'b0;
    if (expect_jump_cancel) fail("no frame after the reload");
    cycles(2 * 100);
    report("cancel_on_reload", e0);

    // Down to depth zero
    e0 = errors;
    schedule(70, 0, 0, 0, 1'b0);
    wait_plan();
    cycles(2 * 100);
    report("update_to_zero", e0);

    // A later request replaces a pending one, which is never applied
    e0 = errors;
    schedule(100, 4, 0, 50, 1'b0);
    cycles(2 * 10);
    schedule(90, 6, 1, 51, 1'b0);
    wait_plan();
    if (!UPLINK && (tx.applied_depth !== 6'd6 || tx.applied_parity !== 1'b1))
      fail("replacing update not applied");
    if (tx.applied_fine !== 8'd51) fail("fine code of the replacing update not applied");
    report("update_replaced", e0);

    // A decrease scheduled far ahead raises the drop window only in the
    // frames just before A, never on the way there
    e0 = errors;
    schedule(600, 1, 0, 52, 1'b0);
    cycles(2 * 600);
    wait_plan();
    if (!UPLINK && tx.applied_depth !== 6'd1) fail("far decrease not applied");
    report("far_decrease_window", e0);

    // Core reset in mid-traffic, first slot right after the release
    e0 = errors;
    schedule(70, 7, 1, 12, 1'b0);
    wait_plan();
    cycles(11);
    @(posedge clk_core);
    #1;
    rst_core_n = 1'b0;
    expected.delete();
    cur_depth  = 0;
    cur_parity = 0;
    cur_fine   = 0;
    repeat (3) @(posedge clk_core);
    #1;
    rst_core_n = 1'b1;
    cycles(2 * 100);
    report("core_reset_mid_traffic", e0);

    // One copy of the pending update upset while it waits and in the
    // frame it is applied: the update lands at its frame with its settings
    e0 = errors;
    begin
      int upsets_before;
      int wait_cycles;
      bit flipped;
      upsets_before = upsets_seen;
      schedule(120, 11, 1, 93, 1'b0);
      cycles(2 * 20);
      upset_pending(nsk_upset_pkg::COPY_A);
      cycles(2 * 30);
      upset_pending(nsk_upset_pkg::COPY_B);
      wait_cycles = 0;
      flipped     = 1'b0;
      while (!tx.eq_done && wait_cycles < 4000) begin
        @(posedge clk_core);
        wait_cycles++;
        if (dut.take_switch && !flipped) begin
          upset_pending(nsk_upset_pkg::COPY_C);
          flipped = 1'b1;
        end
      end
      if (!flipped) fail("switch frame of the upset update not seen");
      wait_plan();
      if (!UPLINK && (tx.applied_depth !== 6'd11 || tx.applied_parity !== 1'b1))
        fail("update upset while pending not applied");
      if (tx.applied_fine !== 8'd93) fail("fine code upset while pending not applied");
      cycles(4);
      if (upsets_seen - upsets_before != 3)
        fail($sformatf("%0d upsets reported, 3 made", upsets_seen - upsets_before));
      if (fatal_seen != 0) fail("uncorrectable upset reported for single copies");

      // Two copies hit while no update waits: reported as uncorrectable,
      // and the lane carries on with the settings it has
      if (tx.eq_pending) fail("update still pending before the double upset");
      upset_two_copies();
      cycles(2 * 20);
      if (fatal_seen != 1) fail($sformatf("%0d uncorrectable upsets reported, 1 made", fatal_seen));
      if (tx.eq_pending) fail("double upset raised a pending update");
      if (tx.applied_fine !== 8'd93) fail("double upset changed the fine code");
    end
    report("pending_update_upsets", e0);

    // One copy of the settings in force hit in every bit: reported, and
    // the lane keeps its depth, parity and fine code
    e0 = errors;
    begin
      int upsets_before;
      int index;
      upsets_before = upsets_seen;
      voted("dut.u_setting", index);
      if (index >= 0) flip_bits(index, nsk_upset_pkg::COPY_B, 0, nsk_upset_pkg::registry::width(index));
      cycles(2 * 20);
      if (upsets_seen - upsets_before != 1)
        fail($sformatf("%0d upsets of the settings reported, 1 made", upsets_seen - upsets_before));
      if (fatal_seen != 1) fail("single-copy upset of the settings reported as uncorrectable");
      if (!UPLINK && (tx.applied_depth !== 6'd11 || tx.applied_parity !== 1'b1))
        fail("settings upset changed the depth or parity in force");
      if (tx.applied_fine !== 8'd93 || tx_fine !== 8'd93) fail("settings upset changed the fine code");
    end
    report("setting_upsets", e0);

    // A lower fine code with a drop of 40 needs 73 frames of lead. The
    // refused one would be applied if taken, as no command is sent.
    e0 = errors;
    begin
      int seen_before;
      schedule(70, 50, 1, 200, 1'b0);
      wait_plan();
      cmd_permille = 0;
      schedule(72, 10, 1, 100, 1'b0);
      wait_plan();
      cycles(2 * 100);
      cmd_permille = 300;
      if (!UPLINK && tx.applied_depth !== 6'd50) fail("update with 72 frames of lead applied");
      seen_before = window_frames_seen;
      schedule(73, 10, 1, 100, 1'b0);
      wait_plan();
      if (!UPLINK && tx.applied_depth !== 6'd10) fail("update with 73 frames of lead not applied");
      if (tx.applied_fine !== 8'd100) fail("fine code of the update with 73 frames not applied");
      if (!UPLINK && window_frames_seen - seen_before != 72)
        fail($sformatf("%0d frames held, 72 expected", window_frames_seen - seen_before));
    end
    report("fine_down_lead", e0);

    // Reloads cancel a lower fine code with room for its quiet frames, a
    // decrease into its drop window, a return before the quiet frames and
    // a reload onto A
    e0 = errors;
    schedule(300, 5, 1, 60, 1'b0);
    reload_after(20, 38);
    schedule(300, 0, 1, 120, 1'b0);
    reload_after(20, 5);
    schedule(300, 5, 1, 60, 1'b0);
    reload_after(280, 200);
    schedule(300, 4, 1, 20, 1'b0);
    reload_after(20, 0);
    if (!UPLINK && tx.applied_depth !== 6'd10) fail("update applied after a reload");
    if (tx.applied_fine !== 8'd100) fail("fine code applied after a reload");
    report("cancel_on_any_reload", e0);

    // Reloads by 65,536 frames either way leave the low 16 bits of the
    // count in step and must cancel all the same
    e0 = errors;
    begin
      int cancels_before;
      cancels_before = cancels_seen;
      schedule(300, 6, 1, 70, 1'b0);
      cycles(2 * 20);
      reload_by(65536);
      wait_plan();
      schedule(300, 6, 1, 70, 1'b0);
      cycles(2 * 20);
      reload_by(-65536);
      cycles(2 * 340);
      plan_on           = 1'b0;
      plan_cancel_frame = -1;
      if (cancels_seen - cancels_before != 2)
        fail($sformatf("%0d cancels for two reloads by 65,536 frames", cancels_seen - cancels_before));
      if (!UPLINK && tx.applied_depth !== 6'd10) fail("update applied after a reload by 65,536 frames");
      if (tx.applied_fine !== 8'd100) fail("fine code applied after a reload by 65,536 frames");
    end
    report("cancel_on_reload_65536", e0);

    // Held frames go on when the replacing update holds them too, and end
    // at once when it does not or when the update is cancelled
    e0 = errors;
    begin
      int seen_before;
      seen_before = window_frames_seen;
      schedule(70, 40, 1, 120, 1'b0);
      wait_plan();
      schedule(100, 40, 1, 90, 1'b0);
      cycles(2 * 80);
      schedule(73, 0, 1, 60, 1'b0);
      wait_plan();
      if (!UPLINK && tx.applied_depth !== 6'd0) fail("replacing update with 73 frames not applied");
      schedule(100, 0, 1, 30, 1'b0);
      cycles(2 * 90);
      schedule(500, 0, 1, 80, 1'b0);
      wait_plan();
      if (tx.applied_fine !== 8'd80) fail("far replacing update not applied");
      schedule(70, 5, 1, 90, 1'b0);
      wait_plan();
      push_cmd_first = 1'b1;
      schedule(120, 2, 1, 40, 1'b1);
      wait_plan();
      push_cmd_first = 1'b0;
      if (!UPLINK && tx.applied_depth !== 6'd5) fail("update cancelled by a command applied");
      if (!UPLINK && window_frames_seen == seen_before) fail("no frame held");
    end
    report("quiet_hold_release", e0);

    e0 = errors;
    if (!UPLINK && launches_seen == 0) fail("no echo launch seen");
    if (dones_seen < 7) fail($sformatf("only %0d updates applied", dones_seen));
    report("coverage_counts", e0);
    $display("words checked %0d, launches %0d, updates %0d, cancels %0d, idle words %0d",
             words_checked, launches_seen, dones_seen, cancels_seen, idle_words);
    $display("tx_lane: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
