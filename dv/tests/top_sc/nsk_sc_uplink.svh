// =============================================================================
// nsk_sc_uplink.svh : victim reply latency beside a flooding domain
// =============================================================================

`ifndef NSK_SC_UPLINK_SVH
`define NSK_SC_UPLINK_SVH

// Domain 0 floods block reads with every tag the parent grants while domain
// 1 reads one word at a time. The rise of domain 1's 99th-percentile
// latency must stay within 8 frames at every uplink length.
class nsk_sc_uplink extends nsk_top_fair;

  localparam real RISE_LIMIT = 8.0;
  localparam int  FLOODER    = 0;
  localparam int  VICTIM     = 1;

  real        meters;
  int         flood_weight;
  int         victim_weight;

  // Placement: -1 keeps the domains on their own ports
  int         victim_port;
  logic [63:0] flood_ports;
  int         group_ports;
  real        rise;

  function new(nsk_tb_env environment, string test_name, real uplink_meters);
    real from_plusarg;
    super.new(environment);
    name          = test_name;
    meters        = uplink_meters;
    flood_weight  = 1;
    victim_weight = 2;
    victim_port   = -1;
    flood_ports   = '0;
    group_ports   = plusarg_int("group_ports", 6);
    rise          = 0.0;
    if ($value$plusargs("uplink_m=%f", from_plusarg)) meters = from_plusarg;
  endfunction

  // ===========================================================================
  // Stimulus on chosen ports
  // ===========================================================================

  function int staging_group(int port);
    return port / group_ports;
  endfunction

  function bit read_port_block(int port, int domain, int words);
    if (bench.lane_state[port] != LANE_UP_STATE) return 0;
    return sc_request(port, 63, domain, OP_READ_BLOCK, 32'h2000 * port, 32'(words - 1)) >= 0;
  endfunction

  // Flood of 16-word block reads over the listed ports in turn
  task flood_on(logic [63:0] ports);
    int next;
    next = 0;
    while (stimulus_on) begin
      env.wait_cycles(4);
      for (int k = 0; k < env.num_ports; k++) begin
        next = (next + 1) % env.num_ports;
        if (ports[next]) break;
      end
      void'(read_port_block(next, FLOODER, 16));
    end
  endtask

  task victim_reads(int gap);
    while (stimulus_on) begin
      env.wait_cycles(2 * gap);
      if (victim_port < 0) void'(block_read(VICTIM, 1));
      else void'(read_port_block(victim_port, VICTIM, 1));
    end
  endtask

  task flood_stimulus();
    if (flood_ports == '0) backlog(8'h01 << FLOODER, 0);
    else flood_on(flood_ports);
  endtask

  // ===========================================================================
  // Measurement
  // ===========================================================================

  task set_weights();
    for (int d = 0; d < env.num_domains; d++) begin
      weight[d]    = d == FLOODER ? flood_weight : d == VICTIM ? victim_weight : d + 1;
      next_port[d] = 0;
      write_reg(domain_addr(d, TOP_DOM_CTRL), {6'b0, 10'd16, 8'h00, 4'(weight[d]), 3'b0, 1'b1});
    end
  endtask

  // Domain 1 alone, then with the flood started at the opening of the
  // measurement window, so that the filling of the staging is measured. The
  // rise goes out on one line for flood_sweep.sh.
  task flood_rise(int frames, string label);
    real alone;
    real flooded;
    nsk_ref_pkg::nsk_ref_figure figure;
    figure = bench.sc.latency[VICTIM];

    figure.values.delete();
    stimulus_on = 1;
    fork
      victim_reads(16);
    join_none
    env.wait_cycles(2 * frames);
    stimulus_on = 0;
    env.wait_cycles(2000);
    alone = figure.percentile(99.0);
    void'(check(figure.count() > 10, $sformatf("%s: domain 1 replies alone", label)));
    figure.report();

    figure.values.delete();
    stimulus_on = 1;
    fork
      victim_reads(16);
      flood_stimulus();
    join_none
    env.wait_cycles(2 * frames);
    stimulus_on = 0;
    env.wait_cycles(4000);
    flooded = figure.percentile(99.0);
    void'(check(figure.count() > 10, $sformatf("%s: domain 1 replies beside the flood", label)));
    figure.report();

    rise = flooded - alone;
    $display("FLOOD_RISE uplink_m=%0.1f seed=%0d weights=%0d:%0d case=%s alone=%0.1f flooded=%0.1f rise=%0.1f",
             meters, plusarg_int("seed", 1), flood_weight, victim_weight, label, alone, flooded, rise);
    void'(check(rise <= RISE_LIMIT,
                $sformatf("%s: flood raises domain 1 p99 reply latency by %0.1f frames on a %0.1f m uplink, limit %0.0f",
                          label, rise, meters, RISE_LIMIT)));
  endtask

  // Upstream lane state and SerDes history, when forwarding never starts
  task note_upstream();
    int  path;
    int  state;
    real phase_ps;
    bit  valid;
    env.read_lane(env.up_lane, path, state, phase_ps, valid);
    note($sformatf("%s: upstream lane state %0d, phase %0.1f ps (valid %0d), %0d locks, %0d slips, %0d since lock",
                   name, state, phase_ps, valid, serdes[env.up_lane].relocks, serdes[env.up_lane].slips,
                   serdes[env.up_lane].slips_since_lock));
  endtask

  task start_up(output bit ok);
    rx_fiber[env.up_lane].set_length(meters, 0.0);
    tx_fiber[env.up_lane].set_length(meters, 0.0);
    bring_up(ok);
    if (!ok) begin
      note_upstream();
      return;
    end
    bench.expect_commands = 0;
    bench.read_paths();
    note($sformatf("%s: %0.1f m uplink, replies unpaced", name, meters));
  endtask

  virtual task run();
    bit ok;
    start_up(ok);
    if (!ok) return;
    set_weights();
    flood_rise(plusarg_int("flood_frames", 3000), "own_ports");
    finish_checks();
  endtask

endclass

// =============================================================================
// Flooder at weight 15 and victim at weight 1, then at equal weights
// =============================================================================

class nsk_sc_flood_weighted extends nsk_sc_uplink;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_flood_weighted", 100.0);
  endfunction

  virtual task run();
    bit ok;
    start_up(ok);
    if (!ok) return;
    flood_weight  = 15;
    victim_weight = 1;
    set_weights();
    flood_rise(plusarg_int("flood_frames", 3000), "weights_15_1");
    flood_weight  = 1;
    victim_weight = 1;
    set_weights();
    flood_rise(plusarg_int("flood_frames", 3000), "weights_1_1");
    finish_checks();
  endtask

endclass

// =============================================================================
// Flood starting on many ports at once, victim in its own staging group or
// in the group of a flooding port
// =============================================================================

class nsk_sc_flood_start extends nsk_sc_uplink;

  bit share_group;

  function new(nsk_tb_env environment, string test_name, bit same_group);
    super.new(environment, test_name, 100.0);
    share_group = same_group;
  endfunction

  // Up to nine flooding ports. Apart, none is in the victim's group. Shared,
  // every port of the victim's group floods and the rest come after.
  function void place();
    int count;
    int outside;
    victim_port = env.num_ports - 2;
    while (victim_port % env.num_domains != VICTIM) victim_port--;
    victim_port = plusarg_int("victim_port", victim_port);
    flood_ports = '0;
    count       = 0;
    if (share_group) begin
      for (int p = 0; p < env.num_ports; p++) begin
        if (p != victim_port && staging_group(p) == staging_group(victim_port)) begin
          flood_ports[p] = 1'b1;
          count++;
        end
      end
    end
    outside = 0;
    for (int p = 0; p < env.num_ports; p++) if (staging_group(p) != staging_group(victim_port)) outside++;
    for (int p = 0; p < env.num_ports && count < 9; p++) begin
      if (p == victim_port || flood_ports[p]) continue;
      if (!share_group && staging_group(p) == staging_group(victim_port)) continue;
      flood_ports[p] = 1'b1;
      count++;
    end
    note($sformatf("%s: victim on port %0d (group %0d of %0d ports), flood on ports %h", name, victim_port,
                   staging_group(victim_port), group_ports, flood_ports));
    void'(check(share_group || count == (outside < 9 ? outside : 9),
                $sformatf("%s: %0d flooding ports outside the victim's group", name, count)));
  endfunction

  virtual task run();
    bit ok;
    start_up(ok);
    if (!ok) return;
    place();
    set_weights();
    flood_rise(plusarg_int("flood_frames", 3000), share_group ? "same_group" : "other_groups");
    finish_checks();
  endtask

endclass

`endif
