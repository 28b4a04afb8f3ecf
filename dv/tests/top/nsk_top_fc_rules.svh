// =============================================================================
// nsk_top_fc_rules.svh : upstream time sync, position 2 and free positions
// =============================================================================

class nsk_top_fc_rules extends nsk_top_base;

  localparam logic [11:0] TIME_MISMATCHES_ADDR = 12'h030;

  // Register sync loads that endpoints must follow, with the loaded count
  longint expected_loads[$];

  // Model count minus endpoint count, per port, from the first sample
  longint lag[];
  bit     lag_valid[];

  function new(nsk_tb_env environment);
    super.new(environment, "top_fc_rules");
  endfunction

  // ===========================================================================
  // Endpoint time
  // ===========================================================================

  // Count an endpoint holds at time t. It loaded from its latest message
  // and counts one frame every 25 ns since.
  function longint endpoint_count(int port, realtime t);
    int last;
    last = env.endpoints[port].time_messages.size() - 1;
    if (last < 0) return -1;
    return env.endpoints[port].time_messages[last] +
           longint'($floor((t - env.endpoints[port].time_arrivals[last]) / nsk_ref_pkg::FRAME_PS));
  endfunction

  // The lag of every endpoint behind the model must stay within a frame
  // of its first sample. A frame is allowed since the sample is taken at
  // an arbitrary point of the frame.
  function void check_lag(string title);
    longint now_lag;
    int     errors;
    errors = 0;
    for (int p = 0; p < env.num_ports; p++) begin
      if (env.endpoints[p].time_messages.size() == 0) continue;
      now_lag = bench.hub.count - endpoint_count(p, $realtime);
      if (!lag_valid[p]) begin
        lag[p]       = now_lag;
        lag_valid[p] = 1;
        continue;
      end
      if (now_lag > lag[p] + 1 || now_lag < lag[p] - 1) begin
        errors++;
        note($sformatf("%s: port %0d counts %0d frames behind the model, %0d at the start", title, p,
                       now_lag, lag[p]));
      end
    end
    void'(check(errors == 0, $sformatf("%s: %0d endpoints off the model's count", title, errors)));
  endfunction

  // Walks each endpoint's messages. A message must continue the count
  // unless a time sync reached the endpoint since the one before, and then
  // it may load only a value the hub loaded after a register sync.
  function void check_endpoint_messages();
    int      errors;
    int      loads;
    longint  predicted;
    longint  message;
    realtime previous;
    realtime arrival;
    bit      synced;
    errors = 0;
    for (int p = 0; p < env.num_ports; p++) begin
      loads = 0;
      for (int i = 1; i < env.endpoints[p].time_messages.size(); i++) begin
        previous  = env.endpoints[p].time_arrivals[i-1];
        arrival   = env.endpoints[p].time_arrivals[i];
        message   = env.endpoints[p].time_messages[i];
        predicted = env.endpoints[p].time_messages[i-1] +
                    longint'($floor((arrival - previous) / nsk_ref_pkg::FRAME_PS + 0.5));
        synced    = 0;
        foreach (env.endpoints[p].commands[k]) begin
          if (env.endpoints[p].commands[k].command.code == CMD_TIME_SYNC &&
              (env.endpoints[p].commands[k].command.mask & env.endpoints[p].dmask) != '0 &&
              env.endpoints[p].commands[k].t_word0 > previous &&
              env.endpoints[p].commands[k].t_word0 < arrival) begin
            synced = 1;
          end
        end
        if (message == predicted) continue;
        if (synced && message inside {expected_loads}) begin
          loads++;
          continue;
        end
        errors++;
        note($sformatf("port %0d: time message %0h where the count was %0h%s", p, message, predicted,
                       synced ? " after a time sync" : ""));
      end
      void'(check(loads == expected_loads.size(),
                  $sformatf("port %0d loaded %0d times, %0d register syncs", p, loads, expected_loads.size())));
    end
    void'(check(errors == 0, $sformatf("%0d endpoint time messages break the count", errors)));
  endfunction

  // ===========================================================================
  // Time sync from upstream
  // ===========================================================================

  // Keeps the parent away from its own message frame while software acts
  task avoid_parent_message();
    while (env.parent.frame_count[12:0] > 13'd8044 || env.parent.frame_count[12:0] < 13'd64) begin
      env.wait_cycles(2);
    end
  endtask

  // Waits past the hub's next own time message
  task wait_hub_message();
    wait_frame((((bench.hub.count >> TIME_LOW_BITS) + 1) << TIME_LOW_BITS) + 40);
  endtask

  // The parent moves its count and sends a time sync to every domain ahead
  // of the message. The hub must forward the sync and keep its own count.
  task upstream_sync(bit auto_sync, string title);
    longint jump;
    int     mismatches;
    write_reg(TOP_TIME_CTRL, {29'b0, 1'b0, auto_sync, 1'b0});
    bench.hub.auto_sync = auto_sync;
    mismatches = bench.hub.time_mismatches;
    avoid_parent_message();
    jump = (((env.parent.frame_count + 16384) >> TIME_LOW_BITS) + 1) << TIME_LOW_BITS;
    env.parent.frame_count = jump - 24;
    send_commands(cmd(CMD_TIME_SYNC, bench.hub.domain_bits), none(), none());
    while (env.parent.frame_count < jump + 8) env.wait_cycles(2);
    wait_hub_message();
    void'(check(bench.hub.time_mismatches > mismatches,
                $sformatf("%s: the moved upstream count is a mismatch in the model", title)));
    check_lag(title);
  endtask

  // Software arms a load, and the parent sends a time sync and a moved count
  task register_sync();
    longint jump;
    int     loads;
    write_reg(TOP_TIME_CTRL, 32'h0);
    bench.hub.auto_sync = 0;
    loads = bench.hub.loads;
    avoid_parent_message();
    write_reg(TOP_TIME_CTRL, 32'h1);
    bench.hub.arm_sync();
    jump = (((env.parent.frame_count + 16384) >> TIME_LOW_BITS) + 1) << TIME_LOW_BITS;
    env.parent.frame_count = jump - 24;
    send_commands(cmd(CMD_TIME_SYNC, bench.hub.domain_bits), none(), none());
    expected_loads.push_back(jump);
    for (int waited = 0; waited < 4000 && bench.hub.loads == loads; waited += 2) env.wait_cycles(2);
    wait_hub_message();
    void'(check(bench.hub.loads == loads + 1, "register sync: the model loaded once"));
    void'(check(bench.hub.count > jump && bench.hub.count < jump + 2 * (longint'(1) << TIME_LOW_BITS),
                "register sync: the model runs from the moved count"));
    check_lag("register sync");
  endtask

  // ===========================================================================
  // Position 2
  // ===========================================================================

  // Codes other than throttle-on in position 2, with and without a local
  // throttle-on of domain 0 to take the position
  task position_two();
    int drops;
    drops = bench.hub.position2_drops;
    for (int round = 0; round < 4; round++) begin
      if (round % 2 == 1) env.endpoints[0].force_almost_full = 8'hFF;
      send_commands(cmd(8'(8'h30 + round), 8'h0F), cmd(8'(8'h38 + round), 8'h03), cmd(8'(8'h40 + round), 8'h0C));
      send_commands(none(), none(), cmd(CMD_THROTTLE_OFF, 8'h01));
      send_commands(none(), cmd(8'(8'h48 + round), 8'h05), cmd(CMD_FIFO_CLEAR, 8'h02));
      send_commands(none(), none(), cmd(CMD_TIME_SYNC, 8'h0F));
      send_commands(cmd(8'(8'h50 + round), 8'hFF), none(), cmd(8'(8'h58 + round), 8'hFF));
      send_commands(none(), none(), cmd(CMD_THROTTLE_ON, 8'h06));
      for (int n = 0; n < 12; n++) send_commands(none(), none(), cmd(8'(8'h60 + n), 8'h01));
      env.wait_cycles(60);
      env.endpoints[0].force_almost_full = 8'h00;
      env.wait_cycles(200);
    end
    void'(check(bench.hub.position2_drops == drops + 4 * 17,
                $sformatf("position 2: %0d drops in the model", bench.hub.position2_drops - drops)));
  endtask

  // ===========================================================================
  // Positions emptied by the broadcast filter
  // ===========================================================================

  // All-domain commands in positions 0 and 1 for a while, during which
  // domains 1 and 2 reach their clear level. With some domains accepting
  // broadcasts the positions stay taken, with none they are free.
  task emptied_positions(logic [7:0] accept, string title);
    int waits;
    int taken;
    for (int d = 0; d < env.num_domains; d++) set_bcast(d, accept[d]);
    waits = bench.hub.local_waits;
    taken = bench.hub.emptied_taken;
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 24; n++) begin
        if (round % 2 == 0) send_commands(cmd(8'(8'h70 + n), 8'hFF), cmd(8'(8'hA0 + n), 8'hFF), none());
        else send_commands(cmd(8'(8'h70 + n), 8'hFF), cmd(8'(8'hA0 + n), 8'h08), none());
      end
      env.wait_cycles(12 + 2 * round);
      env.endpoints[1].fill[1] = 250.0;
      env.endpoints[2].fill[2] = 250.0;
      env.wait_cycles(300);
      env.endpoints[1].fill[1] = 0.0;
      env.endpoints[2].fill[2] = 0.0;
      env.wait_cycles(100);
    end
    note($sformatf("%s: %0d local waits, %0d emptied positions taken by the hub", title,
                   bench.hub.local_waits - waits, bench.hub.emptied_taken - taken));
    if (accept != 8'h00) begin
      void'(check(bench.hub.local_waits > waits, $sformatf("%s: local commands waited", title)));
    end else begin
      void'(check(bench.hub.emptied_taken > taken, $sformatf("%s: the hub took emptied positions", title)));
    end
    for (int d = 0; d < env.num_domains; d++) set_bcast(d, 1);
  endtask

  // ===========================================================================
  // Position limit of two
  // ===========================================================================

  // Release of domain 0 and the clear level of domain 1 meet in one frame,
  // so a throttle-off and a FIFO clear leave together. Odd rounds hold
  // position 0 from upstream, which leaves one position to the hub.
  task two_positions();
    int pairs;
    set_pos_limit(2);
    pairs = bench.hub.hub_pairs;
    for (int round = 0; round < 6; round++) begin
      env.endpoints[0].force_almost_full = 8'hFF;
      env.wait_cycles(40 + round);

      // Both commands pending behind upstream ones
      for (int n = 0; n < 16; n++) send_commands(cmd(8'(8'h80 + n), 8'h08), cmd(8'(8'h90 + n), 8'h08), none());
      if (round % 2 == 1) begin
        for (int n = 0; n < 16; n++) send_commands(cmd(8'(8'hC0 + n), 8'h0F), none(), none());
      end
      env.wait_cycles(14);
      env.endpoints[0].force_almost_full = 8'h00;
      env.endpoints[1].fill[1]           = 250.0;
      env.wait_cycles(200);
      env.endpoints[1].fill[1] = 0.0;
      env.wait_cycles(100);
    end
    note($sformatf("position limit 2: %0d frames with two hub commands", bench.hub.hub_pairs - pairs));
    void'(check(bench.hub.hub_pairs > pairs, "position limit 2: the hub filled two positions in a frame"));
    set_pos_limit(1);
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  virtual task run();
    bit          ok;
    logic [31:0] mismatches_start;
    logic [31:0] mismatches;
    int          model_start;
    equal_fibers(35.0);
    bring_up(ok);
    if (!ok) return;
    bench.check_upstream      = 1;
    bench.check_endpoint_time = 0;
    lag       = new[env.num_ports];
    lag_valid = new[env.num_ports];
    for (int p = 0; p < 3; p++) begin
      env.endpoints[p].drain        = 0.0;
      env.endpoints[p].average_load = 0.0;
    end
    set_thresholds(1, 255, 128, 240);
    set_thresholds(2, 255, 128, 240);
    read_reg(TIME_MISMATCHES_ADDR, mismatches_start);
    model_start = bench.hub.time_mismatches;

    wait_hub_message();
    check_lag("start");
    upstream_sync(1, "time sync with auto-sync");
    upstream_sync(0, "time sync without auto-sync");
    register_sync();

    position_two();
    emptied_positions(8'h03, "broadcast to domains 0 and 1");
    emptied_positions(8'h00, "broadcast to no domain");
    two_positions();

    wait_hub_message();
    check_lag("end");
    finish_checks();
    check_endpoint_messages();
    void'(check(bench.sb.times_checked > 0, "time messages reached the pins"));
    read_reg(TIME_MISMATCHES_ADDR, mismatches);
    void'(check(mismatches - mismatches_start == 32'(bench.hub.time_mismatches - model_start),
                $sformatf("TIME_MISMATCHES rose by %0d, model by %0d", mismatches - mismatches_start,
                          bench.hub.time_mismatches - model_start)));
    note($sformatf("%s: %0d upstream time syncs, %0d position-2 drops, %0d emptied positions, %0d loads",
                   name, bench.hub.up_time_syncs, bench.hub.position2_drops, bench.hub.up_emptied,
                   bench.hub.loads));
  endtask

endclass
