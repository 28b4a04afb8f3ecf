// =============================================================================
// nsk_top_fc_gaps.svh : held positions, position limit and far updates
// =============================================================================

class nsk_top_fc_gaps extends nsk_top_base;

  localparam logic [11:0] PORT_STATUS_OFFSET = 12'h00C;
  localparam int          EQ_PENDING_BIT     = 9;
  localparam int          CROWD_FRAMES       = 30;
  localparam int          FREE_FRAMES        = 20;
  localparam int          UPDATE_PORT        = 2;
  localparam int          PLAN_CYCLES        = 40;

  int round;

  function new(nsk_tb_env environment);
    super.new(environment, "top_fc_gaps");
    round = 0;
  endfunction

  // ===========================================================================
  // DOM_WAITS against the model
  // ===========================================================================

  task clear_waits();
    for (int d = 0; d < env.num_domains; d++) begin
      write_reg(domain_addr(d, TOP_DOM_WAITS), 32'h0);
      bench.hub.clear_waits(d);
    end
  endtask

  task check_waits(string title, output int total);
    logic [31:0] waits;
    total = 0;
    for (int d = 0; d < env.num_domains; d++) begin
      read_reg(domain_addr(d, TOP_DOM_WAITS), waits);
      void'(check(waits[15:0] == 16'(bench.hub.dom_waits[d]),
                  $sformatf("%s: DOM_WAITS of domain %0d reads %0d, model %0d commands over %0d frames", title, d,
                            waits[15:0], bench.hub.dom_waits[d], bench.hub.dom_wait_frames[d])));
      total += bench.hub.dom_waits[d];
    end
  endtask

  // ===========================================================================
  // Local commands behind taken positions
  // ===========================================================================

  // Upstream fills positions 0 and 1 for CROWD_FRAMES frames while a
  // throttle-off of domain 0 and a FIFO clear of domain 1 come up, so both
  // wait. The next FREE_FRAMES frames carry all-domain FIFO clear and
  // throttle-off, which no domain accepts, or nothing. A timed command of
  // domain 2 falls due inside the crowd.
  task crowd(string title, int limit, logic [7:0] crowd_mask, bit emptied, bit timed);
    logic [31:0] lates;
    longint      fire;
    int          late_start;
    int          taken_start;
    int          total;
    bit          accepted;

    set_pos_limit(limit);
    clear_waits();
    write_reg(TOP_TQ_LATES, 32'h0);
    late_start  = bench.hub.timed_late;
    taken_start = bench.hub.emptied_taken;
    env.endpoints[0].force_almost_full = 8'hFF;
    env.wait_cycles(60);

    if (timed) begin
      fire = bench.hub.count + 24;
      timed_insert(fire, 8'(8'hE0 + round), 8'h04, accepted);
      void'(check(accepted, $sformatf("%s: timed insert accepted by the model", title)));
    end
    for (int n = 0; n < CROWD_FRAMES; n++) begin
      send_commands(cmd(8'(8'h70 + n), crowd_mask), cmd(8'(8'hA0 + n), crowd_mask), none());
    end
    for (int n = 0; n < FREE_FRAMES; n++) begin
      if (emptied) send_commands(cmd(CMD_FIFO_CLEAR, 8'hFF), cmd(CMD_THROTTLE_OFF, 8'hFF), none());
      else send_commands(none(), none(), none());
    end

    // Both local commands come up about ten frames into the crowd
    env.wait_cycles(40);
    env.endpoints[0].force_almost_full = 8'h00;
    env.endpoints[1].fill[1]           = 250.0;
    while (env.parent.raw_queue.size() > 0) env.wait_cycles(2);
    env.wait_cycles(160);
    env.endpoints[1].fill[1] = 0.0;
    env.wait_cycles(200);

    check_waits(title, total);
    void'(check(total >= 2, $sformatf("%s: %0d local commands waited in the model", title, total)));
    read_reg(TOP_TQ_LATES, lates);
    void'(check(lates[15:0] == 16'(bench.hub.timed_late - late_start),
                $sformatf("%s: TQ_LATES reads %0d, model %0d", title, lates[15:0], bench.hub.timed_late - late_start)));
    if (emptied) begin
      void'(check(bench.hub.emptied_taken > taken_start,
                  $sformatf("%s: the hub took %0d emptied positions", title, bench.hub.emptied_taken - taken_start)));
    end
    note($sformatf("%s: %0d commands waited, %0d late timed commands, %0d emptied positions taken", title, total,
                   bench.hub.timed_late - late_start, bench.hub.emptied_taken - taken_start));
    round++;
  endtask

  // ===========================================================================
  // Update requests near the far limit
  // ===========================================================================

  // The lead counts from the frame being assembled when the write becomes a
  // request, EQ_REQUEST_DELAY cycles after its execution cycle
  task lead_request(int lead, int depth, string what, output bit cancel_irq, output bit pending);
    logic [31:0] irq_status;
    logic [31:0] port_status;
    logic [31:0] unused;
    bit          slave_error;
    bit          timed_out;
    longint      request;
    longint      next_sel;
    longint      assembled;
    longint      at_frame;
    nsk_ref_pkg::ref_eq_t setting;

    write_reg(TOP_IRQ_STATUS, 32'(1) << TOP_IRQ_EQ_CANCEL);
    write_reg(TOP_EQ_PORT, 32'(UPDATE_PORT));
    next_sel = bench.next_base - longint'(nsk_ref_pkg::SEL_TO_WORD0);
    request  = core_cycle + PLAN_CYCLES;
    if ((request + 1 - next_sel) % 2 != 0) request++;
    assembled = bench.hub.assembled_frame(request + longint'(nsk_ref_pkg::EQ_REQUEST_DELAY));
    at_frame  = assembled + longint'(lead);
    write_reg(TOP_EQ_FRAME_LO, at_frame[31:0]);
    write_reg(TOP_EQ_FRAME_HI, {16'h0, at_frame[47:32]});

    do @(negedge env.bus.clk_core); while (core_cycle < request - 2);
    setting = '{depth: depth, parity: 0, fine: 0};
    env.apb.transfer(1, TOP_EQ_SETTING, {1'b1, 23'b0, 2'b0, 6'(depth)}, 4'hF, unused, slave_error, timed_out, 1);
    void'(check(!slave_error && !timed_out && env.apb.sample_cycle == request,
                $sformatf("%s: EQ_SETTING executed in cycle %0d, planned %0d", what, env.apb.sample_cycle,
                          request)));
    bench.hub.schedule_eq(UPDATE_PORT, at_frame, setting, request);
    void'(check(bench.hub.assembled_frame(request + longint'(nsk_ref_pkg::EQ_REQUEST_DELAY)) == assembled,
                $sformatf("%s: frame being assembled %0h, planned %0h", what,
                          bench.hub.assembled_frame(request + longint'(nsk_ref_pkg::EQ_REQUEST_DELAY)), assembled)));

    env.wait_cycles(40);
    read_irq(irq_status);
    read_reg(port_addr(UPDATE_PORT, PORT_STATUS_OFFSET), port_status);
    cancel_irq = irq_status[TOP_IRQ_EQ_CANCEL];
    pending    = port_status[EQ_PENDING_BIT];
    note($sformatf("%s: frame A %0h, %0d frames after %0h, EQ_CANCEL %0d, EQ_PENDING %0d", what, at_frame, lead,
                   assembled, cancel_irq, pending));
  endtask

  // 32,767 frames ahead is pending, 32,768 is cancelled and leaves it
  // pending, and a near request replaces it without a report
  task far_updates();
    logic [31:0] setting;
    bit          cancel_irq;
    bit          pending;
    int          refused;
    longint      at_frame;

    refused = bench.hub.eq_refused;
    lead_request(nsk_ref_pkg::EQ_MAX_LEAD - 1, 2, "update 32,767 frames ahead", cancel_irq, pending);
    void'(check(!cancel_irq && pending && bench.hub.eq_refused == refused,
                $sformatf("update 32,767 frames ahead pending (EQ_CANCEL %0d, EQ_PENDING %0d)", cancel_irq,
                          pending)));

    lead_request(nsk_ref_pkg::EQ_MAX_LEAD, 3, "update 32,768 frames ahead", cancel_irq, pending);
    void'(check(cancel_irq && bench.hub.eq_refused == refused + 1,
                $sformatf("update 32,768 frames ahead cancelled (EQ_CANCEL %0d)", cancel_irq)));
    void'(check(pending, "update 32,767 frames ahead still pending after the cancelled request"));

    lead_request(100, 1, "update 100 frames ahead", cancel_irq, pending);
    void'(check(!cancel_irq && pending, $sformatf("update 100 frames ahead replaces the pending one (EQ_CANCEL %0d)",
                                                  cancel_irq)));
    at_frame = bench.hub.eq_pending[UPDATE_PORT].at_frame;
    wait_frame(at_frame + 20);
    read_reg(port_addr(UPDATE_PORT, TOP_PORT_EQ), setting);
    void'(check(setting[5:0] == 6'(bench.hub.eq[UPDATE_PORT].depth) && bench.hub.eq[UPDATE_PORT].depth == 1,
                $sformatf("PORT_EQ %08h after the near update, model depth %0d", setting,
                          bench.hub.eq[UPDATE_PORT].depth)));
    read_irq(setting);
    void'(check(!setting[TOP_IRQ_EQ_CANCEL], "no EQ_CANCEL for the replaced update"));
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  virtual task run();
    bit ok;
    equal_fibers(35.0);
    bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;
    for (int p = 0; p < 3; p++) begin
      env.endpoints[p].drain        = 0.0;
      env.endpoints[p].average_load = 0.0;
      foreach (env.endpoints[p].fill[d]) env.endpoints[p].fill[d] = 0.0;
    end
    set_thresholds(1, 255, 128, 240);
    write_reg(TOP_IRQ_STATUS, 32'hFFFF_FFFF);

    // Masks that name only domains the build lacks keep their positions
    if (check(env.num_domains < 8, "the build lacks some domains")) begin
      crowd("masks of absent domains", 1, 8'(~bench.hub.domain_bits) & 8'h30, 0, 0);
    end

    // All-domain commands that no domain accepts leave free positions, and
    // local commands of the same codes take them as new commands
    for (int d = 0; d < env.num_domains; d++) set_bcast(d, 0);
    crowd("emptied positions, limit 1", 1, 8'h08, 1, 0);
    crowd("emptied positions, limit 3", 3, 8'h08, 1, 1);
    for (int d = 0; d < env.num_domains; d++) set_bcast(d, 1);

    // POS_LIMIT 3 still leaves the hub two positions
    crowd("limit 3", 3, 8'h08, 0, 1);
    set_pos_limit(1);

    far_updates();
    finish_checks();
  endtask

endclass
