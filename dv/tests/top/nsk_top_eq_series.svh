// =============================================================================
// nsk_top_eq_series.svh : bench and base class of the equalization series tests
// =============================================================================

localparam logic [11:0] TOP_EQ_STEP         = 12'h0B4;
localparam int          TOP_PORT_STATUS     = 'h0C;
localparam int          TOP_PORT_CRC_ERRS   = 'h20;
localparam int          TOP_PORT_HDR_ERRS   = 'h24;
localparam int          TOP_PORT_RELOCKS    = 'h28;
localparam int          TOP_PORT_LOSTS      = 'h2C;
localparam int          TOP_PORT_EQ_END     = 'h30;
localparam int          TOP_PORT_EQ_STEPS   = 'h34;
localparam int          TOP_STATUS_PENDING  = 9;
localparam int          TOP_STATUS_CAP_HOLD = 6;
localparam int          TOP_STEPS_WAIT      = 16;
localparam int          TOP_STEPS_STOPPED   = 17;
localparam int          TOP_STEPS_RANGE     = 18;
localparam int          TOP_IRQ_EQ_DONE     = 12;

// Frame at a transmit pin with the arrival its far end must see
typedef struct {
  longint  cycle;
  realtime arrival;
  tb_dn_t  fields;
} eq_sent_t;

// =============================================================================
// Far ends: every frame with a command or a time message arrives at its
// predicted time, and nothing else is lost or slips
// =============================================================================

class nsk_top_eq_far_end extends nsk_tb_listener;

  nsk_tb_env env;
  bit        active;
  eq_sent_t  sent[][$];
  bit        synced[];
  int        next_command[];
  int        next_time[];
  longint    crc_start[];
  longint    realigns_start[];
  longint    parent_crc_start;
  longint    matched;
  longint    arrivals_off;
  longint    lost;
  longint    unexpected;
  int        print_limit;

  function new(nsk_tb_env environment);
    env            = environment;
    active         = 0;
    sent           = new[env.num_ports];
    synced         = new[env.num_ports];
    next_command   = new[env.num_ports];
    next_time      = new[env.num_ports];
    crc_start      = new[env.num_ports];
    realigns_start = new[env.num_ports];
    matched        = 0;
    arrivals_off   = 0;
    lost           = 0;
    unexpected     = 0;
    print_limit    = 10;
  endfunction

  // The word-0 edge at the far end: launch with the code in force, fiber,
  // one word of bits and the deserializer
  function realtime arrival(int port, longint cycle);
    return rise_time[cycle%RING] + D_SER + real'(tx_fine_seen[port]) * T_STEP + tx_fiber[port].delay +
           40.0 * T_UI + D_DES;
  endfunction

  function void start();
    foreach (env.endpoints[p]) begin
      sent[p].delete();
      synced[p]         = 0;
      next_command[p]   = env.endpoints[p].commands.size();
      next_time[p]      = env.endpoints[p].time_arrivals.size();
      crc_start[p]      = env.endpoints[p].crc_errors;
      realigns_start[p] = env.endpoints[p].realigns;
      env.endpoints[p].cdr.clear_counts();
    end
    parent_crc_start = env.parent.crc_errors;
    env.parent.cdr.clear_counts();
    active = 1;
  endfunction

  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
    tb_dn_t  fields;
    bit      carries;
    if (!active || lane >= env.num_ports) return;
    fields  = dn_decode(frame);
    carries = fields.fc.code != CMD_NONE || int'(fields.kind) == DN_TIME || int'(fields.kind) == DN_CMDS;
    if (carries) sent[lane].push_back('{cycle, arrival(lane, cycle), fields});
  endfunction

  function void report(string text);
    if (print_limit-- > 0) $display("ERROR far end: %s", text);
  endfunction

  // Endpoint logs against the pins, up to arrivals before the limit
  function void compare(realtime limit);
    eq_sent_t item;
    tb_cmd_t  command;
    int       p;
    foreach (env.endpoints[port]) begin
      p = port;
      while (sent[p].size() > 0 && sent[p][0].arrival < limit) begin
        item = sent[p].pop_front();

        // Frames already on the fiber at the start are passed over once
        if (!synced[p]) begin
          while (next_command[p] < env.endpoints[p].commands.size() &&
                 env.endpoints[p].commands[next_command[p]].t_word0 < item.arrival - 1.0)
            next_command[p]++;
          while (next_time[p] < env.endpoints[p].time_arrivals.size() &&
                 env.endpoints[p].time_arrivals[next_time[p]] < item.arrival - 1.0)
            next_time[p]++;
          synced[p] = 1;
        end
        for (int position = 0; position < 3; position++) begin
          command = dn_command(item.fields, position);
          if (command.code == CMD_NONE) continue;
          if (next_command[p] >= env.endpoints[p].commands.size()) begin
            lost++;
            report($sformatf("port %0d: command %02h/%02h of cycle %0d never reached the endpoint", p,
                             command.code, command.mask, item.cycle));
            continue;
          end
          check_arrival(p, item, env.endpoints[p].commands[next_command[p]].t_word0,
                        env.endpoints[p].commands[next_command[p]].command == command, "command");
          next_command[p]++;
        end
        if (int'(item.fields.kind) == DN_TIME) begin
          if (next_time[p] >= env.endpoints[p].time_arrivals.size()) begin
            lost++;
            report($sformatf("port %0d: frame marker of cycle %0d never reached the endpoint", p, item.cycle));
          end else begin
            check_arrival(p, item, env.endpoints[p].time_arrivals[next_time[p]], 1, "frame marker");
            next_time[p]++;
          end
        end
      end
    end
  endfunction

  function void check_arrival(int port, eq_sent_t item, realtime seen, bit same, string what);
    realtime difference;
    difference = seen - item.arrival;
    if (difference < 0.0) difference = -difference;
    if (!same) begin
      unexpected++;
      report($sformatf("port %0d: %s of cycle %0d differs at the endpoint", port, what, item.cycle));
    end else if (difference > 1.0) begin
      arrivals_off++;
      report($sformatf("port %0d: %s of cycle %0d arrived %0.1f ps off its predicted %0.1f ps", port, what,
                       item.cycle, seen - item.arrival, item.arrival));
    end else begin
      matched++;
    end
  endfunction
endclass

// =============================================================================
// Base class
// =============================================================================

class nsk_top_eq_series extends nsk_top_base;

  nsk_top_eq_far_end far_end;

  // Code changes at the serializers against the model's steps
  longint            codes_checked;
  longint            code_errors;
  int                code_print_limit;
  bit                expect_steps;

  function new(nsk_tb_env environment, string test_name);
    super.new(environment, test_name);
    far_end          = new(environment);
    codes_checked    = 0;
    code_errors      = 0;
    code_print_limit = 10;
    expect_steps     = 1;
  endfunction

  // ===========================================================================
  // Bring-up with the slipping CDR, the carry model and the series rules
  // ===========================================================================

  task series_bring_up(output bit ok);
    print_limit = plusarg_int("print_limit", print_limit);
    nsk_tb_interpolator::carry_model = 1;
    foreach (env.endpoints[p]) env.endpoints[p].cdr.slip_on = 1;
    env.parent.cdr.slip_on = 1;
    bring_up(ok);
    if (!ok) return;
    bench.check_endpoint_time = 0;
    bench.hub.series_rules    = 1;
    foreach (env.endpoints[p]) bench.hub.set_capture_offset(p, placed_offset(p));
    clear_lane_counters();
    monitor.add(far_end);
    for (int lane = 0; lane <= env.num_ports; lane++) nsk_tb_interpolator::clear(lane);
    far_end.start();
    write_reg(TOP_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  // ===========================================================================
  // Capture offset at selection, from the fibers and the endpoint's phase
  // ===========================================================================

  function realtime wrap_time(realtime t);
    realtime result;
    result = t - T_CORE * $floor(t / T_CORE);
    if (result >= T_CORE) result -= T_CORE;
    return result;
  endfunction

  function realtime port_phase(int port);
    return wrap_time(-(2.0 * D_SER + 2.0 * D_DES + env.endpoints[port].tx_phase + tx_fiber[port].delay +
                       rx_fiber[port].delay));
  endfunction

  // Below T/4 the falling-edge path takes the word one cycle late
  function int placed_offset(int port);
    int codes;
    codes = int'(port_phase(port) / T_CORE * 256.0 + 0.5) % 256;
    return codes < 64 ? codes + 256 : codes;
  endfunction

  // ===========================================================================
  // Receive lanes of the ports: no upstream frame lost
  // ===========================================================================

  task clear_lane_counters();
    int counters[4] = '{TOP_PORT_CRC_ERRS, TOP_PORT_HDR_ERRS, TOP_PORT_RELOCKS, TOP_PORT_LOSTS};
    for (int p = 0; p < env.num_ports; p++)
      foreach (counters[i]) write_reg(port_addr(p, counters[i]), 32'h0);
  endtask

  task check_lane_counters();
    logic [31:0] crc;
    logic [31:0] header;
    logic [31:0] relocks;
    logic [31:0] losts;
    for (int p = 0; p < env.num_ports; p++) begin
      read_reg(port_addr(p, TOP_PORT_CRC_ERRS), crc);
      read_reg(port_addr(p, TOP_PORT_HDR_ERRS), header);
      read_reg(port_addr(p, TOP_PORT_RELOCKS), relocks);
      read_reg(port_addr(p, TOP_PORT_LOSTS), losts);
      void'(check(crc[7:0] == 0 && header[7:0] == 0 && relocks[7:0] == 0 && losts[7:0] == 0,
                  $sformatf("port %0d receive lane: %0d CRC errors, %0d header errors, %0d relocks, %0d losses",
                            p, crc[7:0], header[7:0], relocks[7:0], losts[7:0])));
    end
  endtask

  // ===========================================================================
  // Registers of the series
  // ===========================================================================

  task eq_step(int size, int spacing);
    write_reg(TOP_EQ_STEP, {16'(spacing), 14'b0, 2'(size)});
    bench.hub.set_eq_step(size, spacing);
  endtask

  // Request with the execution cycle of its EQ_SETTING write, so that the
  // model counts the lead and a replacement from the request cycle
  task eq_request(int port, longint at_frame, int depth, int parity, int fine);
    nsk_ref_pkg::ref_eq_t setting;
    write_reg(TOP_EQ_PORT, 32'(port));
    write_reg(TOP_EQ_FRAME_LO, at_frame[31:0]);
    write_reg(TOP_EQ_FRAME_HI, {16'h0, at_frame[47:32]});
    write_reg(TOP_EQ_SETTING, {1'b1, 7'b0, 8'(fine), 7'b0, 1'(parity), 2'b0, 6'(depth)});
    setting = '{depth: depth, parity: parity, fine: fine};
    bench.hub.schedule_eq(port, at_frame, setting, env.apb.sample_cycle);
  endtask

  // Request that moves a port's delay E by the given codes from its setting
  // after the pending series
  function nsk_ref_pkg::ref_eq_t moved(nsk_ref_pkg::ref_eq_t from, int codes);
    int total;
    total = (2 * from.depth + from.parity) * 256 + from.fine + codes;
    return '{depth: total / 512, parity: (total / 256) % 2, fine: total % 256};
  endfunction

  // Frame A of requests to several ports made one after another. Each
  // request takes four register writes, about 10 frames, and the last of
  // them must still lead by 64 frames.
  function longint group_frame(int ports);
    return bench.hub.count + 100 + 16 * longint'(ports);
  endfunction

  task eq_move(int port, longint at_frame, nsk_ref_pkg::ref_eq_t from, int codes);
    nsk_ref_pkg::ref_eq_t target;
    target = moved(from, codes);
    eq_request(port, at_frame, target.depth, target.parity, target.fine);
  endtask

  // PORT_EQ, PORT_EQ_STEPS and PORT_EQ_END against the model
  task check_port_eq(int port, string what);
    logic [31:0] setting;
    logic [31:0] steps;
    logic [31:0] end_frame;
    nsk_ref_pkg::ref_eq_t expected;
    expected = bench.hub.eq[port];
    read_reg(port_addr(port, TOP_PORT_EQ), setting);
    read_reg(port_addr(port, TOP_PORT_EQ_STEPS), steps);
    read_reg(port_addr(port, TOP_PORT_EQ_END), end_frame);
    void'(check(setting[5:0] == 6'(expected.depth) && setting[8] == 1'(expected.parity) &&
                setting[23:16] == 8'(expected.fine),
                $sformatf("%s: port %0d PORT_EQ %08h, model depth %0d parity %0d fine %0d", what, port, setting,
                          expected.depth, expected.parity, expected.fine)));
    void'(check(steps == bench.hub.steps_register(port),
                $sformatf("%s: port %0d PORT_EQ_STEPS %08h, model %08h", what, port, steps,
                          bench.hub.steps_register(port))));
    void'(check(end_frame == bench.hub.eq_end_frame[port][31:0],
                $sformatf("%s: port %0d PORT_EQ_END %08h, model %08h", what, port, end_frame,
                          bench.hub.eq_end_frame[port][31:0])));
  endtask

  task check_irq_bit(int index, bit expected, string what);
    logic [31:0] status;
    read_irq(status);
    void'(check(status[index] == expected, $sformatf("%s: IRQ_STATUS %08h, bit %0d expected %0d", what, status,
                                                     index, expected)));
    write_reg(TOP_IRQ_STATUS, 32'(1) << index);
  endtask

  // Reads the port's registers after each of its steps until the series ends
  // Reads the registers of the listed ports after every step of any of them
  // until every series has ended
  task follow_series(logic [63:0] ports, string what);
    longint next_frame;
    int     wakes;
    bit     running;
    wakes = 0;
    do begin
      running    = 0;
      next_frame = -1;
      for (int p = 0; p < env.num_ports; p++) begin
        if (!ports[p]) continue;
        if (bench.hub.series_on[p] && (next_frame < 0 || bench.hub.series_next[p] < next_frame))
          next_frame = bench.hub.series_next[p];
        else if (bench.hub.eq_pending[p].valid && (next_frame < 0 || bench.hub.eq_pending[p].at_frame < next_frame))
          next_frame = bench.hub.eq_pending[p].at_frame;
        running |= bench.hub.series_on[p] || bench.hub.eq_pending[p].valid;
      end
      if (!running) break;
      wait_frame(next_frame + 24);
      wakes++;
      for (int p = 0; p < env.num_ports; p++) begin
        if (ports[p]) check_port_eq(p, $sformatf("%s, read %0d", what, wakes));
      end
      check_codes();
    end while (wakes < 4000);
    void'(check(wakes < 4000, $sformatf("%s: every series ended", what)));
  endtask

  // ===========================================================================
  // Fine code at the serializers against the model's steps
  // ===========================================================================

  function void code_error(string text);
    code_errors++;
    if (code_print_limit-- > 0) $display("ERROR fine code: %s", text);
  endfunction

  // Every predicted step whose cycle has passed must be seen with its code,
  // and no other change
  function void check_codes();
    longint upto;
    nsk_ref_pkg::ref_step_t step;
    tb_fine_change_t        change;
    upto = core_cycle - 2;
    for (int p = 0; p < env.num_ports; p++) begin
      while (bench.hub.steps_due[p].size() > 0 && bench.hub.steps_due[p][0].cycle <= upto) begin
        step = bench.hub.steps_due[p].pop_front();
        while (nsk_tb_interpolator::changes[p].size() > 0 && nsk_tb_interpolator::changes[p][0].cycle < step.cycle) begin
          change = nsk_tb_interpolator::changes[p].pop_front();
          code_error($sformatf("port %0d: code %0d to %0d at cycle %0d, no step predicted", p, change.from_code,
                               change.to_code, change.cycle));
        end
        if (nsk_tb_interpolator::changes[p].size() > 0 && nsk_tb_interpolator::changes[p][0].cycle == step.cycle &&
            nsk_tb_interpolator::changes[p][0].to_code == step.setting.fine) begin
          void'(nsk_tb_interpolator::changes[p].pop_front());
          codes_checked++;
        end else begin
          code_error($sformatf("port %0d: step of %0d codes of frame %0h to code %0d not seen at cycle %0d", p,
                               step.codes, step.frame, step.setting.fine, step.cycle));
        end
      end
      while (nsk_tb_interpolator::changes[p].size() > 0 && nsk_tb_interpolator::changes[p][0].cycle <= upto - 64 &&
             (bench.hub.steps_due[p].size() == 0 ||
              nsk_tb_interpolator::changes[p][0].cycle < bench.hub.steps_due[p][0].cycle)) begin
        change = nsk_tb_interpolator::changes[p].pop_front();
        code_error($sformatf("port %0d: code %0d to %0d at cycle %0d, no step predicted", p, change.from_code,
                             change.to_code, change.cycle));
      end
    end
  endfunction

  // ===========================================================================
  // Closing checks
  // ===========================================================================

  task finish_series();
    longint lost_expected;
    longint crc_seen;
    env.wait_cycles(600);
    check_codes();
    far_end.compare($realtime - 2.0 * T_CORE);
    void'(check(code_errors == 0 && (codes_checked > 0 || !expect_steps),
                $sformatf("%0d steps seen at the serializers as predicted, %0d code errors", codes_checked,
                          code_errors)));
    void'(check(far_end.lost == 0 && far_end.unexpected == 0 && far_end.arrivals_off == 0 &&
                far_end.matched > 0,
                $sformatf("far ends: %0d frames at their predicted arrival, %0d lost, %0d different, %0d off",
                          far_end.matched, far_end.lost, far_end.unexpected, far_end.arrivals_off)));
    for (int p = 0; p < env.num_ports; p++) begin
      lost_expected = longint'(bench.hub.lost_frames[p].size());
      crc_seen      = env.endpoints[p].crc_errors - far_end.crc_start[p];
      void'(check(env.endpoints[p].cdr.slips == 0,
                  $sformatf("port %0d: endpoint CDR slipped %0d times, largest step %0.1f ps", p,
                            env.endpoints[p].cdr.slips, env.endpoints[p].cdr.largest_step)));
      void'(check(crc_seen == lost_expected && env.endpoints[p].realigns == far_end.realigns_start[p],
                  $sformatf("port %0d: %0d frames failed at the endpoint, %0d downward carries, %0d realigns",
                            p, crc_seen, lost_expected, env.endpoints[p].realigns - far_end.realigns_start[p])));
    end
    void'(check(env.parent.cdr.slips == 0 && env.parent.crc_errors == far_end.parent_crc_start,
                $sformatf("parent: %0d CDR slips, %0d frames failed", env.parent.cdr.slips,
                          env.parent.crc_errors - far_end.parent_crc_start)));
    check_lane_counters();
    void'(check(bench.hub.replace_races == 0,
                $sformatf("%0d requests replaced a series inside the model's step horizon",
                          bench.hub.replace_races)));
    finish_checks();
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  bit         traffic_on;
  bit         commands_paused;
  logic [7:0] quiet_domains;

  // Random commands one frame in three, none to the quiet domains
  task commands();
    tb_cmd_t first;
    tb_cmd_t second;
    tb_cmd_t third;
    while (traffic_on) begin
      env.wait_cycles(2);
      if (commands_paused || $urandom_range(2, 0) != 0) continue;
      first  = $urandom_range(3, 0) != 0 ? random_command() : none();
      second = $urandom_range(1, 0) != 0 ? random_command() : none();
      third  = $urandom_range(3, 0) == 0 ? cmd(CMD_THROTTLE_ON, random_mask()) : none();
      first.mask  = quiet_mask(first.mask);
      second.mask = quiet_mask(second.mask);
      third.mask  = quiet_mask(third.mask);
      if (first.mask == '0) first = none();
      if (second.mask == '0) second = none();
      if (third.mask == '0) third = none();
      send_commands(first, second, third);
    end
  endtask

  function logic [7:0] quiet_mask(logic [7:0] mask);
    logic [7:0] result;
    if ((quiet_domains & bench.hub.domain_bits) == '0) return mask;
    result = mask == 8'hFF ? bench.hub.bcast_accept & bench.hub.domain_bits : mask;
    return result & ~quiet_domains;
  endfunction

  // Reads to the listed ports, one in eight cycles
  task requests(logic [63:0] ports);
    int port;
    while (traffic_on) begin
      env.wait_cycles(8);
      port = $urandom_range(env.num_ports - 1, 0);
      if (!ports[port] || commands_paused) continue;
      void'(sc_request(port, 63, port % env.num_domains, OP_READ, 32'($urandom), 32'h0));
    end
  endtask

  task start_traffic(logic [63:0] request_ports);
    traffic_on      = 1;
    commands_paused = 0;
    quiet_domains   = '0;
    fork
      commands();
      requests(request_ports);
    join_none
  endtask

  task stop_traffic();
    traffic_on = 0;
    env.wait_cycles(4000);
  endtask

endclass
