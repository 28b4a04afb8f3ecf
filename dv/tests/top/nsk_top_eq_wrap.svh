// =============================================================================
// nsk_top_eq_wrap.svh : series across the fine-code wrap, carries and their waits
// =============================================================================

class nsk_top_eq_wrap extends nsk_top_eq_series;

  localparam int WRAP_PORT = 1;

  function new(nsk_tb_env environment);
    super.new(environment, "top_eq_wrap");
  endfunction

  // Upstream commands for one domain in the frames from first on, count of
  // them, queued in position 0 of the parent
  task commands_in_frames(longint first, int count, int domain);
    while (env.parent.frame_count < first - 40) env.wait_cycles(2);
    if (!check(env.parent.frame_count < first - 1 && env.parent.fc_queue.size() == 0,
               $sformatf("parent reached before frame %0h with its queue empty", first)))
      return;
    repeat (int'(first - 1 - env.parent.frame_count)) env.parent.fc_queue.push_back(none());
    repeat (count) env.parent.fc_queue.push_back(cmd(8'h60, 8'(1 << domain)));
  endtask

  // The frame of the next step of the port, which must carry downward
  function longint carry_frame(int port);
    void'(check(bench.hub.series_on[port] && bench.hub.eq[port].fine < 3,
                $sformatf("port %0d series at fine code %0d before its downward carry", port, bench.hub.eq[port].fine)));
    return bench.hub.series_next[port];
  endfunction

  task move(int port, nsk_ref_pkg::ref_eq_t target, string what);
    longint at_frame;
    at_frame = bench.hub.count + 100;
    eq_request(port, at_frame, target.depth, target.parity, target.fine);
    follow_series(64'(1) << port, what);
    void'(check(bench.hub.eq[port] == target && !bench.hub.eq_stopped[port],
                $sformatf("%s: model ended at depth %0d parity %0d fine %0d", what, bench.hub.eq[port].depth,
                          bench.hub.eq[port].parity, bench.hub.eq[port].fine)));
  endtask

  // The next step of the port waits for an empty frame: commands for its
  // domain in that frame and the given number after it. The random commands
  // stay away from the domain and stay paused until resume_commands, because
  // a queued raw frame would push the commands later. The task returns once
  // the commands are queued, so that the wait can be read while it lasts.
  task carry_under_commands(nsk_ref_pkg::ref_eq_t target, int frames, int domain, output longint frame);
    longint at_frame;
    at_frame = bench.hub.count + 100;
    eq_request(WRAP_PORT, at_frame, target.depth, target.parity, target.fine);
    wait_frame(at_frame + 24);
    frame = carry_frame(WRAP_PORT);
    commands_paused = 1;
    while (env.parent.raw_queue.size() > 0) env.wait_cycles(2);
    commands_in_frames(frame, frames, domain);
  endtask

  task resume_commands();
    while (env.parent.fc_queue.size() > 0) env.wait_cycles(2);
    commands_paused = 0;
  endtask

  virtual task run();
    bit          ok;
    int          domain;
    longint      frame;
    logic [31:0] steps;
    logic [31:0] setting;
    nsk_ref_pkg::ref_eq_t waiting;
    series_bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;
    domain = WRAP_PORT % env.num_domains;
    eq_step(3, 128);
    start_traffic(env.all_ports());
    quiet_domains = 8'(1 << domain);

    // Depth up by one frame at A, then a downward carry out of depth at once
    move(WRAP_PORT, '{depth: 0, parity: 1, fine: 249}, "downward carry out of depth");
    move(WRAP_PORT, '{depth: 1, parity: 0, fine: 5}, "upward carry into depth");
    void'(check(bench.hub.carries_down == 1 && bench.hub.carries_up == 1 &&
                bench.hub.lost_frames[WRAP_PORT].size() == 1,
                $sformatf("%0d downward and %0d upward carries, %0d frames lost", bench.hub.carries_down,
                          bench.hub.carries_up, bench.hub.lost_frames[WRAP_PORT].size())));

    // Commands for the port's domain in the carry's frame and the next 10
    // postpone it by 11 frames
    carry_under_commands('{depth: 0, parity: 1, fine: 249}, 11, domain, frame);
    // The setting before the carry holds for the whole wait. A full
    // check_port_eq here could straddle the model's step, which the model
    // counts at assembly and the lane only once its code takes effect.
    wait_frame(frame + 5);
    waiting = bench.hub.eq[WRAP_PORT];
    read_reg(port_addr(WRAP_PORT, TOP_PORT_EQ), setting);
    read_reg(port_addr(WRAP_PORT, TOP_PORT_EQ_STEPS), steps);
    void'(check(steps[TOP_STEPS_WAIT] && bench.hub.carry_wait_from[WRAP_PORT] == frame,
                $sformatf("CARRY_WAIT during the commands: PORT_EQ_STEPS %08h", steps)));
    void'(check(setting[5:0] == 6'(waiting.depth) && setting[8] == 1'(waiting.parity) &&
                setting[23:16] == 8'(waiting.fine),
                $sformatf("carry waiting: PORT_EQ %08h, model depth %0d parity %0d fine %0d", setting,
                          waiting.depth, waiting.parity, waiting.fine)));
    resume_commands();
    wait_frame(frame + 14);
    void'(check(bench.hub.carries_down == 2 && bench.hub.lost_frames[WRAP_PORT][$] == frame + 11,
                $sformatf("downward carry taken in frame %0h, 11 after %0h", bench.hub.lost_frames[WRAP_PORT][$],
                          frame)));
    follow_series(64'(1) << WRAP_PORT, "series after a postponed carry");
    move(WRAP_PORT, '{depth: 1, parity: 0, fine: 5}, "upward carry into depth again");

    // Commands in the carry's frame and the 63 after it: the step is
    // postponed by the full 64 frames and taken in the last of them
    carry_under_commands('{depth: 0, parity: 1, fine: 249}, 64, domain, frame);
    resume_commands();
    wait_frame(frame + 70);
    void'(check(!bench.hub.eq_stopped[WRAP_PORT] && bench.hub.lost_frames[WRAP_PORT][$] == frame + 64,
                $sformatf("downward carry taken in frame %0h, 64 after %0h", bench.hub.lost_frames[WRAP_PORT][$],
                          frame)));
    check_port_eq(WRAP_PORT, "carry taken after 64 frames");
    follow_series(64'(1) << WRAP_PORT, "series after a carry postponed 64 frames");
    move(WRAP_PORT, '{depth: 1, parity: 0, fine: 5}, "upward carry into depth, third time");

    // Commands in 65 frames in a row, the last of them the final chance
    write_reg(TOP_IRQ_STATUS, 32'(1) << TOP_IRQ_EQ_CANCEL);
    carry_under_commands('{depth: 0, parity: 1, fine: 249}, 65, domain, frame);
    resume_commands();
    wait_frame(frame + 70);
    void'(check(bench.hub.eq_stopped[WRAP_PORT] && !bench.hub.series_on[WRAP_PORT],
                "model stopped the series after 65 frames with commands"));
    check_port_eq(WRAP_PORT, "series stopped at the end of its carry wait");
    check_irq_bit(TOP_IRQ_EQ_CANCEL, 1, "EQ_CANCEL after the carry wait ran out");
    move(WRAP_PORT, '{depth: 1, parity: 0, fine: 5}, "back to depth 1 after the stop");

    // Commands in 64 frames in a row stop the series at its carry
    write_reg(TOP_IRQ_STATUS, 32'(1) << TOP_IRQ_EQ_CANCEL);
    carry_under_commands('{depth: 0, parity: 1, fine: 249}, 70, domain, frame);
    resume_commands();
    wait_frame(frame + 70);
    void'(check(bench.hub.eq_stopped[WRAP_PORT] && !bench.hub.series_on[WRAP_PORT],
                "model stopped the series after 64 frames with commands"));
    check_port_eq(WRAP_PORT, "series stopped at its carry");
    check_irq_bit(TOP_IRQ_EQ_CANCEL, 1, "EQ_CANCEL after the stopped carry");

    // Depth down by one frame at A, then up to the wrap and across it into
    // parity and back
    move(WRAP_PORT, '{depth: 0, parity: 0, fine: 249}, "up to the wrap");
    move(WRAP_PORT, '{depth: 0, parity: 1, fine: 5}, "upward carry into parity");
    move(WRAP_PORT, '{depth: 0, parity: 0, fine: 250}, "downward carry out of parity");
    void'(check(bench.hub.carries_up == 4 && bench.hub.carries_down == 4 &&
                bench.hub.lost_frames[WRAP_PORT].size() == 4,
                $sformatf("%0d upward and %0d downward carries, %0d frames lost in all", bench.hub.carries_up,
                          bench.hub.carries_down, bench.hub.lost_frames[WRAP_PORT].size())));

    stop_traffic();
    void'(check(bench.sb.upstream_checked > 0,
                $sformatf("%0d upstream frames checked for almost-full and error", bench.sb.upstream_checked)));
    finish_series();
  endtask

endclass
