// =============================================================================
// nsk_top_agg_hold.svh : held port status over failed frames and lane loss
// =============================================================================

// ===========================================================================
// Probe: upstream almost-full and throttle commands at the pins
// ===========================================================================

class nsk_top_agg_probe extends nsk_tb_listener;

  int     up_lane;
  int     domain;
  int     port;

  // Upstream frames by word 0 cycle, and throttle commands of the domain
  longint up_cycle[$];
  bit     up_flag[$];
  longint off_cycle[$];
  int     off_port[$];
  longint on_cycle[$];

  nsk_top_bench bench;

  function new(nsk_top_bench bench_handle, int watched_port, int watched_domain, int upstream_lane);
    bench   = bench_handle;
    port    = watched_port;
    domain  = watched_domain;
    up_lane = upstream_lane;
  endfunction

  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
    tb_up_t  status;
    tb_dn_t  fields;
    tb_cmd_t command;
    if (lane == up_lane) begin
      status = up_decode(frame);
      up_cycle.push_back(cycle);
      up_flag.push_back(status.almost_full[domain]);
      return;
    end
    fields = dn_decode(frame);
    for (int i = 0; i < 3; i++) begin
      command = dn_command(fields, i);
      if (!command.mask[domain]) continue;
      if (command.code == CMD_THROTTLE_OFF) begin
        off_cycle.push_back(cycle);
        off_port.push_back(lane);
      end
      if (command.code == CMD_THROTTLE_ON) on_cycle.push_back(cycle);
    end
  endfunction

  function int offs_between(longint first, longint last);
    int count;
    count = 0;
    foreach (off_cycle[i]) if (off_cycle[i] >= first && off_cycle[i] <= last) count++;
    return count;
  endfunction

  function bit off_at_port(int lane, longint first);
    foreach (off_cycle[i]) if (off_port[i] == lane && off_cycle[i] >= first) return 1;
    return 0;
  endfunction

  // Upstream frames with word 0 in [first, last] whose flag differs
  function int flags_not(bit want, longint first, longint last, output int frames);
    int wrong;
    wrong  = 0;
    frames = 0;
    foreach (up_cycle[i]) begin
      if (up_cycle[i] < first || up_cycle[i] > last) continue;
      frames++;
      if (up_flag[i] != want) wrong++;
    end
    return wrong;
  endfunction

endclass

// ===========================================================================
// Test
// ===========================================================================

class nsk_top_agg_hold extends nsk_top_base;

  localparam logic [11:0] LINK_CTRL      = 12'h010;
  localparam int          LOSS_BAD       = 4;
  localparam int          LOCK_GOOD      = 8;
  localparam int          SINGLE_ERRORS  = 8;
  localparam int          UP_TIMEOUT     = 60000;

  nsk_top_agg_probe probe;
  int               port;
  int               domain;

  function new(nsk_tb_env environment);
    super.new(environment, "top_agg_hold");
  endfunction

  task lane_is_up(output bit up);
    logic [31:0] status;
    read_reg(lane_reg(port, env.num_ports, PORT_STATUS), status);
    up = status[2:0] == 3'(LANE_UP_STATE);
  endtask

  // Almost-full on the port until throttle-on has reached its domain
  task raise_almost_full(output longint raised);
    int ons;
    ons = probe.on_cycle.size();
    env.endpoints[port].force_almost_full = 8'hFF;
    env.wait_cycles(80);
    raised = core_cycle;
    void'(check(probe.on_cycle.size() > ons, $sformatf("throttle-on for domain %0d", domain)));
  endtask

  // ===========================================================================
  // Failed frames while UP
  // ===========================================================================

  task failed_frames();
    longint raised;
    longint start;
    longint flips;
    int     frames;
    int     wrong;
    bit     up;

    raise_almost_full(raised);
    start = core_cycle;
    flips = rx_fiber[port].flips;

    // Single failed frames, then LOSS_BAD - 1 in a row (five words span
    // three frames whatever word they start on)
    for (int i = 0; i < SINGLE_ERRORS; i++) begin
      rx_fiber[port].inject(1);
      env.wait_cycles(14 + 2 * i);
    end
    rx_fiber[port].inject(2 * (LOSS_BAD - 1) - 1);
    env.wait_cycles(200);

    void'(check(rx_fiber[port].flips - flips == SINGLE_ERRORS + 2 * (LOSS_BAD - 1) - 1,
                $sformatf("%0d bits flipped on port %0d", rx_fiber[port].flips - flips, port)));
    lane_is_up(up);
    void'(check(up, $sformatf("port %0d lane still UP after the failed frames", port)));

    wrong = probe.flags_not(1, raised, core_cycle, frames);
    void'(check(frames > 50 && wrong == 0,
                $sformatf("upstream almost-full of domain %0d missing in %0d of %0d frames", domain, wrong,
                          frames)));
    void'(check(probe.offs_between(start, core_cycle) == 0,
                $sformatf("%0d throttle-offs for domain %0d during failed frames", probe.offs_between(start,
                          core_cycle), domain)));

    env.endpoints[port].force_almost_full = 8'h00;
    env.wait_cycles(100);
    void'(check(probe.offs_between(start, core_cycle) > 0,
                $sformatf("throttle-off for domain %0d after almost-full ended", domain)));
  endtask

  // ===========================================================================
  // Lane lost to LOSS_BAD failed frames
  // ===========================================================================

  task lane_lost();
    longint raised;
    longint down;
    int     frames;
    int     wrong;
    bit     up;
    longint last_down;
    longint first_up;
    bit     saw_check;
    int     left;

    raise_almost_full(raised);
    left = bench.lanes_left;
    rx_fiber[port].inject(2 * LOSS_BAD + 1);

    // The endpoint stops reporting almost-full long before the relock ends,
    // so the first frames in UP carry none
    env.wait_cycles(300);
    env.endpoints[port].force_almost_full = 8'h00;
    down = bench.left_up[port];
    if (!check(bench.lanes_left > left && down > raised,
               $sformatf("gap of failed frames seen on port %0d", port))) return;
    lane_is_up(up);
    void'(check(!up, $sformatf("port %0d lane out of UP after %0d failed frames", port, LOSS_BAD)));

    wrong = probe.flags_not(1, raised, down, frames);
    void'(check(frames > 10 && wrong == 0,
                $sformatf("almost-full held up to the lane loss: %0d of %0d frames without it", wrong,
                          frames)));
    wrong = probe.flags_not(0, down + 1, down + 200, frames);
    void'(check(frames > 10 && wrong == 0,
                $sformatf("almost-full dropped with the lane: %0d of %0d frames still with it", wrong,
                          frames)));
    void'(check(probe.offs_between(raised, down) == 0,
                $sformatf("%0d throttle-offs before the lane left UP", probe.offs_between(raised, down))));
    for (int q = 0; q < env.num_ports; q++) begin
      if (!bench.hub.is_member(q, domain)) continue;
      void'(check(probe.off_at_port(q, down), $sformatf("throttle-off at port %0d after the lane loss", q)));
    end

    env.poll_until_up(port, UP_TIMEOUT, last_down, first_up, saw_check);
    void'(check(first_up >= 0, $sformatf("port %0d back in UP", port)));
    bench.read_paths();
    env.wait_cycles(100);
  endtask

  virtual task run();
    bit ok;
    bring_up(ok);
    if (!ok) return;
    write_reg(LINK_CTRL, {16'h0, 8'(LOSS_BAD), 8'(LOCK_GOOD)});
    bench.loss_bad = LOSS_BAD;

    // A lane that is up, the only member of its domain that reports anything
    port = -1;
    bench.read_paths();
    for (int p = env.num_ports - 1; p >= 0; p--) if (bench.lane_state[p] == LANE_UP_STATE) port = p;
    if (!check(port >= 0, "a lane up to test on")) return;
    domain = port % env.num_domains;
    probe  = new(bench, port, domain, env.up_lane);
    monitor.add(probe);
    bench.check_upstream = 1;

    failed_frames();
    lane_lost();
    finish_checks();
  endtask

endclass
