// =============================================================================
// nsk_top_upset.svh : voted-register upsets under full traffic
// =============================================================================

localparam logic [11:0] UPSET_VOTE_REPAIRS   = 12'h01C;
localparam logic [11:0] UPSET_FENCE_THRESH   = 12'h018;
localparam logic [11:0] UPSET_STATUS         = 12'h034;
localparam logic [11:0] UPSET_VOTE_FATALS    = 12'h038;
localparam int          UPSET_IRQ_REPAIR     = 13;
localparam int          UPSET_IRQ_FATAL      = 14;
localparam int          UPSET_DOM_THRESH     = 'h04;
localparam int          UPSET_GROUP_GLOBAL   = 0;
localparam int          UPSET_GROUP_DOMAIN   = 1;
localparam int          UPSET_GROUP_PORT     = 2;
localparam int          UPSET_FATAL_SHIFT    = 8;

class nsk_top_upset extends nsk_top_base;

  bit          double_upset;
  int          upsets;
  int          repair_cycles;
  bit          traffic_on;

  // Register values written at the start, which must never change
  logic [11:0] watched_addr[$];
  logic [31:0] watched_value[$];

  function new(nsk_tb_env environment, string test_name, bit double_upset);
    super.new(environment, test_name);
    this.double_upset = double_upset;
    traffic_on        = 0;
  endfunction

  // ===========================================================================
  // Configuration of the voted fields, mirrored in the model
  // ===========================================================================

  task watch_reg(logic [11:0] addr);
    logic [31:0] value;
    read_reg(addr, value);
    watched_addr.push_back(addr);
    watched_value.push_back(value);
  endtask

  task configure();
    set_pos_limit(2);
    write_reg(UPSET_FENCE_THRESH, 32'h0000_0FFF);
    set_trunk(1, 8'h03);
    set_trunk(2, 8'h06);
    set_bcast(env.num_domains - 1, 0);
    for (int d = 0; d < env.num_domains; d++) set_thresholds(d, 200, 120, 250);

    watch_reg(TOP_FC_CTRL);
    watch_reg(UPSET_FENCE_THRESH);
    for (int d = 0; d < env.num_domains; d++) begin
      watch_reg(domain_addr(d, TOP_DOM_CTRL));
      watch_reg(domain_addr(d, UPSET_DOM_THRESH));
    end
    for (int p = 0; p < env.num_ports; p++) watch_reg(port_addr(p, TOP_PORT_CTRL));
  endtask

  task check_watched(string when);
    logic [31:0] value;
    int          changed;
    changed = 0;
    foreach (watched_addr[index]) begin
      read_reg(watched_addr[index], value);
      if (value != watched_value[index]) begin
        changed++;
        void'(check(0, $sformatf("%s: register %03h reads %08h, written %08h", when, watched_addr[index],
                                 value, watched_value[index])));
      end
    end
    void'(check(changed == 0, $sformatf("%s: %0d voted registers changed", when, changed)));
  endtask

  // ===========================================================================
  // Traffic: commands, time messages, slow control and one update
  // ===========================================================================

  task commands();
    while (traffic_on) random_traffic(16);
  endtask

  task equalization();
    longint at_frame;
    at_frame = bench.hub.count + 150;
    eq_update(0, at_frame, 2, 0, 77);
  endtask

  // ===========================================================================
  // Upsets
  // ===========================================================================

  // Voted registers whose upsets reach the counters, with their group. The
  // lanes, calibration and slow-control units do not drive their upset
  // pulses yet, so their registers are left out.
  int targets[$];
  int target_group[$];

  function bit contains(string text, string part);
    for (int start = 0; start + part.len() <= text.len(); start++) begin
      if (text.substr(start, start + part.len() - 1) == part) return 1;
    end
    return 0;
  endfunction

  function void find_targets();
    string path;
    int    group;
    for (int index = 0; index < nsk_upset_pkg::registry::size(); index++) begin
      path  = nsk_upset_pkg::registry::name(index);
      group = -1;
      if (contains(path, ".u_regs.u_glb") || contains(path, ".u_time.u_state")) group = UPSET_GROUP_GLOBAL;
      else if (contains(path, ".u_regs.g_dom[") || contains(path, ".u_autofence")) group = UPSET_GROUP_DOMAIN;
      else if (contains(path, ".u_regs.g_lane[")) group = UPSET_GROUP_PORT;
      if (group < 0) continue;
      if (double_upset && nsk_upset_pkg::registry::width(index) < 2) continue;
      targets.push_back(index);
      target_group.push_back(group);
    end
    note($sformatf("%s: %0d of %0d registered voted registers can be upset", name, targets.size(),
                   nsk_upset_pkg::registry::size()));
  endfunction

  // Flips one bit in each of the given copies, different bits when two
  // copies are hit, just after a rising edge so that the hook applies them
  // at the next falling edge
  task flip(int target, int copies, output string label);
    int index;
    int width;
    int first_bit;
    int second_bit;
    bit queued;
    index      = targets[target];
    width      = nsk_upset_pkg::registry::width(index);
    first_bit  = $urandom_range(width - 1, 0);
    second_bit = (first_bit + $urandom_range(width - 1, 1)) % width;
    @(posedge env.bus.clk_core);
    #1;
    queued = nsk_upset_pkg::registry::flip(index, nsk_upset_pkg::COPY_A, first_bit);
    if (copies > 1) queued &= nsk_upset_pkg::registry::flip(index, nsk_upset_pkg::COPY_C, second_bit);
    label = $sformatf("%s bit %0d", nsk_upset_pkg::registry::name(index), first_bit);
    if (copies > 1) label = {label, $sformatf(" and bit %0d of a second copy", second_bit)};
    void'(check(queued, $sformatf("flip of %s queued", label)));
  endtask

  // One upset, then the counters, group status and interrupt from APB
  task upset_once(int number, int copies);
    logic [31:0] repairs_before;
    logic [31:0] repairs_after;
    logic [31:0] fatals_before;
    logic [31:0] fatals_after;
    logic [31:0] status;
    logic [31:0] irq_status;
    int          target;
    int          group;
    int          expected_bit;
    int          injections;
    string       label;
    write_reg(UPSET_STATUS, 32'hFFFF_FFFF);
    write_reg(TOP_IRQ_STATUS, (32'(1) << UPSET_IRQ_REPAIR) | (32'(1) << UPSET_IRQ_FATAL));
    read_reg(UPSET_VOTE_REPAIRS, repairs_before);
    read_reg(UPSET_VOTE_FATALS, fatals_before);

    target     = $urandom_range(targets.size() - 1, 0);
    group      = target_group[target];
    injections = nsk_upset_pkg::registry::injections;
    flip(target, copies, label);
    env.wait_cycles(repair_cycles + 4);
    void'(check(nsk_upset_pkg::registry::injections == injections + 1,
                $sformatf("upset %0d of %s applied by the hook", number, label)));

    read_reg(UPSET_VOTE_REPAIRS, repairs_after);
    read_reg(UPSET_VOTE_FATALS, fatals_after);
    read_reg(UPSET_STATUS, status);
    read_irq(irq_status);
    expected_bit = copies > 1 ? group + UPSET_FATAL_SHIFT : group;
    if (copies == 1) begin
      void'(check(repairs_after[15:0] == repairs_before[15:0] + 16'd1 && fatals_after[15:0] == fatals_before[15:0],
                  $sformatf("upset %0d of %s: VOTE_REPAIRS %0d to %0d, VOTE_FATALS %0d to %0d", number, label,
                            repairs_before[15:0], repairs_after[15:0], fatals_before[15:0], fatals_after[15:0])));
      void'(check(irq_status[UPSET_IRQ_REPAIR] && !irq_status[UPSET_IRQ_FATAL],
                  $sformatf("upset %0d of %s: IRQ_STATUS %08h", number, label, irq_status)));
    end else begin
      void'(check(fatals_after[15:0] == fatals_before[15:0] + 16'd1 && repairs_after[15:0] == repairs_before[15:0],
                  $sformatf("upset %0d of %s: VOTE_FATALS %0d to %0d, VOTE_REPAIRS %0d to %0d", number, label,
                            fatals_before[15:0], fatals_after[15:0], repairs_before[15:0], repairs_after[15:0])));
      void'(check(irq_status[UPSET_IRQ_FATAL] && !irq_status[UPSET_IRQ_REPAIR],
                  $sformatf("upset %0d of %s: IRQ_STATUS %08h", number, label, irq_status)));
    end
    void'(check(status == 32'(1) << expected_bit,
                $sformatf("upset %0d of %s: UPSET_STATUS %08h, expected bit %0d alone", number, label, status,
                          expected_bit)));
  endtask

  task upsets_under_traffic();
    int copies;
    copies = double_upset ? 2 : 1;
    for (int n = 0; n < upsets; n++) begin
      env.wait_cycles($urandom_range(900, 200));
      upset_once(n, copies);
    end
    void'(check(nsk_upset_pkg::registry::single_injections == (double_upset ? 0 : upsets) &&
                nsk_upset_pkg::registry::multi_injections == (double_upset ? upsets : 0),
                $sformatf("hook applied %0d single and %0d multiple upsets",
                          nsk_upset_pkg::registry::single_injections,
                          nsk_upset_pkg::registry::multi_injections)));
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  virtual task run();
    bit          ok;
    logic [63:0] sc_ports;
    upsets        = plusarg_int("upsets", double_upset ? 8 : 24);
    repair_cycles = plusarg_int("repair_cycles", 1);
    bring_up(ok);
    if (!ok) return;
    bench.check_endpoint_time = 0;
    configure();
    find_targets();
    if (!check(targets.size() > 0, "voted registers found for upsets")) return;

    traffic_on  = 1;
    stimulus_on = 1;
    sc_ports    = env.all_ports();
    fork
      commands();
      sc_load(sc_ports);
    join_none
    env.wait_cycles(400);
    equalization();

    upsets_under_traffic();
    check_watched("after the upsets");

    traffic_on = 0;
    finish_checks();
    note($sformatf("%s: %0d requests sent, %0d replies seen", name, env.parent.next_request,
                   env.parent.replies));
  endtask

endclass
