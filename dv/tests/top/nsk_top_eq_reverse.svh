// =============================================================================
// nsk_top_eq_reverse.svh : series reversing across 448 with an average between
// =============================================================================

class nsk_top_eq_reverse extends nsk_top_eq_series;

  localparam int PORT           = 9;
  localparam int PHASE_REG      = 'h10;
  localparam int AVERAGE_CYCLES = 3840;
  localparam int PLACED         = 312;
  localparam int FIRST_WALK     = 96;
  localparam int TOP            = 480;
  localparam int DOWN_WALK      = 54;

  // Selections of Section 5.2 as PORT_STATUS shows them: CAP_HOLD, CAP_FALL
  localparam int SEL_FALL_HELD   = 3;
  localparam int SEL_DIRECT_HELD = 2;

  typedef struct {
    longint cycle;
    int     raw;
    int     value;
  } reading_t;

  reading_t               phases[$];
  reading_t               selections[$];
  nsk_ref_pkg::ref_step_t steps[$];
  longint                 last_read;

  function new(nsk_tb_env environment);
    super.new(environment, "top_eq_reverse");
    last_read = 0;
  endfunction

  // ===========================================================================
  // Placement by fiber length, as nsk_cal_base does it
  // ===========================================================================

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
  // Lane readings
  // ===========================================================================

  // Capture offset of an averaged phase under the selection read with it
  function int phase_offset(int phase, int status);
    return (phase + 119) / 239 + (status[5] ? 256 : 0) + (status[6] ? 256 : 0);
  endfunction

  // A reading is timed halfway between the read before and this one
  task read_lane_once();
    logic [31:0] phase;
    logic [31:0] status;
    longint      middle;
    read_reg(port_addr(PORT, PHASE_REG), phase);
    read_reg(port_addr(PORT, TOP_PORT_STATUS), status);
    middle = (last_read + core_cycle) / 2;
    if (phases.size() == 0 || phases[$].raw != int'(phase[15:0]))
      phases.push_back('{middle, int'(phase[15:0]), phase_offset(int'(phase[15:0]), status)});
    if (selections.size() == 0 || selections[$].value != int'({status[6], status[4]}))
      selections.push_back('{middle, 0, int'({status[6], status[4]})});
    last_read = core_cycle;
    foreach (bench.hub.steps_due[PORT][i])
      if (steps.size() == 0 || bench.hub.steps_due[PORT][i].frame > steps[$].frame)
        steps.push_back(bench.hub.steps_due[PORT][i]);
  endtask

  task watch(longint until_frame);
    while (bench.hub.count < until_frame) read_lane_once();
  endtask

  // Reads the lane until the series has ended and its last step is presented
  task watch_series(string what);
    while (bench.hub.eq_pending[PORT].valid || bench.hub.series_on[PORT]) watch(bench.hub.count + 8);
    watch(bench.hub.count + 24);
    check_port_eq(PORT, what);
    check_irq_bit(TOP_IRQ_EQ_DONE, 1, $sformatf("EQ_DONE after %s", what));
  endtask

  // ===========================================================================
  // Requests
  // ===========================================================================

  // Setting that walks the given codes from the setting in force. A negative
  // total is reached one frame deeper.
  function nsk_ref_pkg::ref_eq_t walked(int codes);
    int total;
    total = (2 * bench.hub.eq[PORT].depth + bench.hub.eq[PORT].parity) * 256 + bench.hub.eq[PORT].fine + codes;
    if (total < 0) total += 512;
    return '{depth: total / 512, parity: (total / 256) % 2, fine: total % 256};
  endfunction

  task walk(longint at_frame, int codes, string what);
    nsk_ref_pkg::ref_eq_t target;
    target = walked(codes);
    eq_request(PORT, at_frame, target.depth, target.parity, target.fine);
    void'(check(bench.hub.eq_pending[PORT].valid && bench.hub.series_walk[PORT] == codes,
                $sformatf("%s: model walks %0d codes to depth %0d parity %0d fine %0d", what,
                          bench.hub.series_walk[PORT], target.depth, target.parity, target.fine)));
  endtask

  function longint step_cycle(longint frame);
    foreach (steps[i]) if (steps[i].frame == frame) return steps[i].cycle;
    return -1;
  endfunction

  // ===========================================================================
  // Test
  // ===========================================================================

  virtual task run();
    bit          ok;
    int          path;
    int          state;
    real         phase_ps;
    bit          valid;
    logic [31:0] status;
    int          start_offset;
    int          up_walk;
    int          up_steps;
    longint      reference;
    int          reference_offset;
    int          drift;
    longint      spacing;
    longint      earliest;
    longint      last_up;
    longint      first_down;
    longint      up_cycle;
    longint      down_cycle;
    longint      turn;
    longint      crossing;
    longint      change_step;
    int          held_selection;
    int          nominal;
    int          turn_average;
    int          cross_average;
    int          predicted_before;
    int          predicted_after;
    int          after_step;
    int          up_held;
    int          down_held;
    nsk_ref_pkg::ref_step_t anchor;

    place(PORT, PLACED);
    series_bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;
    env.read_lane(PORT, path, state, phase_ps, valid);
    read_reg(port_addr(PORT, TOP_PORT_STATUS), status);
    start_offset = int'(phase_ps / T_CORE * 256.0 + 0.5) + (status[5] ? 256 : 0) + (status[6] ? 256 : 0);
    note($sformatf("%s: port %0d at offset %0d, %0d from the fibers, on the %s path", name, PORT, start_offset,
                   placed_offset(PORT), path == PATH_FALL ? "falling-edge" : "direct"));
    if (!check(valid && start_offset >= 300 && start_offset < 320 && !status[6],
               $sformatf("port %0d selected at offset %0d without the holding register", PORT, start_offset)))
      return;

    eq_step(3, 128);
    start_traffic(env.all_ports());
    last_read = core_cycle;

    // First walk up, its averages timed by the changes of PORT_PHASE. The
    // first step carries downward out of depth 1.
    walk(bench.hub.count + 100, -FIRST_WALK, "first walk up");
    watch_series("first walk up");
    reference = -1;
    for (int i = 1; i < phases.size(); i++) begin
      spacing = phases[i].cycle - phases[i-1].cycle;
      if (spacing >= AVERAGE_CYCLES - 64 && spacing <= AVERAGE_CYCLES + 16) reference = phases[i].cycle;
    end
    if (!check(reference > 0 && steps.size() > 1,
               $sformatf("averaged phases of port %0d seen about %0d cycles apart during the first walk", PORT,
                         AVERAGE_CYCLES)))
      return;
    reference_offset = start_offset;
    foreach (steps[i]) if (steps[i].cycle < reference) reference_offset -= steps[i].codes;

    // Second walk up to TOP, its last step half a slot before an average,
    // so that the average ahead of the turn holds up-steps only. The lane's
    // samples come 239/256 of a cycle earlier for every code its offset
    // rises, so the averages drift against the steps.
    anchor   = steps[$];
    up_walk  = TOP - start_offset - FIRST_WALK;
    up_steps = (up_walk + 2) / 3;
    drift    = ((TOP - reference_offset) * 239 + 128) / 256;
    earliest = bench.hub.count + 110 + longint'(up_steps - 1) * 128;
    last_up  = -1;
    for (int n = 1; last_up < earliest; n++)
      last_up = anchor.frame + (reference + longint'(n) * AVERAGE_CYCLES - drift - 128 - anchor.cycle) / 2;
    walk(last_up - longint'(up_steps - 1) * 128, -up_walk, "second walk up");
    watch_series("second walk up");

    // Turn at the next slot, down through 448
    first_down = last_up + 128;
    walk(first_down, DOWN_WALK, "walk down");
    watch_series("walk down");
    check_codes();

    // The average between the turn's two steps and the next one
    up_cycle   = step_cycle(last_up);
    down_cycle = step_cycle(first_down);
    turn       = -1;
    crossing   = -1;
    foreach (phases[i]) begin
      if (phases[i].cycle > up_cycle && phases[i].cycle < down_cycle) begin
        turn = phases[i].cycle;
        turn_average = phases[i].value;
      end
      if (turn > 0 && crossing < 0 && phases[i].cycle > turn + AVERAGE_CYCLES / 2) begin
        crossing = phases[i].cycle;
        cross_average = phases[i].value;
      end
    end
    if (!check(up_cycle > 0 && down_cycle > 0 && turn > 0 && crossing > 0,
               $sformatf("averages at the turn (cycle %0d, steps at %0d and %0d) and after it (cycle %0d)", turn,
                         up_cycle, down_cycle, crossing)))
      return;

    // Predicted offset of Section 5.4 before and after the average that
    // follows the turn, from the steps since the average before each
    up_held   = 0;
    down_held = 0;
    foreach (steps[i]) begin
      if (steps[i].cycle > turn - AVERAGE_CYCLES && steps[i].cycle <= turn) up_held -= steps[i].codes;
      if (steps[i].cycle > turn && steps[i].cycle <= crossing) down_held -= steps[i].codes;
    end
    predicted_before = turn_average + up_held + down_held;
    predicted_after  = cross_average + down_held;
    change_step      = -1;
    nominal          = start_offset;
    foreach (steps[i]) begin
      if (change_step < 0) nominal -= steps[i].codes;
      if (change_step < 0 && steps[i].cycle > crossing) begin
        change_step = steps[i].cycle;
        after_step  = predicted_after - steps[i].codes;
      end
    end
    note($sformatf("%s: average %0d at cycle %0d, average %0d at cycle %0d, predicted offset %0d to %0d",
                   name, turn_average, turn, cross_average, crossing, predicted_before, predicted_after));
    note($sformatf("%s: next step at cycle %0d to predicted offset %0d, offset %0d from the steps", name,
                   change_step, after_step, nominal));
    void'(check(predicted_before >= 448 && predicted_after < 448,
                $sformatf("average of cycle %0d moves the predicted offset from %0d across 448 to %0d", crossing,
                          predicted_before, predicted_after)));

    // The lane leaves the held falling-edge path at the first step after
    // that average, and not before
    held_selection = -1;
    foreach (selections[i]) if (selections[i].cycle <= change_step - 8) held_selection = selections[i].value;
    foreach (selections[i])
      note($sformatf("%s: selection %0d from cycle %0d", name, selections[i].value, selections[i].cycle));
    void'(check(held_selection == SEL_FALL_HELD && selections[$].value == SEL_DIRECT_HELD &&
                selections[$].cycle > change_step - 8 && selections[$].cycle <= change_step + 32,
                $sformatf("held falling-edge path (%0d) changes to held direct (%0d) at the step of cycle %0d",
                          held_selection, selections[$].value, change_step)));

    stop_traffic();
    void'(check(bench.sb.upstream_checked > 0,
                $sformatf("%0d upstream frames checked for almost-full and error", bench.sb.upstream_checked)));
    finish_series();
  endtask

endclass
