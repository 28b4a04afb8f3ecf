// =============================================================================
// nsk_top_fc_full.svh : domain controller against a full local queue
// =============================================================================

class nsk_top_fc_full extends nsk_top_base;

  localparam int DOM_HOLDOFF_OFFSET = 'h08;
  localparam int DOM_STATUS_OFFSET  = 'h0C;
  localparam int DOM_CLEARS_OFFSET  = 'h14;
  localparam int DOM_DROPS_OFFSET   = 'h18;
  localparam int THROTTLING_BIT     = 18;

  localparam int DOMAIN             = 1;
  localparam int FENCED_PORT        = 9;
  localparam int HOLDOFF            = 2;
  localparam int CROWD_FRAMES       = 160;
  localparam int HALF_FRAMES        = 12;
  localparam logic [7:0] FIRST_MASK  = 8'h0F;
  localparam logic [7:0] SECOND_MASK = 8'h0B;
  localparam logic [7:0] THIRD_MASK  = 8'h04;

  int members[$];

  function new(nsk_tb_env environment);
    super.new(environment, "top_fc_full");
  endfunction

  // ===========================================================================
  // Register reads against the model
  // ===========================================================================

  task check_throttling(string title, bit expected);
    logic [31:0] status;
    read_reg(domain_addr(DOMAIN, DOM_STATUS_OFFSET), status);
    void'(check(status[THROTTLING_BIT] == expected && bench.hub.dom_throttled[DOMAIN] == expected,
                $sformatf("%s: THROTTLING reads %0d, model %0d, expected %0d", title, status[THROTTLING_BIT],
                          bench.hub.dom_throttled[DOMAIN], expected)));
  endtask

  task check_counters(string title, output int clears);
    logic [31:0] drops;
    logic [31:0] cleared;
    read_reg(domain_addr(DOMAIN, DOM_DROPS_OFFSET), drops);
    read_reg(domain_addr(DOMAIN, DOM_CLEARS_OFFSET), cleared);
    void'(check(drops == 32'(bench.hub.dom_drops[DOMAIN]),
                $sformatf("%s: DOM_DROPS reads %0d, model %0d", title, drops, bench.hub.dom_drops[DOMAIN])));
    void'(check(cleared == 32'(bench.hub.dom_clears[DOMAIN]),
                $sformatf("%s: DOM_CLEARS reads %0d, model %0d", title, cleared, bench.hub.dom_clears[DOMAIN])));
    clears = int'(cleared);
  endtask

  // ===========================================================================
  // Commands seen by the endpoints
  // ===========================================================================

  // The last throttle-on of the domain must be followed by a throttle-off
  function void check_released(string title);
    int last_on;
    int last_off;
    foreach (members[i]) begin
      last_on  = -1;
      last_off = -1;
      foreach (env.endpoints[members[i]].commands[k]) begin
        if (!env.endpoints[members[i]].commands[k].command.mask[DOMAIN]) continue;
        if (env.endpoints[members[i]].commands[k].command.code == CMD_THROTTLE_ON) last_on = k;
        if (env.endpoints[members[i]].commands[k].command.code == CMD_THROTTLE_OFF) last_off = k;
      end
      void'(check(last_on >= 0 && last_off > last_on && !env.endpoints[members[i]].throttled[DOMAIN],
                  $sformatf("%s: port %0d throttle-on at command %0d, throttle-off at command %0d", title,
                            members[i], last_on, last_off)));
    end
  endfunction

  // Upstream commands of the round by position, at every port
  function void check_upstream_counts(string title, int first_index[]);
    int         seen[3];
    int         expected[3];
    logic [7:0] mask;
    tb_cmd_t    command;
    for (int p = 0; p < env.num_ports; p++) begin
      mask     = bench.hub.effective_mask(p);
      seen     = '{default: 0};
      expected = '{(mask & FIRST_MASK) != '0 ? CROWD_FRAMES + HALF_FRAMES : 0,
                   (mask & SECOND_MASK) != '0 ? CROWD_FRAMES : 0, 0};
      for (int k = first_index[p]; k < env.endpoints[p].commands.size(); k++) begin
        command = env.endpoints[p].commands[k].command;
        if (command.code < 8'h20 || command.code >= 8'hE0) continue;
        seen[env.endpoints[p].commands[k].position]++;
      end
      void'(check(seen[0] == expected[0] && seen[1] == expected[1] && seen[2] == expected[2],
                  $sformatf("%s: port %0d received %0d/%0d/%0d upstream commands by position, expected %0d/%0d/%0d",
                            title, p, seen[0], seen[1], seen[2], expected[0], expected[1], expected[2])));
    end
  endfunction

  // ===========================================================================
  // One round
  // ===========================================================================

  // Upstream takes positions 0 and 1 and sends throttle-on in position 2
  // while the domain's fill rises past the clear level, so FIFO clears fill
  // the local queue, and then falls below the release level. With withdraw
  // set, a member reports almost-full while the throttle-off waits and stops
  // only after the queue has drained.
  task round(string title, bit withdraw);
    int          first_index[];
    longint      clears_before[];
    int          drops_before;
    int          clears_start;
    int          clears_end;
    int          unused;
    logic [31:0] status;

    first_index   = new[env.num_ports];
    clears_before = new[env.num_ports];
    foreach (first_index[p]) begin
      first_index[p]   = env.endpoints[p].commands.size();
      clears_before[p] = env.endpoints[p].clears;
    end
    drops_before = bench.hub.dom_drops[DOMAIN];
    check_counters($sformatf("%s, before", title), clears_start);

    // Crowd, then position 1 free, then every position free
    for (int n = 0; n < CROWD_FRAMES; n++) begin
      send_commands(cmd(8'(8'h20 + n % 96), FIRST_MASK), cmd(8'(8'h80 + n % 96), SECOND_MASK),
                    n % 3 == 0 ? cmd(CMD_THROTTLE_ON, THIRD_MASK) : none());
    end
    for (int n = 0; n < HALF_FRAMES; n++) send_commands(cmd(8'(8'h20 + n), FIRST_MASK), none(), none());

    // Clears until the queue is full and one more waits
    env.wait_cycles(30);
    foreach (members[i]) env.endpoints[members[i]].fill[DOMAIN] = 250.0;
    env.wait_cycles(2 * (HOLDOFF + 1) * (nsk_ref_pkg::LOCAL_DEPTH + 4));
    void'(check(bench.hub.local_queue[DOMAIN].size() == nsk_ref_pkg::LOCAL_DEPTH &&
                bench.hub.is_waiting(DOMAIN, CMD_FIFO_CLEAR),
                $sformatf("%s: model queue holds %0d commands and a FIFO clear waits", title,
                          bench.hub.local_queue[DOMAIN].size())));
    check_throttling($sformatf("%s, clear waiting", title), 1);

    // Below the release level with the queue still full
    foreach (members[i]) env.endpoints[members[i]].fill[DOMAIN] = 100.0;
    env.wait_cycles(30);
    void'(check(bench.hub.is_waiting(DOMAIN, CMD_THROTTLE_OFF),
                $sformatf("%s: the model's throttle-off waits for room", title)));
    check_throttling($sformatf("%s, throttle-off waiting", title), 1);
    check_counters($sformatf("%s, throttle-off waiting", title), unused);

    if (withdraw) begin
      env.endpoints[members[0]].force_almost_full = 8'(1 << DOMAIN);
      env.wait_cycles(30);
      void'(check(!bench.hub.is_waiting(DOMAIN, CMD_THROTTLE_OFF),
                  $sformatf("%s: almost-full withdraws the model's waiting throttle-off", title)));
      check_throttling($sformatf("%s, almost-full while waiting", title), 1);
    end
    void'(check(env.parent.raw_queue.size() > HALF_FRAMES,
                $sformatf("%s: the crowd lasts past the checks, %0d upstream frames left", title,
                          env.parent.raw_queue.size())));

    // Upstream frees the positions and the queue drains
    while (env.parent.raw_queue.size() > 0) env.wait_cycles(2);
    env.wait_cycles(2 * 2 * (nsk_ref_pkg::LOCAL_DEPTH + 8));
    if (withdraw) begin
      check_throttling($sformatf("%s, drained with almost-full", title), 1);
      env.endpoints[members[0]].force_almost_full = 8'h00;
    end
    env.wait_cycles(100);
    check_throttling($sformatf("%s, released", title), 0);
    read_reg(domain_addr(DOMAIN, DOM_STATUS_OFFSET), status);
    void'(check(bench.hub.local_queue[DOMAIN].size() == 0 && bench.hub.full_waiting[DOMAIN].size() == 0,
                $sformatf("%s: model queue empty, %0d commands waiting", title,
                          bench.hub.full_waiting[DOMAIN].size())));

    // Counters and what the ports received
    check_counters(title, clears_end);
    void'(check(bench.hub.dom_drops[DOMAIN] - drops_before == 2,
                $sformatf("%s: %0d commands found the model's queue full, expected a FIFO clear and a throttle-off",
                          title, bench.hub.dom_drops[DOMAIN] - drops_before)));
    void'(check(clears_end - clears_start > nsk_ref_pkg::LOCAL_DEPTH,
                $sformatf("%s: %0d FIFO clears queued", title, clears_end - clears_start)));
    for (int p = 0; p < env.num_ports; p++) begin
      if (!bench.hub.port_mask[p][DOMAIN]) continue;
      void'(check(env.endpoints[p].clears - clears_before[p] ==
                      (bench.hub.effective_mask(p) != '0 ? clears_end - clears_start : 0),
                  $sformatf("%s: port %0d received %0d FIFO clears, DOM_CLEARS counted %0d", title, p,
                            env.endpoints[p].clears - clears_before[p], clears_end - clears_start)));
    end
    check_released(title);
    check_upstream_counts(title, first_index);
    note($sformatf("%s: %0d FIFO clears, %0d drops, MAX_FILL %0d", title, clears_end - clears_start,
                   bench.hub.dom_drops[DOMAIN] - drops_before, status[7:0]));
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
    for (int p = 0; p < env.num_ports; p++) begin
      env.endpoints[p].drain        = 0.0;
      env.endpoints[p].average_load = 0.0;
      foreach (env.endpoints[p].fill[d]) env.endpoints[p].fill[d] = 0.0;
    end
    env.wait_cycles(100);

    // Domain members, one of them fenced
    set_port(FENCED_PORT, 1, 1, 8'(1 << DOMAIN));
    for (int p = 0; p < env.num_ports; p++) begin
      if ((bench.hub.effective_mask(p) & 8'(1 << DOMAIN)) != '0) members.push_back(p);
    end
    void'(check(members.size() >= 2, $sformatf("%0d enabled, unfenced ports in domain %0d", members.size(),
                                               DOMAIN)));
    set_pos_limit(1);
    set_thresholds(DOMAIN, 192, 128, 240);
    write_reg(domain_addr(DOMAIN, DOM_HOLDOFF_OFFSET), 32'(HOLDOFF));
    bench.hub.clear_holdoff[DOMAIN] = HOLDOFF;
    write_reg(domain_addr(DOMAIN, DOM_DROPS_OFFSET), 32'h0);
    write_reg(domain_addr(DOMAIN, DOM_CLEARS_OFFSET), 32'h0);
    bench.hub.dom_drops[DOMAIN]  = 0;
    bench.hub.dom_clears[DOMAIN] = 0;
    env.wait_cycles(40);

    round("release withdrawn", 1);
    round("release waits", 0);
    finish_checks();
  endtask

endclass
