// =============================================================================
// nsk_cal_base.svh : links, calibration and arrival spread
// =============================================================================

// =============================================================================
// Registers and fixed delays
// =============================================================================

localparam logic [11:0] CAL_REG_IRQ_STATUS  = 12'h008;
localparam logic [11:0] CAL_REG_CAL_CTRL    = 12'h064;
localparam logic [11:0] CAL_REG_CAL_STATUS  = 12'h068;
localparam logic [11:0] CAL_REG_CAL_TARGET  = 12'h06C;
localparam logic [11:0] CAL_REG_PORTS_LO    = 12'h070;
localparam logic [11:0] CAL_REG_PORTS_HI    = 12'h074;

localparam int          CAL_PORT_CTRL       = 'h00;
localparam int          CAL_PORT_ASYM       = 'h04;
localparam int          CAL_PORT_EQ         = 'h14;
localparam int          CAL_PORT_RTT        = 'h18;
localparam int          CAL_PORT_ONEWAY     = 'h1C;
localparam int          CAL_STATUS_PENDING  = 9;

localparam int          CAL_IRQ_EQ_CANCEL   = 6;
localparam int          CAL_IRQ_CAL_DONE    = 8;
localparam int          CAL_IRQ_CAL_ERROR   = 9;
localparam int          CAL_IRQ_EQ_DONE     = 12;

localparam int          CAL_TARGET_RESET    = 16384;
localparam real         CAL_SPREAD_LIMIT    = 100.0;
localparam int          PHASE_FULL_SCALE    = 239 * 256;

// DDMTD averaging. The helper runs at 239/240 of the core clock, so one beat
// is 240 core cycles and one averaged phase takes 16 beats.
localparam int          BEAT_CYCLES         = 240;
localparam int          AVERAGE_BEATS       = 16;
localparam int          AVERAGE_CYCLES      = AVERAGE_BEATS * BEAT_CYCLES;

// A fine-code change opens a follow window on the port's receive lane that
// closes at its fourth averaged phase, and PORT_PHASE lags the arrival move
// until then. One more period covers the round trip to the move and the
// polling of EQ_PENDING.
localparam int          FOLLOW_CYCLES       = 5 * AVERAGE_CYCLES;

// One way without the fiber: serializer, one word of bits, deserializer and
// the input register cycle, alike at the hub and at the endpoint
localparam realtime     CAL_FIXED_ONE_WAY   = D_SER + 40.0 * T_UI + D_DES + T_CORE;

// =============================================================================
// Frames of one measurement window at the pins
// =============================================================================

class nsk_cal_probe extends nsk_tb_listener;
  int      up_lane;
  bit      active;
  realtime up_r[int];
  longint  tx_cycle[][int];

  function new(int lanes);
    up_lane  = lanes - 1;
    tx_cycle = new[lanes];
    active   = 0;
  endfunction

  function void clear();
    up_r.delete();
    foreach (tx_cycle[lane]) tx_cycle[lane].delete();
  endfunction

  virtual function void rx_frame(int lane, logic [79:0] frame, realtime r);
    tb_dn_t fields;
    if (!active || lane != up_lane) return;
    fields = dn_decode(frame);
    if (fields.fc.code >= CMD_GENERIC) up_r[int'(fields.fc.code)] = r;
  endfunction

  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
    tb_dn_t fields;
    if (!active || lane == up_lane) return;
    fields = dn_decode(frame);
    if (fields.fc.code >= CMD_GENERIC) tx_cycle[lane][int'(fields.fc.code)] = cycle;
  endfunction
endclass

// =============================================================================
// Base class of the calibration tests
// =============================================================================

class nsk_cal_base extends nsk_tb_test;

  // Link setup known to the test
  realtime      down_delay[];
  realtime      up_delay[];
  int           asymmetry[];
  bit           wrap_lane[];
  realtime      lane_jitter;
  int           up_path;

  // Core cycle by which each port's last fine code was in force
  longint       fine_applied[];

  // Results
  nsk_cal_probe probe;
  real          worst_spread;
  real          marker_spread;
  int           frames_measured;

  function new(nsk_tb_env environment, string test_name);
    super.new(environment, test_name);
    down_delay    = new[env.num_ports];
    up_delay      = new[env.num_ports];
    asymmetry     = new[env.num_ports];
    wrap_lane     = new[env.num_ports + 1];
    lane_jitter   = 0.0;
    up_path       = PATH_RULE;
    fine_applied  = new[env.num_ports];
    worst_spread  = 0.0;
    marker_spread = 0.0;
    probe         = new(env.num_ports + 1);
    monitor.add(probe);
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  task write_reg(logic [11:0] addr, logic [31:0] data);
    bit ok;
    env.apb.write(addr, data, ok);
    void'(check(ok, $sformatf("APB write %03h = %08h", addr, data)));
  endtask

  task read_reg(logic [11:0] addr, output logic [31:0] data);
    bit ok;
    env.apb.read(addr, data, ok);
    void'(check(ok, $sformatf("APB read %03h", addr)));
  endtask

  function logic [11:0] port_reg(int port, int offset);
    return lane_reg(port, env.num_ports, offset);
  endfunction

  // ===========================================================================
  // Fibers
  // ===========================================================================

  // Same length both ways, each direction with its own skew in whole
  // interpolator steps, so that the asymmetry register holds it exactly
  function void set_link(int port, real meters, int down_steps, int up_steps);
    tx_fiber[port].set_length(meters, real'(down_steps) * T_STEP);
    rx_fiber[port].set_length(meters, real'(up_steps) * T_STEP);
    down_delay[port] = tx_fiber[port].delay;
    up_delay[port]   = rx_fiber[port].delay;
    asymmetry[port]  = down_steps - up_steps;
  endfunction

  // Random fibers of 1 m to 100 m with up to 40 steps of skew each way
  // (+skew_steps=<n> changes the bound). Port 0 gets 1 m and port 1 gets
  // 100 m, the two ends of the range.
  function void random_links();
    real meters;
    int  skew;
    skew = plusarg_int("skew_steps", 40);
    for (int p = 0; p < env.num_ports; p++) begin
      meters = 1.0 + real'($urandom_range(9900, 0)) / 100.0;
      if (p == 0) meters = 1.0;
      if (p == 1) meters = 100.0;
      set_link(p, meters, $urandom_range(2 * skew, 0) - skew, $urandom_range(2 * skew, 0) - skew);
    end
  endfunction

  // ===========================================================================
  // Lane phases predicted from the link delays
  // ===========================================================================

  function realtime wrap_time(realtime t);
    realtime result;
    result = t - T_CORE * $floor(t / T_CORE);
    if (result >= T_CORE) result -= T_CORE;
    return result;
  endfunction

  // Delay from r to the next core edge on a downstream lane at fine code 0.
  // The echo path runs through both serializers, both deserializers and the
  // endpoint's transmit phase; whole cycles drop out.
  function realtime port_phase(int port, int fine);
    return wrap_time(-(2.0 * D_SER + 2.0 * D_DES + real'(fine) * T_STEP +
                       env.endpoints[port].tx_phase + down_delay[port] + up_delay[port]));
  endfunction

  function realtime core_phase();
    return wrap_time(rise_time[core_cycle%RING]);
  endfunction

  function realtime upstream_phase();
    return wrap_time(core_phase() - env.parent.phase - rx_fiber[env.up_lane].delay - D_DES);
  endfunction

  // Fiber length of a port that puts its lane phase at the given value
  function void place_port_phase(int port, realtime target);
    realtime now;
    realtime shift;
    real     meters;
    set_link(port, 40.0, 0, 0);
    now    = port_phase(port, 0);
    shift  = wrap_time(now - target);
    meters = 40.0 + shift / (2.0 * PS_PER_METER);
    set_link(port, meters, 0, 0);
  endfunction

  // Parent launch phase that puts the upstream lane phase at the given value
  function void place_upstream_phase(realtime target);
    realtime launch;
    launch = wrap_time(core_phase() - rx_fiber[env.up_lane].delay - D_DES - target);
    env.parent.phase      = launch;
    env.parent.phase_next = launch;
  endfunction

  // ===========================================================================
  // Bring-up
  // ===========================================================================

  task bring_up(output bit ok);
    for (int lane = 0; lane <= env.num_ports; lane++) begin
      if (wrap_lane[lane]) serdes[lane].jitter = 15.0;
      else serdes[lane].jitter = lane_jitter;
    end
    env.parent.tag_frames = 1;
    env.start();
    env.wait_forwarding(env.all_ports(), 4, 40000, ok);
    if (!check(ok, "forwarding on every port after reset")) return;
    env.parent.tag_frames = 0;

    // Lanes that stay down fail the spread, so the run goes on without them
    env.wait_lanes_up(60000, ok);
    if (!check(ok, "every lane up after reset")) note_lanes();
    ok = 1;
  endtask

  task note_lanes();
    logic [31:0] status;
    string       text;
    text = "";
    for (int lane = 0; lane <= env.num_ports; lane++) begin
      read_reg(port_reg(lane, PORT_STATUS), status);
      text = {text, $sformatf(" %0d:%0d", lane, status[2:0])};
    end
    note($sformatf("%s: lane states%s", name, text));
  endtask

  // Averaged phase of every lane against the delay from r to the core edge
  task check_phases(string when, bit with_fine);
    logic [31:0] value;
    logic [31:0] eq;
    realtime     phi;
    int          expected;
    int          error;
    string       errors;
    errors = "";
    for (int lane = 0; lane <= env.num_ports; lane++) begin
      if (lane == env.up_lane) begin
        phi = upstream_phase();
      end else begin
        eq = '0;
        if (with_fine) begin
          if (core_cycle < fine_applied[lane] + FOLLOW_CYCLES)
            env.wait_cycles(fine_applied[lane] + FOLLOW_CYCLES - core_cycle);
          read_reg(port_reg(lane, CAL_PORT_EQ), eq);
        end
        phi = port_phase(lane, int'(eq[23:16]));
      end
      read_reg(port_reg(lane, PORT_PHASE), value);
      expected = int'(phi / T_CORE * real'(PHASE_FULL_SCALE) + 0.5) % PHASE_FULL_SCALE;
      error    = (int'(value[15:0]) - expected + PHASE_FULL_SCALE + PHASE_FULL_SCALE / 2)
                 % PHASE_FULL_SCALE - PHASE_FULL_SCALE / 2;
      errors = {errors, $sformatf(" %0d:%s%0.2f", lane, wrap_lane[lane] ? "w" : "", real'(error) / 256.0)};
      void'(check(value[PHASE_VALID] && error <= 512 && error >= -512,
                  $sformatf("%s: lane %0d phase %0.2f counts, expected %0.2f (%0.1f ps), valid %0d",
                            when, lane, real'(value[15:0]) / 256.0, real'(expected) / 256.0, phi,
                            value[PHASE_VALID])));
    end

    // Measured less expected, in counts, w marking lanes at the wrap
    note($sformatf("%s: phase errors%s", when, errors));
  endtask

  // ===========================================================================
  // Calibration through the registers
  // ===========================================================================

  task write_asymmetry();
    logic [31:0] value;
    for (int p = 0; p < env.num_ports; p++) begin
      // PORT_ASYM is in T/4096 units, sixteen per interpolator step
      write_reg(port_reg(p, CAL_PORT_ASYM), {16'h0, 16'(16 * asymmetry[p])});
      read_reg(port_reg(p, CAL_PORT_ASYM), value);
      void'(check(value == {16'h0, 16'(16 * asymmetry[p])},
                  $sformatf("port %0d PORT_ASYM reads %08h, written %0d", p, value, asymmetry[p])));
    end
  endtask

  task calibrate(output bit ok);
    logic [31:0] status;
    logic [31:0] irq_status;
    logic [63:0] ports;
    longint      waited;
    longint      limit;
    ports = env.all_ports();
    write_reg(CAL_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    write_reg(CAL_REG_PORTS_LO, ports[31:0]);
    write_reg(CAL_REG_PORTS_HI, {17'h0, ports[46:32]});
    read_reg(CAL_REG_CAL_TARGET, status);
    void'(check(status == 32'(CAL_TARGET_RESET), $sformatf("CAL_TARGET reads %0d", status)));
    write_reg(CAL_REG_CAL_CTRL, 32'h1);

    // Busy until every port is measured. The bound is the calibration time
    // at reset values (interface Section 9.6) with the longest final walk
    // and the move down from a code above 240 added, in core cycles.
    limit  = 2 * (16 * (104 + 5760 + 128 * longint'(env.num_ports)) + 104 + 127 * 1024 + 128 * 1024 + 7 * 1024);
    waited = 0;
    read_reg(CAL_REG_CAL_STATUS, status);
    void'(check(status[0], "CAL_STATUS busy after the start"));
    while (status[0] && waited < limit) begin
      env.wait_cycles(1000);
      waited += 1000;
      read_reg(CAL_REG_CAL_STATUS, status);
    end
    ok = check(!status[0], $sformatf("calibration done after %0d cycles", waited));
    read_reg(CAL_REG_IRQ_STATUS, irq_status);
    void'(check(irq_status[CAL_IRQ_CAL_DONE], "CAL_DONE raised"));
    void'(check(!irq_status[CAL_IRQ_CAL_ERROR], "no CAL_ERROR"));
    note($sformatf("%s: calibration took %0d cycles", name, waited));
  endtask

  // Scheduled updates land at least 64 frames after the request
  task wait_updates(output bit ok);
    logic [31:0] status;
    logic [31:0] irq_status;
    longint      waited;
    bit          pending;
    waited  = 0;
    pending = 1;
    foreach (fine_applied[p]) fine_applied[p] = -1;
    while (pending && waited < 20000) begin
      pending = 0;
      for (int p = 0; p < env.num_ports; p++) begin
        read_reg(port_reg(p, PORT_STATUS), status);
        if (status[CAL_STATUS_PENDING]) pending = 1;
        else if (fine_applied[p] < 0) fine_applied[p] = core_cycle;
      end
      if (pending) begin
        env.wait_cycles(200);
        waited += 200;
      end
    end
    ok = check(!pending, "every equalization update applied");
    read_reg(CAL_REG_IRQ_STATUS, irq_status);
    void'(check(irq_status[CAL_IRQ_EQ_DONE], "EQ_DONE raised"));
    void'(check(!irq_status[CAL_IRQ_EQ_CANCEL], "no update cancelled"));

    // A parity change makes the far end realign, so the lanes may relock
    env.wait_cycles(2000);
    env.wait_lanes_up(40000, ok);
    if (!check(ok, "every lane up after the updates")) note_lanes();
  endtask

  // ===========================================================================
  // Results in the registers
  // ===========================================================================

  function int to_steps(realtime t);
    return int'($floor(t / T_STEP + 0.5));
  endfunction

  task check_settings();
    logic [31:0] rtt;
    logic [31:0] oneway;
    logic [31:0] eq;
    int          want_rtt;
    int          want_oneway;
    int          want_eq;
    int          got_eq;
    for (int p = 0; p < env.num_ports; p++) begin
      read_reg(port_reg(p, CAL_PORT_RTT), rtt);
      read_reg(port_reg(p, CAL_PORT_ONEWAY), oneway);
      read_reg(port_reg(p, CAL_PORT_EQ), eq);
      want_rtt    = to_steps(2.0 * CAL_FIXED_ONE_WAY + down_delay[p] + up_delay[p]);
      want_oneway = to_steps(CAL_FIXED_ONE_WAY + down_delay[p]);
      want_eq     = CAL_TARGET_RESET - want_oneway;
      got_eq      = 512 * int'(eq[5:0]) + 256 * int'(eq[8]) + int'(eq[23:16]);
      note($sformatf("port %2d: %6.2f m, down %0.1f ps, up %0.1f ps, asym %4d, RTT %0d (%0d), one-way %0d (%0d), eq %0d/%0d/%0d = %0d (%0d)",
                     p, tx_fiber[p].meters, down_delay[p], up_delay[p], asymmetry[p], rtt[23:0], want_rtt, oneway[23:0],
                     want_oneway, eq[5:0], eq[8], eq[23:16], got_eq, want_eq));
      void'(check(int'(rtt[23:0]) - want_rtt <= 4 && want_rtt - int'(rtt[23:0]) <= 4,
                  $sformatf("port %0d: PORT_RTT %0d, expected %0d", p, rtt[23:0], want_rtt)));
      void'(check(int'(oneway[23:0]) - want_oneway <= 3 && want_oneway - int'(oneway[23:0]) <= 3,
                  $sformatf("port %0d: PORT_ONEWAY %0d, expected %0d", p, oneway[23:0], want_oneway)));
      void'(check(got_eq - want_eq <= 3 && want_eq - got_eq <= 3,
                  $sformatf("port %0d: PORT_EQ %08h is %0d steps, expected %0d", p, eq, got_eq, want_eq)));
    end
  endtask

  // ===========================================================================
  // Arrival at the endpoints
  // ===========================================================================

  // Tagged frames to every endpoint: word 0 arrival per frame, and the
  // latency of each copy at the pins, which must be 16 cycles plus 2D + P
  task measure_tags(int frames);
    realtime     first_seen[int];
    realtime     last_seen[int];
    int          seen_ports[int];
    longint      capture;
    logic [31:0] eq;
    int          delay[];
    int          code;
    int          bad_latency;
    real         spread;

    delay = new[env.num_ports];
    for (int p = 0; p < env.num_ports; p++) begin
      read_reg(port_reg(p, CAL_PORT_EQ), eq);
      delay[p] = 2 * int'(eq[5:0]) + int'(eq[8]);
    end
    begin
      int  state;
      real phase_ps;
      bit  valid;
      env.read_lane(env.up_lane, up_path, state, phase_ps, valid);
    end

    // Tag window
    foreach (env.endpoints[p]) env.endpoints[p].commands.delete();
    probe.clear();
    probe.active          = 1;
    env.parent.tag        = 0;
    env.parent.tag_mask   = 8'hFF;
    env.parent.tag_frames = 1;
    env.wait_cycles(2 * frames);
    env.parent.tag_frames = 0;
    env.wait_cycles(600);
    probe.active = 0;

    // Spread per frame over the endpoints
    foreach (env.endpoints[p]) begin
      foreach (env.endpoints[p].commands[i]) begin
        if (env.endpoints[p].commands[i].position != 0) continue;
        if (env.endpoints[p].commands[i].command.code < CMD_GENERIC) continue;
        code = int'(env.endpoints[p].commands[i].command.code);
        if (!first_seen.exists(code) || env.endpoints[p].commands[i].t_word0 < first_seen[code])
          first_seen[code] = env.endpoints[p].commands[i].t_word0;
        if (!last_seen.exists(code) || env.endpoints[p].commands[i].t_word0 > last_seen[code])
          last_seen[code] = env.endpoints[p].commands[i].t_word0;
        seen_ports[code] = seen_ports.exists(code) ? seen_ports[code] + 1 : 1;
      end
    end
    report_offsets(first_seen);
    frames_measured = 0;
    foreach (first_seen[index]) begin
      if (seen_ports[index] != env.num_ports) continue;
      spread = last_seen[index] - first_seen[index];
      if (spread > worst_spread) worst_spread = spread;
      frames_measured++;
    end
    void'(check(frames_measured >= frames / 2,
                $sformatf("%0d tagged frames reached every endpoint", frames_measured)));

    // Latency of each copy. The falling edge of the current cycle must have
    // passed for a falling-edge capture to be found.
    @(negedge env.bus.clk_core);
    bad_latency = 0;
    foreach (probe.up_r[index]) begin
      capture = capture_cycle(probe.up_r[index], up_path);
      for (int p = 0; p < env.num_ports; p++) begin
        if (!probe.tx_cycle[p].exists(index)) begin
          bad_latency++;
          continue;
        end
        if (probe.tx_cycle[p][index] - capture != longint'(HUB_LATENCY + delay[p])) begin
          if (bad_latency < 5) begin
            note($sformatf("port %0d: frame %02h left %0d cycles after capture, expected %0d", p,
                           index, probe.tx_cycle[p][index] - capture, HUB_LATENCY + delay[p]));
          end
          bad_latency++;
        end
      end
    end
    void'(check(probe.up_r.size() > 0, "tagged upstream frames seen at the hub"));
    void'(check(bad_latency == 0,
                $sformatf("%0d copies off 16 cycles plus equalization", bad_latency)));
  endtask

  // Mean arrival of each port against the earliest arrival of the frame
  function void report_offsets(realtime first_seen[int]);
    real sum;
    int  samples;
    int  code;
    foreach (env.endpoints[p]) begin
      sum     = 0.0;
      samples = 0;
      foreach (env.endpoints[p].commands[i]) begin
        code = int'(env.endpoints[p].commands[i].command.code);
        if (env.endpoints[p].commands[i].position != 0 || code < CMD_GENERIC) continue;
        sum += env.endpoints[p].commands[i].t_word0 - first_seen[code];
        samples++;
      end
      note($sformatf("port %2d: %0d frames, mean arrival %0.1f ps after the earliest", p, samples,
                     samples > 0 ? sum / samples : 0.0));
    end
  endfunction

  // The next time message at every endpoint: the frame marker
  task measure_marker();
    int      seen_before[];
    longint  waited;
    bit      all_new;
    longint  count;
    realtime low;
    realtime high;
    bit      same_count;
    seen_before = new[env.num_ports];
    foreach (env.endpoints[p]) seen_before[p] = env.endpoints[p].time_messages.size();
    waited  = 0;
    all_new = 0;
    // A time message leaves every 8,192 frames (16,384 cycles)
    while (!all_new && waited < 32768) begin
      env.wait_cycles(100);
      waited += 100;
      all_new = 1;
      foreach (env.endpoints[p]) if (env.endpoints[p].time_messages.size() <= seen_before[p]) all_new = 0;
    end
    if (!check(all_new, "a frame marker reached every endpoint")) return;
    count      = env.endpoints[0].time_messages[seen_before[0]];
    same_count = 1;
    low        = env.endpoints[0].time_arrivals[seen_before[0]];
    high       = low;
    foreach (env.endpoints[p]) begin
      if (env.endpoints[p].time_messages[seen_before[p]] != count) same_count = 0;
      if (env.endpoints[p].time_arrivals[seen_before[p]] < low) low = env.endpoints[p].time_arrivals[seen_before[p]];
      if (env.endpoints[p].time_arrivals[seen_before[p]] > high) high = env.endpoints[p].time_arrivals[seen_before[p]];
    end
    void'(check(same_count, $sformatf("every endpoint got the marker of frame %0h", count)));
    marker_spread = high - low;
    if (marker_spread > worst_spread) worst_spread = marker_spread;
    note($sformatf("%s: marker of frame %0h, spread %0.1f ps", name, count, marker_spread));
  endtask

  function void report_spread();
    $display("cal_spread_ps = %0.1f", worst_spread);
    void'(check(worst_spread <= CAL_SPREAD_LIMIT,
                $sformatf("arrival spread %0.1f ps over %0d frames and one marker, limit %0.0f ps",
                          worst_spread, frames_measured, CAL_SPREAD_LIMIT)));
  endfunction

  // ===========================================================================
  // Whole run
  // ===========================================================================

  task calibrate_and_measure();
    bit ok;
    bring_up(ok);
    if (!ok) return;
    check_phases("before calibration", 0);
    write_asymmetry();
    calibrate(ok);
    if (!ok) return;
    wait_updates(ok);
    check_settings();
    check_phases("after calibration", 1);
    measure_tags(200);
    measure_marker();
    report_spread();
  endtask

endclass
