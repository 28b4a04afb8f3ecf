// =============================================================================
// nsk_top_fc_corners.svh : special codes, merges and timed corner cases
// =============================================================================

class nsk_top_fc_corners extends nsk_top_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_fc_corners");
  endfunction

  // Throttle-on and time sync from upstream in positions 0 and 1, then
  // generic codes beside a throttle-on in position 2. Every pair of masks
  // shares a domain, since each port carries only its own domain's commands.
  task special_codes();
    for (int n = 0; n < 6; n++) begin
      send_commands(cmd(CMD_THROTTLE_ON, 8'h03), cmd(CMD_TIME_SYNC, 8'h06), none());
      send_commands(none(), none(), none());
      send_commands(cmd(CMD_TIME_SYNC, 8'h0C), cmd(CMD_THROTTLE_ON, 8'h09), none());
      send_commands(none(), none(), none());
      send_commands(cmd(8'(8'h30 + n), 8'h05), cmd(8'(8'h40 + n), 8'h05), cmd(CMD_THROTTLE_ON, 8'h04));
      send_commands(none(), none(), none());
    end
    send_commands(cmd(CMD_THROTTLE_OFF, bench.hub.domain_bits), none(), none());
    env.wait_cycles(200);
  endtask

  // A local throttle-off of domain 0 meets an upstream throttle-off of
  // another domain. Even rounds leave position 0 to a generic code, so the
  // merge lands in position 1. The generic code also reaches domain 0, so
  // its ports carry it beside the merged throttle-off and the local
  // throttle-on. The random codes stay below the timed codes (0xD0 and
  // up), which the latency figure would otherwise take for upstream ones.
  task local_merges();
    for (int round = 0; round < 6; round++) begin
      for (int n = 0; n < 100; n++) begin
        if (round % 2 == 0) begin
          send_commands(cmd(8'($urandom_range(8'hCF, 8'h10)), 8'h03), cmd(CMD_THROTTLE_OFF, 8'h04), none());
        end else begin
          send_commands(cmd(CMD_THROTTLE_OFF, 8'h04), cmd(8'($urandom_range(8'hCF, 8'h10)), 8'h01), none());
        end
      end

      // Almost-full reaches the hub within the upstream window whatever the fibers
      env.wait_cycles(60);
      env.endpoints[0].force_almost_full = 8'hFF;
      env.wait_cycles(12);
      env.endpoints[0].force_almost_full = 8'h00;
      env.wait_cycles(220);
    end
  endtask

  // Upstream holds positions 0 and 1 across the fire frame, so the timed
  // command leaves late in the first free frame
  task timed_late();
    bit     accepted;
    longint fire;
    int     lates;
    lates = bench.hub.timed_late;
    fire  = bench.hub.count + 200;
    timed_insert(fire, 8'hD0, 8'h01, accepted);
    void'(check(accepted, "timed insert before the blocked frame"));
    while (env.parent.frame_count < fire - 12) env.wait_cycles(1);
    for (int n = 0; n < 24; n++) begin
      send_commands(cmd(8'(8'h20 + n), 8'h02), cmd(8'(8'h60 + n), 8'h04), none());
    end
    wait_frame(fire + 40);
    void'(check(bench.hub.timed_late == lates + 1,
                $sformatf("model counted %0d late timed commands, expected %0d", bench.hub.timed_late,
                          lates + 1)));
  endtask

  // Inserts at and before the current count
  task timed_past();
    bit accepted;
    timed_insert(bench.hub.count - 50, 8'hD8, 8'h01, accepted);
    void'(check(!accepted, "insert 50 frames in the past rejected by the model"));
    env.wait_cycles(40);
    timed_insert(bench.hub.count - 1, 8'hD9, 8'h02, accepted);
    void'(check(!accepted, "insert one frame in the past rejected by the model"));
    env.wait_cycles(40);
  endtask

  virtual task run();
    bit          ok;
    logic [31:0] irq_status;
    logic [31:0] fired;
    logic [31:0] lates;
    logic [31:0] rejects;
    bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;
    write_reg(TOP_IRQ_STATUS, 32'hFFFF_FFFF);

    special_codes();
    local_merges();
    timed_late();
    read_irq(irq_status);
    void'(check(irq_status[TOP_IRQ_TQ_LATE], "TQ_LATE interrupt after the blocked fire frame"));
    timed_past();
    finish_checks();

    read_reg(TOP_TQ_FIRED, fired);
    read_reg(TOP_TQ_LATES, lates);
    read_reg(TOP_TQ_REJECTS, rejects);
    void'(check(int'(fired[15:0]) == bench.hub.timed_fired,
                $sformatf("TQ_FIRED %0d, model %0d", fired[15:0], bench.hub.timed_fired)));
    void'(check(int'(lates[15:0]) == bench.hub.timed_late,
                $sformatf("TQ_LATES %0d, model %0d", lates[15:0], bench.hub.timed_late)));
    void'(check(int'(rejects[15:0]) == bench.hub.timed_rejected,
                $sformatf("TQ_REJECTS %0d, model %0d", rejects[15:0], bench.hub.timed_rejected)));
    void'(check(bench.multi_position > 0, "ports carried commands in more than one position"));
    void'(check(bench.three_positions > 0, "ports carried commands in all three positions"));
    note($sformatf("%s: %0d port frames with commands in two positions, %0d in three", name,
                   bench.multi_position - bench.three_positions, bench.three_positions));
  endtask

endclass
