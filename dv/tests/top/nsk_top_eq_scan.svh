// =============================================================================
// nsk_top_eq_scan.svh : capture selection along series at many capture offsets
// =============================================================================

class nsk_top_eq_scan extends nsk_top_eq_series;

  localparam int SEL_DIRECT      = 0;
  localparam int SEL_FALL        = 1;
  localparam int SEL_DIRECT_HELD = 2;
  localparam int SEL_FALL_HELD   = 3;

  // The lane's predicted offset runs ahead of the true one by up to 27
  // codes at SIZE 3 and SPACING 128 (interface Section 5.4), on top of the
  // DDMTD error, so either selection is accepted this close to a change
  localparam int OFFSET_ERROR    = 3;
  localparam int OVERSHOOT       = 27;

  // Capture offsets at which the ports are placed, both sides of 64, 192
  // and 320 and near the ends of the first range. A port placed at t is
  // selected at t or t + 1 and ends its walks up one code higher, so 186
  // and 314 end just below 192 and 320. 66 ends a walk just above 320
  // whether or not its lane takes the jump at 64 early.
  int          targets[11] = '{66, 186, 190, 194, 318, 314, 130, 100, 250, 262, 300};
  int          offset[];
  int          selection[];
  int          last_total[];
  bit          near_change[];
  longint      reads_compared;
  longint      reads_near;
  longint      changes_seen;
  longint      jumps_seen;
  longint      early_jumps;
  bit          alt_on[];
  int          alt_offset[];
  int          alt_selection[];
  bit          crossed[string];
  int          walk_ends[$];

  function new(nsk_tb_env environment);
    super.new(environment, "top_eq_scan");
    offset         = new[environment.num_ports];
    selection      = new[environment.num_ports];
    last_total     = new[environment.num_ports];
    near_change    = new[environment.num_ports];
    reads_compared = 0;
    reads_near     = 0;
    changes_seen   = 0;
    jumps_seen     = 0;
    early_jumps    = 0;
    alt_on         = new[environment.num_ports];
    alt_offset     = new[environment.num_ports];
    alt_selection  = new[environment.num_ports];
  endfunction

  // ===========================================================================
  // Placement, as nsk_cal_base places a port's phase by its fiber length
  // ===========================================================================

  // An offset of 256 and more is a late capture on the falling-edge path
  function void place(int port, int target);
    realtime phase_target;
    realtime shift;
    real     meters;
    phase_target = real'(target % 256) * T_CORE / 256.0;
    tx_fiber[port].set_length(40.0, 0.0);
    rx_fiber[port].set_length(40.0, 0.0);
    shift  = wrap_time(port_phase(port) - phase_target);
    meters = 40.0 + shift / (2.0 * PS_PER_METER);
    tx_fiber[port].set_length(meters, 0.0);
    rx_fiber[port].set_length(meters, 0.0);
  endfunction

  // ===========================================================================
  // Predicted selection (interface Section 5.4)
  // ===========================================================================

  function int total(nsk_ref_pkg::ref_eq_t setting);
    return (2 * setting.depth + setting.parity) * 256 + setting.fine;
  endfunction

  function bit close_to_change(int value);
    int changes[4] = '{64, 192, 320, 448};
    foreach (changes[i])
      if (value - changes[i] <= OFFSET_ERROR + OVERSHOOT && changes[i] - value <= OFFSET_ERROR + OVERSHOOT) return 1;
    return 0;
  endfunction

  // Selection rules for one step of s codes, which lowers the offset by s
  function void apply_step(inout int value, inout int choice, input int codes, output bit jumped,
                           output bit beyond);
    jumped = 0;
    beyond = 0;
    value -= codes;
    if (codes > 0) begin
      if (choice == SEL_FALL_HELD && value < 448) choice = SEL_DIRECT_HELD;
      else if (choice == SEL_DIRECT_HELD && value < 320) choice = SEL_FALL;
      else if (choice == SEL_FALL && value < 192) choice = SEL_DIRECT;
      else if (choice == SEL_DIRECT && value < 64) begin
        choice = SEL_FALL;
        value += 256;
        jumped = 1;
      end
    end else if (codes < 0) begin
      if (choice == SEL_DIRECT && value >= 192) choice = SEL_FALL;
      else if (choice == SEL_FALL && value >= 320) choice = SEL_DIRECT_HELD;
      else if (choice == SEL_DIRECT_HELD && value >= 448) choice = SEL_FALL_HELD;
      else if (choice == SEL_FALL_HELD && value > 608) begin
        value -= 256;
        beyond = 1;
      end
    end
  endfunction

  // The lane may take the jump at 64 while the true offset still lies
  // within the overshoot above it, so a second prediction with the jump
  // taken is kept until a read tells the two apart
  function void step(int port, int codes);
    int    previous;
    bit    jumped;
    bit    beyond;
    string direction;
    previous = selection[port];
    if (alt_on[port]) begin
      apply_step(alt_offset[port], alt_selection[port], codes, jumped, beyond);
      if (beyond) alt_on[port] = 0;
    end
    apply_step(offset[port], selection[port], codes, jumped, beyond);
    void'(check(!beyond, $sformatf("port %0d: predicted offset %0d beyond the held falling-edge range", port,
                                   offset[port] + 256)));
    if (jumped) begin
      jumps_seen++;
      alt_on[port] = 0;
    end
    if (!alt_on[port] && codes > 0 && selection[port] == SEL_DIRECT &&
        offset[port] < 64 + OVERSHOOT + OFFSET_ERROR) begin
      alt_on[port]        = 1;
      alt_offset[port]    = offset[port] + 256;
      alt_selection[port] = SEL_FALL;
    end
    if (selection[port] != previous) begin
      changes_seen++;
      direction = "earlier";
      if (codes > 0) direction = "later";
      crossed[$sformatf("%s %0d to %0d", direction, previous, selection[port])] = 1;
    end
    near_change[port] |= close_to_change(offset[port] + codes) || close_to_change(offset[port]) ||
                         (alt_on[port] && close_to_change(alt_offset[port]));
  endfunction

  // Walks the prediction up to the setting in force, in steps of SIZE 3
  function void follow(int port);
    int now;
    int codes;
    now = total(bench.hub.eq[port]);
    near_change[port] = 0;
    while (last_total[port] != now) begin
      codes = now - last_total[port];
      if (codes > 3) codes = 3;
      if (codes < -3) codes = -3;
      step(port, codes);
      last_total[port] += codes;
    end
  endfunction

  task compare_selection(int port, string what);
    logic [31:0] status;
    bit          fall;
    bit          hold;
    bit          alt_fall;
    bit          alt_hold;
    follow(port);
    read_reg(port_addr(port, TOP_PORT_STATUS), status);
    fall = selection[port] == SEL_FALL || selection[port] == SEL_FALL_HELD;
    hold = selection[port] >= SEL_DIRECT_HELD;
    if (near_change[port] || close_to_change(offset[port]) || (alt_on[port] && close_to_change(alt_offset[port]))) begin
      reads_near++;
      return;
    end
    reads_compared++;

    // A read that fits only the prediction with the early jump adopts it
    if (alt_on[port]) begin
      alt_fall = alt_selection[port] == SEL_FALL || alt_selection[port] == SEL_FALL_HELD;
      alt_hold = alt_selection[port] >= SEL_DIRECT_HELD;
      if ((status[STATUS_CAP_FALL] != fall || status[TOP_STATUS_CAP_HOLD] != hold) &&
          status[STATUS_CAP_FALL] == alt_fall && status[TOP_STATUS_CAP_HOLD] == alt_hold) begin
        offset[port]    = alt_offset[port];
        selection[port] = alt_selection[port];
        fall            = alt_fall;
        hold            = alt_hold;
        early_jumps++;
      end
      alt_on[port] = 0;
    end
    void'(check(status[2:0] == 3'(LANE_UP_STATE) && status[STATUS_CAP_FALL] == fall &&
                status[TOP_STATUS_CAP_HOLD] == hold,
                $sformatf("%s: port %0d PORT_STATUS %08h, predicted offset %0d on the %s path%s", what, port,
                          status, offset[port], fall ? "falling-edge" : "direct", hold ? ", held" : "")));
  endtask

  task walk(int codes, string what);
    longint at_frame;
    int     wakes;
    int     refused;
    at_frame = group_frame(env.num_ports);
    refused  = bench.hub.eq_refused;
    for (int p = 0; p < env.num_ports; p++) eq_move(p, at_frame, bench.hub.eq[p], codes);
    void'(check(bench.hub.eq_refused == refused, $sformatf("%s: model accepted every request", what)));
    wakes = 0;
    while (wakes < 200 && (bench.hub.series_on[0] || bench.hub.eq_pending[0].valid)) begin
      wait_frame((bench.hub.series_on[0] ? bench.hub.series_next[0] : at_frame) + 24);
      for (int p = 0; p < env.num_ports; p++) compare_selection(p, $sformatf("%s, read %0d", what, wakes));
      check_codes();
      wakes++;
    end
    follow_series(env.all_ports(), what);
    for (int p = 0; p < env.num_ports; p++) begin
      follow(p);
      walk_ends.push_back(offset[p]);
    end
  endtask

  // Every change of Section 5.4 in both directions, the jump at 64, and a
  // series ending on either side of 192, 320 and 448
  function void check_coverage();
    string changes[7] = '{"earlier 0 to 1", "earlier 1 to 2", "earlier 2 to 3", "later 3 to 2", "later 2 to 1",
                          "later 1 to 0", "later 0 to 1"};
    int    boundaries[3] = '{192, 320, 448};
    bit    below;
    bit    above;
    foreach (changes[i])
      void'(check(crossed.exists(changes[i]), $sformatf("selection change %s predicted", changes[i])));
    void'(check(jumps_seen > 0, $sformatf("%0d jumps at offset 64 predicted", jumps_seen)));
    foreach (boundaries[i]) begin
      below = 0;
      above = 0;
      foreach (walk_ends[j]) begin
        below |= walk_ends[j] < boundaries[i] && walk_ends[j] >= boundaries[i] - 8;
        above |= walk_ends[j] >= boundaries[i] && walk_ends[j] < boundaries[i] + 8;
      end
      void'(check(below && above, $sformatf("series ended within 8 codes below and above offset %0d",
                                            boundaries[i])));
    end
  endfunction

  virtual task run();
    bit  ok;
    int  path;
    int  state;
    real phase_ps;
    bit  valid;
    logic [31:0] status;
    int          read_offset;
    foreach (env.endpoints[p]) place(p, targets[p % 11] + (p / 11) * 7);
    series_bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;

    // Offsets at selection from the placement, and the lane registers
    // against them
    for (int p = 0; p < env.num_ports; p++) begin
      env.read_lane(p, path, state, phase_ps, valid);
      read_reg(port_addr(p, TOP_PORT_STATUS), status);
      offset[p]     = placed_offset(p);
      selection[p]  = offset[p] < 192 ? SEL_DIRECT : SEL_FALL;
      last_total[p] = 0;
      read_offset   = int'(phase_ps / T_CORE * 256.0 + 0.5) + (status[5] ? 256 : 0);
      note($sformatf("%s: port %0d placed for offset %0d, offset %0d from the fibers, reads %0d on the %s path",
                     name, p, targets[p % 11] + (p / 11) * 7, offset[p], read_offset,
                     path == PATH_FALL ? "falling-edge" : "direct"));
      void'(check(read_offset - offset[p] <= OFFSET_ERROR && offset[p] - read_offset <= OFFSET_ERROR &&
                  (path == PATH_FALL) == (selection[p] == SEL_FALL),
                  $sformatf("port %0d selected at offset %0d, %0d from the fibers", p, read_offset, offset[p])));
    end

    eq_step(3, 128);
    start_traffic(env.all_ports());
    walk(255, "255 codes up");
    walk(-255, "255 codes down");
    walk(255, "255 codes up again");
    stop_traffic();
    note($sformatf("%s: %0d reads compared, %0d within %0d codes of a change, %0d predicted changes, %0d early jumps at 64",
                   name, reads_compared, reads_near, OFFSET_ERROR + OVERSHOOT, changes_seen, early_jumps));
    void'(check(changes_seen > 0 && reads_compared > 0, "selection changes predicted and compared"));
    check_coverage();
    void'(check(bench.sb.upstream_checked > 0,
                $sformatf("%0d upstream frames checked for almost-full and error", bench.sb.upstream_checked)));
    finish_series();
  endtask

endclass
