// =============================================================================
// nsk_top_timed_kept.svh : timed commands kept across a reload and a move
// =============================================================================

// ===========================================================================
// Timed commands of a test at the pins, with the frame count of each frame
// ===========================================================================

class nsk_top_timed_watch extends nsk_tb_listener;

  nsk_top_bench bench;
  int           num_ports;
  logic [7:0]   first_code;
  int           codes;

  // Commands seen, per port, in the order they left
  int           seen_code[][$];
  longint       seen_cycle[][$];

  // Frame counts at port 0. The model gives them until follow_pins is set.
  // From then on they follow the gaps between frames at the pins: one per
  // two cycles, and an odd gap is a frame-phase move, which steps the count
  // by one extra when the capture moved earlier (interface Section 5.3).
  bit           follow_pins;
  bit           move_earlier;
  longint       count_at[longint];
  longint       last_cycle;
  longint       last_count;
  longint       stepped[$];

  function new(nsk_top_bench model_bench, int ports, logic [7:0] code, int code_count);
    bench      = model_bench;
    num_ports  = ports;
    first_code = code;
    codes      = code_count;
    seen_code  = new[num_ports];
    seen_cycle = new[num_ports];
    last_cycle = -1;
    last_count = -1;
  endfunction

  function longint model_count(longint cycle);
    foreach (bench.hub.decided_sel[i]) begin
      if (bench.hub.decided_sel[i] == cycle - nsk_ref_pkg::SEL_TO_WORD0) return bench.hub.decided_frame[i];
    end
    return -1;
  endfunction

  function void track(longint cycle);
    longint gap;
    longint count;
    gap = cycle - last_cycle;
    if (!follow_pins || last_cycle < 0) begin
      count = model_count(cycle);
      if (count < 0 && last_cycle >= 0) count = last_count + gap / 2;
    end else if (gap % 2 == 0) begin
      count = last_count + gap / 2;
    end else if (move_earlier) begin
      count = last_count + (gap + 1) / 2;
      stepped.push_back(count - 1);
    end else begin
      count = last_count + (gap - 1) / 2;
    end
    count_at[cycle] = count;
    last_cycle      = cycle;
    last_count      = count;
  endfunction

  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
    tb_dn_t  fields;
    tb_cmd_t command;
    if (lane >= num_ports) return;
    if (lane == 0) track(cycle);
    fields = dn_decode(frame);
    for (int i = 0; i < 3; i++) begin
      command = dn_command(fields, i);
      if (command.code < first_code || int'(command.code) >= int'(first_code) + codes) continue;
      seen_code[lane].push_back(int'(command.code - first_code));
      seen_cycle[lane].push_back(cycle);
    end
  endfunction

endclass

// ===========================================================================
// Timed commands whose fire frame a reload or a frame-phase move passes
// ===========================================================================

class nsk_top_timed_kept extends nsk_top_base;

  // Parent phase step of a relock: one word less T/10, so that the capture
  // moves by one word and the capture offset by T/10 in the same direction
  localparam real         MOVE_PS       = 0.9 * T_CORE;
  localparam int          COMMANDS      = 24;
  localparam int          LOCK_GOOD     = 255;
  localparam logic [11:0] TOP_LINK_CTRL = 12'h010;

  nsk_top_timed_watch watch;
  bit                 phase_move;
  longint             fire[$];
  logic [7:0]         mask[$];
  logic [31:0]        fired_before;
  logic [31:0]        lates_before;
  logic [31:0]        rejects_before;
  longint             check_start;
  longint             step_after_check;

  function new(nsk_tb_env environment, string test_name, bit move);
    super.new(environment, test_name);
    phase_move = move;
  endfunction

  function logic [7:0] command_mask(int index);
    if (index % 5 == 4) return bench.hub.domain_bits;
    return 8'(1 << (index % env.num_domains));
  endfunction

  // Insert through the registers. With model set the reference model takes
  // the command too.
  task insert(longint frame, bit model);
    bit         accepted;
    logic [7:0] code;
    code = 8'(watch.first_code + 8'(fire.size()));
    fire.push_back(frame);
    mask.push_back(command_mask(fire.size() - 1));
    if (model) begin
      timed_insert(frame, code, mask[$], accepted);
      void'(check(accepted, $sformatf("timed command %02h for frame %0h accepted by the model", code, frame)));
    end else begin
      write_reg(TOP_TQ_FIRE_LO, frame[31:0]);
      write_reg(TOP_TQ_FIRE_HI, {16'h0, frame[47:32]});
      write_reg(TOP_TQ_CMD, {16'h0, code, mask[$]});
    end
  endtask

  // ===========================================================================
  // Reload past the head
  // ===========================================================================

  // AUTO_RESYNC reloads the counter from a message that jumps over the head's
  // fire frame and lands on the first of twelve queued commands
  task reload();
    longint head;
    longint jump;
    head = bench.hub.count + 300;
    jump = (((bench.hub.count + 8192) >> TIME_LOW_BITS) + 1) << TIME_LOW_BITS;
    write_reg(TOP_TIME_CTRL, 32'h6);
    bench.hub.auto_resync = 1;
    insert(head, 1);
    for (int n = 0; n < 12; n++) insert(jump + n, 1);
    void'(check(bench.hub.count < head - 100, $sformatf("inserts done by frame %0h, head fires at %0h",
                                                         bench.hub.count, head)));
    note($sformatf("%s: head at frame %0h, counter reloaded to %0h", name, head, jump));
    env.parent.frame_count = jump - 24;
    wait_frame(jump + 32);
    void'(check(bench.hub.count >= jump + 32 && bench.hub.loads >= 2, "model reloaded by the time message"));
  endtask

  // ===========================================================================
  // Frame-phase move to an earlier capture
  // ===========================================================================

  // The parent moves its launch by one word less T/10, so the upstream lane
  // relocks at the other word parity. The lane's CHECK step lasts LOCK_GOOD
  // frames, so the count at which it starts, read from the pins, places the
  // move to within the polling time. With place set, the commands go around
  // the count that the measured move gives.
  task relock(bit earlier, bit place, output bit ok);
    int     path;
    int     state;
    real    phase_ps;
    bit     valid;
    longint waited;
    longint check_count;
    env.parent.time_messages = 0;
    bench.hold_upstream      = 1;
    watch.move_earlier       = earlier;
    env.parent.set_phase(earlier ? env.parent.phase - MOVE_PS : env.parent.phase + MOVE_PS);
    env.wait_cycles(200);

    // Start of CHECK
    state  = -1;
    waited = 0;
    while (state != LANE_CHECK_STATE && state != LANE_UP_STATE && waited < 60000) begin
      env.read_lane(env.up_lane, path, state, phase_ps, valid);
      env.wait_cycles(2);
      waited += 2;
    end
    check_count = watch.last_count;
    if (earlier && !place) check_start = check_count;
    if (earlier && place) begin
      for (int n = 0; n < COMMANDS; n++) insert(check_count + step_after_check - COMMANDS / 2 + n, 0);
      note($sformatf("%s: inserts from frame %0h to %0h, first fire frame %0h", name, check_count,
                     watch.last_count, fire[0]));
      void'(check(watch.last_count < fire[0], "every command inserted before its fire frame"));
    end

    bench.wait_upstream_up(60000, ok);
    bench.hold_upstream      = 0;
    env.parent.time_messages = 1;
    bench.pin_time.clear();
    void'(check(ok, $sformatf("upstream lane up after the move %s", earlier ? "earlier" : "later")));
    env.wait_cycles(400);
  endtask

  // The first earlier move measures the frames from the start of CHECK to
  // the stepped-over count. The commands of the second are placed around it.
  task move();
    bit ok;
    int stepped;
    bench.sb.check_time  = 0;
    watch.follow_pins    = 1;
    write_reg(TOP_LINK_CTRL, {16'h0, 8'd4, 8'(LOCK_GOOD)});
    env.wait_cycles(8);

    relock(0, 0, ok);
    if (!ok) return;
    stepped = watch.stepped.size();
    relock(1, 0, ok);
    if (!ok) return;
    if (!check(watch.stepped.size() == stepped + 1, "one stepped-over count at the measured move")) return;
    step_after_check = watch.stepped[$] - check_start;
    note($sformatf("%s: stepped-over count %0d frames after CHECK began", name, step_after_check));
    relock(0, 0, ok);
    if (!ok) return;

    stepped = watch.stepped.size();
    relock(1, 1, ok);
    if (!ok) return;
    if (!check(watch.stepped.size() == stepped + 1, "one stepped-over count at the move")) return;
    note($sformatf("%s: commands for frames %0h to %0h, count %0h stepped over", name, fire[0], fire[$],
                   watch.stepped[$]));
    void'(check(watch.stepped[$] > fire[0] && watch.stepped[$] <= fire[$], "move within the commands"));
    while (watch.last_count < fire[$] + 32) env.wait_cycles(2);
  endtask

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Every command once at every enabled port of its mask, in queue order,
  // never before its fire frame, and late exactly when its frame passed it
  task check_commands(int lates_expected);
    int          seen_lates;
    longint      count;
    logic [31:0] fired;
    logic [31:0] lates;
    logic [31:0] rejects;
    int          want[$];
    bit          port_ok;
    int          port_errors;
    int          first_port[];
    longint      frame_of[];
    first_port  = new[fire.size()];
    frame_of    = new[fire.size()];
    foreach (first_port[n]) first_port[n] = -1;
    port_errors = 0;
    for (int p = 0; p < env.num_ports; p++) begin
      want.delete();
      foreach (fire[n]) if ((mask[n] & bench.hub.effective_mask(p)) != '0) want.push_back(n);
      port_ok = watch.seen_code[p].size() == want.size();
      foreach (want[i]) if (port_ok && watch.seen_code[p][i] != want[i]) port_ok = 0;
      if (!port_ok) begin
        port_errors++;
        $display("ERROR %s: port %0d carried commands %p, expected %p", name, p, watch.seen_code[p], want);
      end
      foreach (watch.seen_code[p][i]) begin
        if (first_port[watch.seen_code[p][i]] >= 0) continue;
        first_port[watch.seen_code[p][i]] = p;
        frame_of[watch.seen_code[p][i]] = watch.count_at.exists(watch.seen_cycle[p][i]) ?
                                          watch.count_at[watch.seen_cycle[p][i]] : -1;
      end
    end
    void'(check(port_errors == 0, $sformatf("%0d commands each once at every port of its mask, in order: %0d ports wrong",
                                            fire.size(), port_errors)));

    seen_lates = 0;
    foreach (fire[n]) begin
      count = frame_of[n];
      if (first_port[n] < 0) continue;
      void'(check(count >= fire[n], $sformatf("command for frame %0h left in frame %0h", fire[n], count)));
      if (count > fire[n]) seen_lates++;
    end
    void'(check(seen_lates == lates_expected, $sformatf("%0d commands left late at the pins, %0d by the rule",
                                                        seen_lates, lates_expected)));

    read_reg(TOP_TQ_FIRED, fired);
    read_reg(TOP_TQ_LATES, lates);
    read_reg(TOP_TQ_REJECTS, rejects);
    void'(check(fired[15:0] - fired_before[15:0] == 16'(fire.size()),
                $sformatf("TQ_FIRED stepped by %0d, %0d commands", fired[15:0] - fired_before[15:0], fire.size())));
    void'(check(lates[15:0] - lates_before[15:0] == 16'(lates_expected),
                $sformatf("TQ_LATES stepped by %0d, expected %0d", lates[15:0] - lates_before[15:0],
                          lates_expected)));
    void'(check(rejects == rejects_before, $sformatf("TQ_REJECTS %0d, %0d before", rejects, rejects_before)));
  endtask

  virtual task run();
    bit ok;
    int lates_expected;
    bring_up(ok);
    if (!ok) return;
    bench.check_endpoint_time = 0;
    watch = new(bench, env.num_ports, phase_move ? 8'hA0 : 8'h80, COMMANDS);
    monitor.add(watch);
    read_reg(TOP_TQ_FIRED, fired_before);
    read_reg(TOP_TQ_LATES, lates_before);
    read_reg(TOP_TQ_REJECTS, rejects_before);

    if (phase_move) begin
      bench.expect_commands = 0;
      bench.sb.skip_first   = 8'hA0;
      bench.sb.skip_count   = COMMANDS;
      move();
      lates_expected = 0;
      if (watch.stepped.size() > 0) foreach (fire[n]) if (fire[n] >= watch.stepped[$]) lates_expected++;
    end else begin
      reload();
      lates_expected = fire.size();
    end

    env.wait_cycles(200);
    check_commands(lates_expected);
    if (!phase_move) begin
      void'(check(bench.hub.timed_fired == fire.size() && bench.hub.timed_late == lates_expected,
                  $sformatf("model fired %0d, %0d late", bench.hub.timed_fired, bench.hub.timed_late)));
    end
    finish_checks();
  endtask

endclass
