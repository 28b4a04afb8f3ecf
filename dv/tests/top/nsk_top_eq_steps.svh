// =============================================================================
// nsk_top_eq_steps.svh : series of steps up and down, replaced and stopped
// =============================================================================

class nsk_top_eq_steps extends nsk_top_eq_series;

  function new(nsk_tb_env environment);
    super.new(environment, "top_eq_steps");
  endfunction

  // One group of ports moved together by the listed codes, then back
  task group(int size, int spacing, int ports[], int codes[], string what);
    logic [63:0] mask;
    longint      at_frame;
    int          refused;
    mask = '0;
    eq_step(size, spacing);
    for (int direction = 0; direction < 2; direction++) begin
      at_frame = group_frame(ports.size());
      refused  = bench.hub.eq_refused;
      foreach (ports[i]) begin
        mask[ports[i]] = 1'b1;
        eq_move(ports[i], at_frame, bench.hub.eq[ports[i]], direction == 0 ? codes[i] : -codes[i]);
      end
      void'(check(bench.hub.eq_refused == refused, $sformatf("%s: model accepted every request", what)));
      follow_series(mask, $sformatf("%s %s", what, direction == 0 ? "up" : "down"));
      check_irq_bit(TOP_IRQ_EQ_DONE, 1, $sformatf("EQ_DONE after %s", what));
      check_irq_bit(TOP_IRQ_EQ_CANCEL, 0, $sformatf("no EQ_CANCEL after %s", what));
    end
  endtask

  // EQ_DONE must stay low until the last step of a single series
  task single(int port, int codes, string what);
    logic [31:0] status;
    longint      at_frame;
    write_reg(TOP_IRQ_STATUS, 32'(1) << TOP_IRQ_EQ_DONE);
    at_frame = bench.hub.count + 100;
    eq_move(port, at_frame, bench.hub.eq[port], codes);
    while (bench.hub.eq_pending[port].valid || bench.hub.series_left[port] > 1) begin
      wait_frame(bench.hub.series_on[port] ? bench.hub.series_next[port] + 24 : at_frame + 24);
      check_port_eq(port, what);
      read_irq(status);
      void'(check(!status[TOP_IRQ_EQ_DONE] || !bench.hub.series_on[port],
                  $sformatf("%s: EQ_DONE low with %0d steps left", what, bench.hub.series_left[port])));
    end
    follow_series(64'(1) << port, what);
    check_irq_bit(TOP_IRQ_EQ_DONE, 1, $sformatf("EQ_DONE at the last step of %s", what));
  endtask

  virtual task run();
    bit          ok;
    logic [31:0] value;
    longint      at_frame;
    int          ports[];
    int          codes[];
    int          range_port;
    nsk_ref_pkg::ref_eq_t start_setting;
    series_bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;
    start_traffic(env.all_ports());

    // Limits of EQ_STEP
    write_reg(TOP_EQ_STEP, {16'd5, 14'b0, 2'd0});
    read_reg(TOP_EQ_STEP, value);
    void'(check(value == {16'd128, 14'b0, 2'd1}, $sformatf("EQ_STEP written SIZE 0, SPACING 5 reads %08h", value)));
    bench.hub.set_eq_step(0, 5);

    // SIZE 3 at SPACING 128: 1, 3, 128 and 255 codes. With +steps_short=1
    // (large build) the 255-code move is left out.
    ports = '{0, 1, 2, 3};
    codes = '{1, 3, 128, 255};
    if (plusarg_int("steps_short", 0) != 0) codes[3] = 128;
    group(3, 128, ports, codes, "SIZE 3");

    // SIZE 1 and 2 at SPACING 128
    ports = '{4, 5, 6};
    codes = '{1, 3, 20};
    group(1, 128, ports, codes, "SIZE 1");
    ports = '{7, 8};
    codes = '{3, 40};
    group(2, 128, ports, codes, "SIZE 2");

    // Walks of 256 codes either way tie, and the later arrival is taken:
    // depth D' for +256, depth D' - 1 and a walk of +256 for -256. The
    // depth decreases need their drop windows free of commands.
    eq_step(3, 128);
    quiet_domains = 8'((1 << (4 % env.num_domains)) | (1 << (5 % env.num_domains)));
    at_frame = group_frame(2);
    eq_request(4, at_frame, 1, 0, 0);
    eq_request(5, at_frame, 1, 1, 0);
    follow_series(64'h30, "depth 1 and a tie from 0");
    void'(check(bench.hub.depth_at_a[5] == 1 && bench.hub.series_walk[5] == 256,
                $sformatf("tie of +256 walks %0d codes from depth %0d", bench.hub.series_walk[5],
                          bench.hub.depth_at_a[5])));
    at_frame = group_frame(2);
    eq_request(4, at_frame, 1, 1, 0);
    eq_request(5, at_frame, 1, 0, 0);
    follow_series(64'h30, "ties of +256 and -256");
    void'(check(bench.hub.depth_at_a[5] == 0 && bench.hub.series_walk[5] == 256 && bench.hub.eq[5] == '{1, 0, 0},
                $sformatf("tie of -256 walks %0d codes from depth %0d", bench.hub.series_walk[5],
                          bench.hub.depth_at_a[5])));
    at_frame = group_frame(2);
    eq_request(4, at_frame, 0, 0, 0);
    eq_request(5, at_frame, 0, 0, 0);
    follow_series(64'h30, "back to 0 after the ties");
    quiet_domains = '0;

    // A walk that would take the predicted offset above 576 is refused with
    // RANGE, and the next request clears it
    range_port = -1;
    for (int p = env.num_ports - 1; p >= 0 && range_port < 0; p--)
      if (p != 9 && p != 10 % env.num_ports && bench.hub.capture_offset[p] >= 72 &&
          bench.hub.capture_offset[p] <= 300)
        range_port = p;
    if (check(range_port >= 0, "a port placed between offsets 72 and 300 for the RANGE check")) begin
      at_frame = bench.hub.count + 100;
      eq_request(range_port, at_frame, 0, 1, 255);
      follow_series(64'(1) << range_port, "511 codes by a walk of -1");
      write_reg(TOP_IRQ_STATUS, 32'(1) << TOP_IRQ_EQ_CANCEL);
      eq_request(range_port, bench.hub.count + 100, 0, 0, 0);
      void'(check(bench.hub.eq_range[range_port], $sformatf("model refuses a walk of -511 from offset %0d",
                                                            bench.hub.capture_offset[range_port])));
      env.wait_cycles(20);
      check_port_eq(range_port, "RANGE refusal");
      check_irq_bit(TOP_IRQ_EQ_CANCEL, 1, "EQ_CANCEL for a refused walk");
      at_frame = bench.hub.count + 100;
      eq_request(range_port, at_frame, 0, 1, 250);
      follow_series(64'(1) << range_port, "a walk of -5 after the refusal");
    end

    // SPACING 1024 with EQ_DONE at the last step only
    eq_step(2, 1024);
    single(9, 3, "SIZE 2 SPACING 1024 up");
    single(9, -3, "SIZE 2 SPACING 1024 down");
    eq_step(1, 1024);
    single(10 % env.num_ports, 1, "SIZE 1 SPACING 1024 up");

    // A new request halfway through a series replaces its remaining steps
    eq_step(3, 128);
    at_frame = bench.hub.count + 100;
    eq_move(2, at_frame, bench.hub.eq[2], 90);
    wait_frame(at_frame + 10 * 128 + 64);
    start_setting = bench.hub.eq[2];
    eq_move(2, bench.hub.count + 100, start_setting, -20);
    follow_series(64'h4, "replaced series");
    void'(check(bench.hub.eq[2] == moved(start_setting, -20), "replaced series ended at the new setting"));
    check_irq_bit(TOP_IRQ_EQ_CANCEL, 0, "no EQ_CANCEL for a replaced series");

    // A refused request halfway through leaves the series running
    at_frame = bench.hub.count + 100;
    eq_move(3, at_frame, bench.hub.eq[3], 60);
    wait_frame(at_frame + 5 * 128 + 64);
    eq_request(3, bench.hub.count + 10, 0, 0, 0);
    check_irq_bit(TOP_IRQ_EQ_CANCEL, 1, "EQ_CANCEL for a request 10 frames ahead");
    follow_series(64'h8, "series under a refused request");
    void'(check(!bench.hub.eq_stopped[3], "series under a refused request was not stopped"));

    // A reload of the frame counter stops the series at the setting in force
    at_frame = bench.hub.count + 100;
    eq_move(1, at_frame, bench.hub.eq[1], 150);
    wait_frame(at_frame + 8 * 128 + 64);
    reload_counter();
    check_port_eq(1, "after the reload");
    void'(check(bench.hub.eq_stopped[1], "model stopped the series at the reload"));
    check_irq_bit(TOP_IRQ_EQ_CANCEL, 1, "EQ_CANCEL after the reload");

    stop_traffic();
    void'(check(bench.sb.upstream_checked > 0,
                $sformatf("%0d upstream frames checked for almost-full and error", bench.sb.upstream_checked)));
    finish_series();
  endtask

  // Sync to a count one message period ahead, as top_timed does. The
  // random commands are paused first, because a frame of the parent with
  // queued commands carries no time message and the sync would wait a
  // whole period for the next one.
  task reload_counter();
    longint jump;
    int     loads;
    commands_paused = 1;
    while (env.parent.cmds_queue.size() > 0 || env.parent.raw_queue.size() > 0) env.wait_cycles(2);
    jump  = (((bench.hub.count + 8192) >> TIME_LOW_BITS) + 1) << TIME_LOW_BITS;
    loads = bench.hub.loads;
    write_reg(TOP_TIME_CTRL, 32'h3);
    bench.hub.arm_sync();
    env.parent.frame_count = jump - 24;
    wait_frame(jump + 4);
    commands_paused = 0;
    void'(check(bench.hub.loads == loads + 1 && bench.hub.count - jump < 64,
                $sformatf("model reloaded from the time message of frame %0h, count %0h", jump, bench.hub.count)));
  endtask

endclass
