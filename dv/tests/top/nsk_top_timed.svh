// =============================================================================
// nsk_top_timed.svh : timed commands, relocks while pending, reload past head
// =============================================================================

class nsk_top_timed extends nsk_top_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_timed");
  endfunction

  // Commands on their exact frames, for random domains
  task exact_frames();
    bit     accepted;
    longint fire;
    fire = bench.hub.count + 60;
    for (int n = 0; n < 8; n++) begin
      fire += longint'($urandom_range(6, 1));
      timed_insert(fire, 8'(8'h40 + n), random_mask(), accepted);
      void'(check(accepted, $sformatf("timed insert %0d accepted by the model", n)));
    end

    // Equal and past fire frames are rejected
    timed_insert(fire, 8'h50, 8'h01, accepted);
    void'(check(!accepted, "equal fire frame rejected by the model"));
    wait_frame(fire + 4);
  endtask

  // A downstream port and the upstream lane relock before the fire frame
  task relock_pending();
    bit     ok;
    bit     accepted;
    longint fire;
    fire = bench.hub.count + 400;
    timed_insert(fire, 8'h60, 8'h01, accepted);
    void'(check(accepted, "timed insert before relocks"));
    env.relock(0, 30);

    // No time message while the upstream lane locks, so that the model and
    // the hub see the same messages
    env.parent.time_messages = 0;
    bench.hold_upstream      = 1;
    env.relock(env.up_lane, 30);
    env.wait_locked(env.up_lane);
    bench.wait_upstream_up(60000, ok);
    void'(check(ok, "upstream lane up after its relock"));
    bench.hold_upstream      = 0;
    env.parent.time_messages = 1;
    bench.read_paths();
    wait_frame(fire + 4);
    void'(check(bench.hub.count >= fire + 4, "frame counter ran on across the relock"));
  endtask

  // A sync reloads the counter past the head's fire frame
  task reload_past_head();
    bit          accepted;
    longint      fire;
    longint      jump;
    logic [31:0] irq_status;
    int          lates;
    fire  = bench.hub.count + 600;
    lates = bench.hub.timed_late;
    timed_insert(fire, 8'h70, 8'h02, accepted);
    void'(check(accepted, "timed insert before the reload"));

    jump = (((bench.hub.count + 8192) >> TIME_LOW_BITS) + 1) << TIME_LOW_BITS;
    write_reg(TOP_TIME_CTRL, 32'h3);
    bench.hub.arm_sync();
    env.parent.frame_count = jump - 24;
    wait_frame(jump + 4);
    void'(check(bench.hub.count >= jump, "model reloaded from the time message"));
    void'(check(bench.hub.timed_fire.size() == 0 && bench.hub.timed_late == lates + 1,
                "passed head left late in the model"));
    read_irq(irq_status);
    void'(check(irq_status[TOP_IRQ_TQ_LATE], "TQ_LATE interrupt after the reload"));

    // The queue still works
    fire = bench.hub.count + 60;
    timed_insert(fire, 8'h71, 8'h04, accepted);
    wait_frame(fire + 4);
  endtask

  virtual task run();
    bit          ok;
    logic [31:0] fired;
    logic [31:0] lates;
    logic [31:0] rejects;
    bring_up(ok);
    if (!ok) return;
    bench.check_endpoint_time = 0;
    exact_frames();
    relock_pending();
    reload_past_head();

    // Up to the next time message, so that the messages are compared too
    wait_frame((((bench.hub.count >> TIME_LOW_BITS) + 1) << TIME_LOW_BITS) + 4);
    finish_checks();
    void'(check(bench.sb.times_checked > 0, "time messages reached the pins"));

    read_reg(TOP_TQ_FIRED, fired);
    read_reg(TOP_TQ_LATES, lates);
    read_reg(TOP_TQ_REJECTS, rejects);
    void'(check(int'(fired[15:0]) == bench.hub.timed_fired,
                $sformatf("TQ_FIRED %0d, model %0d", fired[15:0], bench.hub.timed_fired)));
    void'(check(int'(lates[15:0]) == bench.hub.timed_late,
                $sformatf("TQ_LATES %0d, model %0d", lates[15:0], bench.hub.timed_late)));
    void'(check(int'(rejects[15:0]) == bench.hub.timed_rejected,
                $sformatf("TQ_REJECTS %0d, model %0d", rejects[15:0], bench.hub.timed_rejected)));
  endtask

endclass
