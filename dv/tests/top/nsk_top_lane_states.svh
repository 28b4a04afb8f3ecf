// =============================================================================
// nsk_top_lane_states.svh : lock losses and errors in every lock step
// =============================================================================

class nsk_top_lane_states extends nsk_top_base;

  localparam logic [11:0] LINK_CTRL     = 12'h010;
  localparam int          PORT_CMD      = 'h08;
  localparam int          PORT_RELOCKS  = 'h28;
  localparam int          PORT_LOSTS    = 'h2C;
  localparam int          STATE_ALIGN   = 1;
  localparam int          STATE_PHASE   = 2;
  localparam int          LOCK_TIMEOUT  = 60000;
  localparam int          SLOW_LOCK     = 255;
  localparam int          LONG_BAD_RUN  = 64;
  localparam int          LOSS_BAD      = 4;
  localparam int          LOSS_TIMEOUT  = 4000;
  localparam int          INTO_CHECK    = 300;
  localparam int          STATUS_SLACK  = 8;

  int port;

  function new(nsk_tb_env environment);
    super.new(environment, "top_lane_states");
  endfunction

  task lane_state(output int state);
    logic [31:0] status;
    bit          ok;
    env.apb.read(lane_reg(port, env.num_ports, PORT_STATUS), status, ok);
    state = ok ? int'(status[2:0]) : -1;
  endtask

  task wait_state(int wanted, string what, output bit ok);
    int     state;
    longint start;
    start = core_cycle;
    ok    = 0;
    while (!ok && core_cycle - start < LOCK_TIMEOUT) begin
      lane_state(state);
      ok = state == wanted;
    end
    void'(check(ok, $sformatf("port %0d reached state %0d %s", port, wanted, what)));
  endtask

  task lock_loss(int down_cycles);
    serdes[port].drop_lock();
    env.wait_cycles(down_cycles);
    serdes[port].restore_lock();
  endtask

  // Polls the lane until it is UP, or until it is seen in ALIGN or PHASE
  // when stop_on_realign is set
  task watch(bit stop_on_realign, output bit realigned, output longint up_at);
    int     state;
    longint start;
    start     = core_cycle;
    realigned = 0;
    up_at     = -1;
    while (core_cycle - start < LOCK_TIMEOUT) begin
      lane_state(state);
      if (state == STATE_ALIGN || state == STATE_PHASE) realigned = 1;
      if (state == LANE_UP_STATE) begin
        up_at = core_cycle;
        break;
      end
      if (realigned && stop_on_realign) break;
    end
  endtask

  // Outcome of the recorded words in CHECK (interface Section 5.1). Frames
  // are taken at the clean stream's word 0 parity. A word 0 without the
  // header counts neither way, a frame that fails counts towards LOSS_BAD,
  // and a failed frame whose word 1 shows the header passes over the next
  // word 0 and moves the choice to the word after it.
  function void predict_run(output bit to_align, output bit known, output int bad_frames,
                            output int header_hits);
    logic [39:0] clean[$];
    logic [39:0] data[$];
    int          first;
    int          last_flip;
    int          index;
    int          run;
    clean       = rx_fiber[port].sent_clean;
    data        = rx_fiber[port].sent_data;
    to_align    = 0;
    known       = 0;
    bad_frames  = 0;
    header_hits = 0;

    // Word 0 of the clean stream, three frames in a row
    first = -1;
    for (int i = 0; i + 5 < clean.size() && first < 0; i++)
      if (frame_ok({clean[i], clean[i+1]}) && frame_ok({clean[i+2], clean[i+3]}) &&
          frame_ok({clean[i+4], clean[i+5]}))
        first = i;
    last_flip = -1;
    foreach (data[i]) if (data[i] != clean[i]) last_flip = i;
    if (first < 0 || last_flip < 0) return;

    // Frames at the chosen parity until a good frame after the last flip
    index = first;
    run   = 0;
    while (index + 1 < data.size()) begin
      if (data[index][39:36] != TB_HEADER) begin
        if (index <= last_flip) header_hits++;
        index += 2;
      end else if (frame_ok({data[index], data[index+1]})) begin
        run = 0;
        if (index > last_flip) begin
          known = 1;
          return;
        end
        index += 2;
      end else begin
        run++;
        bad_frames++;
        if (run >= LOSS_BAD) begin
          to_align = 1;
          known    = 1;
          return;
        end
        index += data[index+1][39:36] == TB_HEADER ? 3 : 2;
      end
    end
  endfunction

  // A run of bad words in CHECK, with the outcome predicted from the flips
  // made: back to ALIGN at LOSS_BAD failed frames, otherwise UP once
  // LOCK_GOOD good frames follow the last error
  task bad_run_in_check(int frames, string what);
    bit     realigned;
    bit     to_align;
    bit     known;
    int     bad_frames;
    int     header_hits;
    string  outcome;
    longint up_at;
    longint start;
    rx_fiber[port].sent_clean.delete();
    rx_fiber[port].sent_data.delete();
    rx_fiber[port].recording = 1;
    env.wait_cycles(8);
    start = core_cycle;
    rx_fiber[port].inject(2 * frames);
    watch(1, realigned, up_at);
    rx_fiber[port].recording = 0;
    predict_run(to_align, known, bad_frames, header_hits);
    outcome = !known ? "nothing" : to_align ? "ALIGN" : "UP";
    note($sformatf("port %0d, %s in CHECK: %0d failed frames, %0d word 0 headers hit, predicted %s", port, what,
                   bad_frames, header_hits, outcome));
    if (!check(known, $sformatf("port %0d: outcome of %s predicted from the recorded words", port, what))) begin
      if (up_at >= 0) lock_loss(30);
      return;
    end
    if (to_align)
      void'(check(realigned, $sformatf("port %0d back to ALIGN after %s in CHECK (LOSS_BAD %0d), read UP %0d cycles later",
                                       port, what, LOSS_BAD, up_at < 0 ? -1 : up_at - start)));
    else
      void'(check(!realigned && up_at >= start + 2 * (frames + SLOW_LOCK) - STATUS_SLACK,
                  $sformatf("port %0d stayed in CHECK after %s and was read UP %0d cycles after the first error, %0d good frames needed",
                            port, what, up_at < 0 ? -1 : up_at - start, SLOW_LOCK)));

    // Back to CHECK for the next step
    if (up_at >= 0) lock_loss(30);
  endtask

  task lane_counter(int offset, output int value);
    logic [31:0] data;
    read_reg(port_addr(port, offset), data);
    value = int'(data[7:0]);
  endtask

  virtual task run();
    bit     ok;
    int     relocks;
    int     losts;
    int     losts_after;
    int     state;
    longint start;
    bit     realigned;
    longint up_at;
    bring_up(ok);
    if (!ok) return;
    bench.expect_commands = 0;
    port = 2;
    write_reg(port_addr(port, PORT_RELOCKS), 32'h0);
    write_reg(port_addr(port, PORT_LOSTS), 32'h0);

    // Lock loss while the phase is measured
    env.relock(port, 30);
    wait_state(STATE_PHASE, "after a lock loss", ok);
    if (!ok) return;
    lock_loss(30);

    // CHECK held for 255 frames, long enough to act in it
    write_reg(LINK_CTRL, {16'h0, 8'h04, 8'(SLOW_LOCK)});

    // Lock loss during CHECK
    wait_state(LANE_CHECK_STATE, "after a lock loss in PHASE", ok);
    if (!ok) return;
    lock_loss(30);

    // One bad frame well into CHECK restarts the count and stays in CHECK
    wait_state(LANE_CHECK_STATE, "after a lock loss in CHECK", ok);
    if (!ok) return;
    env.wait_cycles(INTO_CHECK);
    start = core_cycle;
    rx_fiber[port].inject(2);
    watch(0, realigned, up_at);
    void'(check(!realigned, $sformatf("port %0d stayed in CHECK after one bad frame", port)));
    void'(check(up_at >= start + 2 * SLOW_LOCK - STATUS_SLACK,
                $sformatf("port %0d UP %0d cycles after one bad frame in CHECK, %0d good frames needed", port,
                          up_at < 0 ? -1 : up_at - start, SLOW_LOCK)));
    lock_loss(30);

    // Bad frames during CHECK
    wait_state(LANE_CHECK_STATE, "after a lock loss in UP", ok);
    if (!ok) return;
    // The check on six bad frames runs with +check_runs (top_lane_check_runs)
    if ($test$plusargs("check_runs")) begin
      bad_run_in_check(6, "six bad frames");
    end else begin
      rx_fiber[port].inject(2 * 6);
    end
    env.wait_cycles(40);

    // A long run of bad frames during CHECK
    wait_state(LANE_CHECK_STATE, "after six bad frames in CHECK", ok);
    if (!ok) return;
    bad_run_in_check(LONG_BAD_RUN, $sformatf("%0d bad frames", LONG_BAD_RUN));
    env.wait_cycles(2 * 2 * LONG_BAD_RUN + 40);

    // Capture reselect during CHECK
    wait_state(LANE_CHECK_STATE, "after bad frames in CHECK", ok);
    if (!ok) return;
    write_reg(port_addr(port, PORT_CMD), 32'h1);
    env.wait_cycles(40);

    write_reg(LINK_CTRL, 32'h0000_0408);
    wait_state(LANE_UP_STATE, "at the end", ok);
    if (!ok) return;
    bench.read_paths();

    // LOSS_BAD bad frames in a row while UP
    lane_counter(PORT_LOSTS, losts);
    rx_fiber[port].inject(2 * 2 * LOSS_BAD);
    start = core_cycle;
    do lane_state(state); while (state == LANE_UP_STATE && core_cycle - start < LOSS_TIMEOUT);
    void'(check(state != LANE_UP_STATE, $sformatf("port %0d left UP after %0d bad frames", port, 2 * LOSS_BAD)));
    wait_state(LANE_UP_STATE, "after bad frames while up", ok);
    if (!ok) return;
    lane_counter(PORT_LOSTS, losts_after);
    void'(check(losts_after == losts + 1, $sformatf("port %0d PORT_LOSTS %0d after the bad frames, %0d before",
                                                    port, losts_after, losts)));

    lane_counter(PORT_RELOCKS, relocks);
    lane_counter(PORT_LOSTS, losts);
    void'(check(relocks >= 1 && losts >= 1, $sformatf("port %0d PORT_RELOCKS %0d and PORT_LOSTS %0d", port,
                                                       relocks, losts)));
    finish_checks();
  endtask

endclass
