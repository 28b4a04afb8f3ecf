// =============================================================================
// nsk_cal_tb.sv : calibration unit testbench against an echo model
// =============================================================================

`timescale 1ps / 1fs

module nsk_cal_tb;
  import nsk_pkg::*;

  // verilog_format: off
  localparam int  NUM_PORTS   = 11;
  localparam int  NUM_DOMAINS = 4;
  localparam int  NUM_LANES   = NUM_PORTS + 1;
  localparam real PERIOD      = 12500.0;
  localparam real STEP_PS     = PERIOD / 256.0;
  localparam real COUNT_PS    = PERIOD / 239.0;
  localparam real PS_PER_M    = 4900.0;
  localparam int  TARGET      = 12000;
  localparam int  UPDATE_GAP  = 96;
  localparam int  WATCHDOG    = 2_000_000;
  localparam real SPREAD_PS   = 100.0;
  // verilog_format: on

  // ===========================================================================
  // Clock, reset and interfaces
  // ===========================================================================

  logic clk_core = 1'b0;
  logic rst_core_n = 1'b0;

  always #(PERIOD / 2.0) clk_core = ~clk_core;

  nsk_cfg_if #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
  ) cfg ();

  nsk_stat_if #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
  ) stat ();

  nsk_phase_if #(.NUM_LANES(NUM_LANES)) phase ();
  nsk_dn_rx_if #(.NUM_PORTS(NUM_PORTS)) dn_rx ();
  nsk_time_if ftime ();
  nsk_member_if #(.NUM_PORTS(NUM_PORTS)) member ();
  nsk_echo_if #(.NUM_PORTS(NUM_PORTS)) echo ();
  nsk_eq_if #(.NUM_PORTS(NUM_PORTS)) eq ();
  nsk_phase_if #(.NUM_LANES(NUM_LANES)) measured ();

  nsk_cal #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
  ) dut (
    .clk_core  (clk_core),
    .rst_core_n(rst_core_n),
    .cfg       (cfg),
    .phase     (phase),
    .dn_rx     (dn_rx),
    .ftime     (ftime),
    .member    (member),
    .echo      (echo),
    .eq        (eq),
    .stat      (stat)
  );

  // ===========================================================================
  // Link model per port
  // ===========================================================================

  // Fiber delays in ps, far-end answer delay in ps and its report in T/256
  real    down_ps            [NUM_PORTS];
  real    up_ps              [NUM_PORTS];
  real    turn_ps            [NUM_PORTS];
  int     turn_report        [NUM_PORTS];
  bit     silent             [NUM_PORTS];
  real    helper_skew = 0.0;
  real    ddmtd_noise = 0.0;
  bit     random_take = 1'b0;
  bit     crc_decoys = 1'b0;

  // Transmit lane settings
  int     depth              [NUM_PORTS];
  int     parity             [NUM_PORTS];
  int     fine               [NUM_PORTS];
  bit     pending            [NUM_PORTS];
  longint pend_frame         [NUM_PORTS];
  int     pend_depth         [NUM_PORTS];
  int     pend_parity        [NUM_PORTS];
  int     pend_fine          [NUM_PORTS];

  // Pushes and echoes seen, per calibration run
  int     pushes             [NUM_PORTS];
  int     echoes             [NUM_PORTS];
  int     push_fine          [NUM_PORTS] [$];

  function automatic real gauss();
    real sum;
    sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'($urandom % 1_000_000) / 1_000_000.0;
    return sum - 6.0;
  endfunction

  function automatic real magnitude(input real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real wrap_period(input real value);
    while (value < 0.0) value += PERIOD;
    while (value >= PERIOD) value -= PERIOD;
    return value;
  endfunction

  // Upstream word 0 of port p arrives at this time modulo T, because the far
  // end transmits on the clock it recovers from the downstream link
  function automatic real arrival_phase(input int p);
    return wrap_period(real'(fine[p]) * STEP_PS + down_ps[p] + turn_ps[p] + up_ps[p]);
  endfunction

  // True delay from the rx_clk edge to the next core edge, in counts
  function automatic real true_phase(input int p);
    return wrap_period(-arrival_phase(p)) / COUNT_PS;
  endfunction

  // DDMTD block result: sixteen quantized timestamp differences, each taken
  // within half a period of the first, averaged and wrapped into one period
  function automatic real ddmtd_block(input int p);
    real sum;
    real lane_time;
    int  stamp;
    int  first;
    int  value;
    sum   = 0.0;
    first = 0;
    for (int i = 0; i < 16; i++) begin
      lane_time = arrival_phase(p) / COUNT_PS + ddmtd_noise * gauss();
      stamp     = int'($ceil(lane_time - helper_skew));
      value     = ((0 - stamp) % 239 + 239) % 239;
      if (i == 0) first = value;
      if (value - first > 119) value -= 239;
      if (first - value > 119) value += 239;
      sum += real'(value);
    end
    sum = sum / 16.0;
    while (sum < 0.0) sum += 239.0;
    while (sum >= 239.0) sum -= 239.0;
    return sum;
  endfunction

  // ===========================================================================
  // DDMTD unit on modeled receive clocks
  // ===========================================================================

  // The first core rising edge is at half a period, and the model counts
  // time from core edges
  localparam real CORE_EDGE0 = PERIOD / 2.0;
  localparam real HELPER_PERIOD = PERIOD * 240.0 / 239.0;

  bit                   use_ddmtd = 1'b0;
  real                  clock_jitter = 0.0;
  logic                 clk_helper = 1'b0;
  logic                 rst_helper_n = 1'b0;
  logic [NUM_LANES-1:0] rx_clk = '0;

  // These clocks run only while the DDMTD unit is in use, to keep the
  // other cases fast. Helper edges sit on an absolute grid. The helper clock
  // also runs while rst_helper_n is low, because the helper reset is
  // synchronous and the samplers keep their initial values until it has
  // been low at a rising edge.
  initial begin
    real k;
    forever begin
      if (!use_ddmtd && rst_helper_n) wait (use_ddmtd || !rst_helper_n);
      k = $ceil(($realtime - 1234.5) / HELPER_PERIOD);
      if (k * HELPER_PERIOD + 1234.5 <= $realtime) k += 1.0;
      #(k * HELPER_PERIOD + 1234.5 - $realtime) clk_helper = 1'b1;
      #(HELPER_PERIOD / 2.0) clk_helper = 1'b0;
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_rx_clk
    initial begin
      real t;
      real base;
      #1;
      forever begin
        if (!use_ddmtd) wait (use_ddmtd);
        base = CORE_EDGE0 + (l < NUM_PORTS ? arrival_phase(l) : 4000.0);
        t    = base + $ceil(($realtime - base) / PERIOD) * PERIOD + clock_jitter * gauss();
        while (t <= $realtime) t += PERIOD;
        #(t - $realtime) rx_clk[l] = 1'b1;
        #(PERIOD / 2.0) rx_clk[l] = 1'b0;
      end
    end
  end

  nsk_ddmtd #(
    .NUM_LANES(NUM_LANES)
  ) u_ddmtd (
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .clk_helper  (clk_helper),
    .rst_helper_n(rst_helper_n),
    .rx_clk      (rx_clk),
    .cfg         (cfg),
    .phase       (measured)
  );

  // ===========================================================================
  // Frame timing, arbiter and transmit lane models
  // ===========================================================================

  // cycle numbers the core cycle that starts at the current rising edge;
  // everything driven at that edge is seen by the design during that cycle
  longint cycle = 0;
  longint frame = 0;
  int     errors = 0;

  int     echo_port = -1;
  int     echo_id = 0;
  longint launch_cycle = -1;
  longint reply_cycle = -1;
  longint decoy_cycle = -1;
  int     reply_offset = 0;
  int     update_timer      [NUM_LANES];
  real    block_value       [NUM_LANES];
  logic   was_sel = 1'b0;

  always @(posedge clk_core) begin
    cycle = cycle + 1;
    frame = 1000 + cycle / 2;

    // Frame phase and selector cycle
    ftime.sel         <= cycle[0];
    ftime.phase       <= cycle[0];
    ftime.frame_count <= FRAME_COUNT_W'(frame);

    // Scheduled updates, applied in the selector cycle of their frame
    eq.done           <= '0;
    eq.cancel         <= '0;
    eq.step           <= '0;
    if (eq.push && rst_core_n) begin
      int p;
      p = int'(eq.push_port);
      pushes[p]++;

      // Calibration pushes 104 frames ahead of the frame it saw, one cycle
      // earlier; the bench's software pushes are 200 frames ahead
      if (longint'(eq.frame) - frame < 103 ||
          (longint'(eq.frame) - frame > 104 && longint'(eq.frame) - frame < 190)) begin
        $display("ERROR: push to port %0d %0d frames ahead", p, longint'(eq.frame) - frame);
        errors++;
      end
      push_fine[p].push_back(int'(eq.fine));
      if (longint'(eq.frame) < frame + 64 || pending[p]) begin
        eq.cancel[p] <= 1'b1;
      end else begin
        pending[p]     = 1'b1;
        pend_frame[p]  = longint'(eq.frame);
        pend_depth[p]  = int'(eq.depth);
        pend_parity[p] = int'(eq.parity);
        pend_fine[p]   = int'(eq.fine);
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (pending[p] && cycle[0] && frame >= pend_frame[p]) begin
        pending[p] = 1'b0;
        if (fine[p] != pend_fine[p]) eq.step[p] <= 1'b1;
        depth[p]   = pend_depth[p];
        parity[p]  = pend_parity[p];
        fine[p]    = pend_fine[p];
        eq.done[p] <= 1'b1;
      end
      eq.applied_depth[p]  <= EQ_DEPTH_W'(depth[p]);
      eq.applied_parity[p] <= parity[p][0];
      eq.applied_fine[p]   <= FINE_W'(fine[p]);
    end

    // An echo request seen in a selector cycle goes into that frame. Word 0
    // leaves three cycles later plus the equalization delay.
    echo.req_taken <= 1'b0;
    echo.launch    <= '0;
    if (rst_core_n && echo.req_valid && was_sel && echo_port < 0 &&
        (!random_take || $urandom % 2 == 0)) begin
      int p;
      p = int'(echo.req_port);
      echo.req_taken <= 1'b1;
      echo_port    = p;
      echo_id      = int'(echo.req_id);
      launch_cycle = (cycle - 1) + 3 + 2 * depth[p] + parity[p];
      reply_cycle  = -1;
      decoy_cycle  = -1;
    end
    was_sel = cycle[0];

    // Launch, far end and the hub capture by the two-path rule
    if (echo_port >= 0 && cycle == launch_cycle) begin
      int  p;
      real t_launch;
      real t_arrive;
      real first_fall;
      real capture;
      real q;
      bit  fall_path;
      bit  late;
      p = echo_port;
      echo.launch[p]      <= 1'b1;
      echo.launch_fine[p] <= FINE_W'(fine[p]);
      echoes[p]++;
      t_launch  = real'(launch_cycle) * PERIOD + real'(fine[p]) * STEP_PS;
      t_arrive  = t_launch + down_ps[p] + turn_ps[p] + up_ps[p];
      q         = real'(phase.phase[p]) / 256.0;
      fall_path = q < 59.75 || q >= 179.25;
      late      = fall_path && q < 119.5;
      if (!fall_path) begin
        capture = $ceil(t_arrive / PERIOD) * PERIOD;
      end else begin
        first_fall = $ceil((t_arrive - PERIOD / 2.0) / PERIOD) * PERIOD + PERIOD / 2.0;
        capture    = $ceil(first_fall / PERIOD) * PERIOD;
      end
      reply_cycle  = longint'($floor(capture / PERIOD + 0.5));
      reply_offset = int'($floor(q * 256.0 / 239.0 + 0.5)) + (late ? 256 : 0);
      if (crc_decoys && $urandom % 2 == 0) decoy_cycle = reply_cycle - 4;
      if (silent[p]) begin
        reply_cycle = -1;
        decoy_cycle = -1;
        echo_port   = -1;
      end
    end

    // Received frames: idle in every frame, the reply in its own frame
    dn_rx.eof    <= '0;
    dn_rx.sof    <= '0;
    dn_rx.crc_ok <= '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      dn_rx.frame[p] <= '0;
    end
    if (cycle[0]) begin
      dn_rx.eof    <= '1;
      dn_rx.crc_ok <= '1;
    end
    if (echo_port >= 0 && (cycle == reply_cycle || cycle == decoy_cycle)) begin
      dn_rx.sof[echo_port] <= 1'b1;
    end
    if (echo_port >= 0 && (cycle == reply_cycle + 1 || cycle == decoy_cycle + 1)) begin
      up_frame_t reply;
      reply         = '0;
      reply.kind    = UP_KIND_ECHO_REPLY;
      reply.payload = {ECHO_ID_W'(echo_id), ECHO_TURN_W'(turn_report[echo_port])};
      dn_rx.eof[echo_port]        <= 1'b1;
      dn_rx.crc_ok[echo_port]     <= cycle == reply_cycle + 1;
      dn_rx.frame[echo_port]      <= reply;
      dn_rx.cap_offset[echo_port] <= 10'(reply_offset);
      if (cycle == reply_cycle + 1) begin
        echo_port = -1;
      end
    end

    // Averaged phases, from the DDMTD unit or from the model. In the model
    // each update reports the block that ended at the previous update, so a
    // change shows only from the second update on.
    phase.update <= '0;
    for (int l = 0; l < NUM_PORTS; l++) begin
      if (use_ddmtd) begin
        phase.phase[l]  <= measured.phase[l];
        phase.valid[l]  <= measured.valid[l];
        phase.update[l] <= measured.update[l];
      end else if (update_timer[l] == 0) begin
        update_timer[l] = UPDATE_GAP + l;
        phase.phase[l]  <= PHASE_W'(int'($floor(block_value[l] * 256.0 + 0.5)));
        phase.valid[l]  <= 1'b1;
        phase.update[l] <= 1'b1;
        block_value[l] = ddmtd_block(l);
      end else begin
        update_timer[l]--;
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int                    cal_errors        [NUM_PORTS];
  int                    done_pulses = 0;
  logic                  held_valid = 1'b0;
  logic [PORT_IDX_W-1:0] held_port = '0;

  always @(posedge clk_core) begin
    if (rst_core_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (stat.cal_error[p]) cal_errors[p]++;
      end
      if (stat.cal_done) done_pulses++;
      if (echo.req_valid && held_valid && echo.req_port != held_port) begin
        $display("ERROR: echo request port changed while held");
        errors++;
      end
      held_valid = echo.req_valid && !echo.req_taken;
      held_port  = echo.req_port;
    end
  end

  int cycles_run = 0;

  always @(posedge clk_core) begin
    cycles_run++;
    if (cycles_run > WATCHDOG) begin
      $display("ERROR: watchdog after %0d core cycles", cycles_run);
      $display("cal: 0 passed, 1 failed");
      $fatal(1);
    end
  end

  // ===========================================================================
  // Upsets of one voted copy
  // ===========================================================================

  int upsets_seen      = 0;
  int stat_upsets_seen = 0;

  always @(posedge clk_core) begin
    if (rst_core_n && dut.upset) upsets_seen++;
    if (rst_core_n && stat.cal_upset) stat_upsets_seen++;
    if (rst_core_n && stat.cal_upset_fatal) begin
      $display("ERROR: uncorrectable upset reported for a single copy");
      errors++;
    end
  end

  // Voted registers of the unit, looked up by path in the upset registry
  localparam int NUM_VOTED = 4;

  const string voted_names[NUM_VOTED] = '{"u_sequencer", "u_ports.u_selected", "u_ports.u_wait_done",
                                           "u_ports.u_echo_timeout"};
  int          voted_index[NUM_VOTED];

  initial begin
    #1;
    foreach (voted_names[i]) begin
      voted_index[i] = nsk_upset_pkg::registry::find({"nsk_cal_tb.dut.", voted_names[i]});
      if (voted_index[i] < 0) begin
        $display("ERROR: %s is not in the upset registry", voted_names[i]);
        errors++;
      end
    end
  end

  // Every bit of one copy is queued just after a rising edge. The hook
  // inverts them at the falling edge and the vote rewrites them at the next
  // rising edge, as for a flipped flop.
  task automatic upset_copy(input int voted, input nsk_upset_pkg::copy_e copy);
    int index;
    bit queued;
    index  = voted_index[voted];
    queued = index >= 0;
    @(posedge clk_core);
    #1;
    for (int b = 0; queued && b < nsk_upset_pkg::registry::width(index); b++) begin
      queued &= nsk_upset_pkg::registry::flip(index, copy, b);
    end
    if (!queued) begin
      $display("ERROR: upset of %s copy %0d not queued", voted_names[voted], int'(copy));
      errors++;
    end
  endtask

  // ===========================================================================
  // Test steps
  // ===========================================================================

  int  passed = 0;
  int  failed = 0;
  real spread = 0.0;
  int  case_errors = 0;

  task automatic close_case(input string name);
    if (errors == case_errors) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - case_errors);
    end
    case_errors = errors;
  endtask

  task automatic setup_links(input bit extremes);
    for (int p = 0; p < NUM_PORTS; p++) begin
      real meters;
      real asym;
      meters = 1.0 + real'($urandom % 99_000) / 1000.0;
      if (extremes && p == 0) meters = 1.0;
      if (extremes && p == 1) meters = 100.0;
      asym             = real'(int'($urandom % 401) - 200);
      down_ps[p]       = meters * PS_PER_M + asym / 2.0 + 3000.0;
      up_ps[p]         = meters * PS_PER_M - asym / 2.0 + 3000.0;
      cfg.port[p].asym = 16'(int'($floor(asym * 16.0 / STEP_PS + 0.5)));
      turn_ps[p]       = real'(16 + $urandom % 3) * PERIOD + PERIOD / 4.0 + real'($urandom % 12500);
      turn_report[p]   = int'($floor(turn_ps[p] / STEP_PS + 0.5));
      silent[p]        = 1'b0;
    end
  endtask

  task automatic start_cal(input logic [NUM_PORTS-1:0] ports);
    for (int p = 0; p < NUM_PORTS; p++) begin
      pushes[p]     = 0;
      echoes[p]     = 0;
      cal_errors[p] = 0;
      push_fine[p].delete();
    end
    done_pulses = 0;
    @(negedge clk_core);
    cfg.cal_ports = ports;
    cfg.cal_start = 1'b1;
    @(negedge clk_core);
    cfg.cal_start = 1'b0;
  endtask

  task automatic wait_done();
    int guard;
    guard = 0;
    @(negedge clk_core);
    while (!stat.cal_done && guard < 400_000) begin
      @(negedge clk_core);
      guard++;
    end
    if (!stat.cal_done) begin
      $display("ERROR: calibration did not finish");
      errors++;
    end
    repeat (2) @(negedge clk_core);
    if (stat.cal_busy) begin
      $display("ERROR: cal_busy after cal_done");
      errors++;
    end
  endtask

  // Frame-marker arrival at every endpoint, relative to the target
  task automatic check_results(input logic [NUM_PORTS-1:0] ports, input logic [NUM_PORTS-1:0] bad);
    real earliest;
    real latest;
    earliest = 1.0e12;
    latest   = -1.0e12;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!ports[p]) continue;
      if (bad[p]) begin
        if (cal_errors[p] == 0) begin
          $display("ERROR: port %0d failure not reported", p);
          errors++;
        end
        continue;
      end
      if (cal_errors[p] != 0) begin
        $display("ERROR: port %0d reported an error", p);
        errors++;
        continue;
      end
      if (echoes[p] != 16 || pushes[p] != 17) begin
        $display("ERROR: port %0d had %0d echoes and %0d pushes", p, echoes[p], pushes[p]);
        errors++;
        continue;
      end
      for (int k = 1; k < 16; k++) begin
        if (push_fine[p][k] != push_fine[p][0] + k) begin
          $display("ERROR: port %0d step %0d fine %0d", p, k, push_fine[p][k]);
          errors++;
        end
      end
      begin
        real arrival;
        real rtt_true;
        real oneway_true;
        arrival = real'(2 * depth[p] + parity[p]) * PERIOD + real'(fine[p]) * STEP_PS + down_ps[p];
        rtt_true = (down_ps[p] + up_ps[p]) / STEP_PS;
        oneway_true = down_ps[p] / STEP_PS;
        if (arrival < earliest) earliest = arrival;
        if (arrival > latest) latest = arrival;
        if (magnitude(
                real'(stat.cal_rtt[p]) - rtt_true
            ) > 2.0 || magnitude(
                real'(stat.cal_oneway[p]) - oneway_true
            ) > 2.0) begin
          $display("ERROR: port %0d rtt %0d (model %0.2f) oneway %0d (model %0.2f)", p,
                   stat.cal_rtt[p], rtt_true, stat.cal_oneway[p], oneway_true);
          errors++;
        end
        if (magnitude(arrival - real'(TARGET) * STEP_PS) > 2.0 * STEP_PS) begin
          $display("ERROR: port %0d arrival %0.1f ps from target", p,
                   arrival - real'(TARGET) * STEP_PS);
          errors++;
        end
      end
    end
    spread = latest - earliest;
    if (latest > earliest) begin
      $display("  endpoint arrival spread %0.1f ps", latest - earliest);
      if (latest - earliest > SPREAD_PS) begin
        $display("ERROR: spread %0.1f ps over %0.1f ps", latest - earliest, SPREAD_PS);
        errors++;
      end
    end
  endtask

  initial begin
    void'($urandom(32'd4242));
    cfg.glb               = '0;
    cfg.glb.cal_target    = RTT_W'(TARGET);
    cfg.port              = '{default: '0};
    cfg.dom               = '{default: '0};
    cfg.up_cap_force      = 1'b0;
    cfg.up_cap_force_fall = 1'b0;
    cfg.time_sync         = 1'b0;
    cfg.tq_push           = 1'b0;
    cfg.tq_entry          = '0;
    cfg.cal_start         = 1'b0;
    cfg.cal_ports         = '0;
    cfg.eq_push           = 1'b0;
    cfg.eq_port           = '0;
    cfg.eq_frame          = '0;
    cfg.eq_depth          = '0;
    cfg.eq_parity         = 1'b0;
    cfg.eq_fine           = '0;
    cfg.cap_reselect      = '0;
    member.active         = '1;
    for (int p = 0; p < NUM_PORTS; p++) member.dmask[p] = 8'h01;
    dn_rx.up      = '1;
    dn_rx.crc_err = '0;
    dn_rx.hdr_err = '0;
    dn_rx.relock  = '0;
    dn_rx.lost    = '0;
    phase.valid   = '0;
    phase.update  = '0;
    echo.launch   = '0;
    for (int l = 0; l < NUM_LANES; l++) begin
      phase.phase[l]  = '0;
      update_timer[l] = l * 7;
      block_value[l]  = 0.0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      depth[p]            = 0;
      parity[p]           = 0;
      fine[p]             = 0;
      pending[p]          = 1'b0;
      dn_rx.cap_offset[p] = '0;
      echo.launch_fine[p] = '0;
    end
    helper_skew = real'($urandom % 1000) / 1000.0;
    setup_links(1'b1);

    repeat (10) @(negedge clk_core);
    rst_core_n   = 1'b1;
    rst_helper_n = 1'b1;

    // Fibers of 1 m to 100 m, jitter-free DDMTD
    start_cal('1);
    wait_done();
    check_results('1, '0);
    close_case("fibers");

    // Again from the applied settings, with DDMTD jitter, arbiter delays and
    // echo replies that fail CRC
    ddmtd_noise = 0.3;
    random_take = 1'b1;
    crc_decoys  = 1'b1;
    setup_links(1'b0);
    start_cal('1);
    wait_done();
    check_results('1, '0);
    close_case("jitter");

    // Many random fiber sets, with and without jitter
    begin
      real worst;
      worst = 0.0;
      for (int n = 0; n < 16; n++) begin
        ddmtd_noise = (n % 2 == 0) ? 0.0 : 0.3;
        helper_skew = real'($urandom % 1000) / 1000.0;
        setup_links(n < 2);
        start_cal('1);
        wait_done();
        check_results('1, '0);
        if (spread > worst) worst = spread;
      end
      $display("  worst spread over 16 fiber sets %0.1f ps", worst);
    end
    close_case("random_fibers");

    // The DDMTD unit in place of the phase model, with clock jitter
    use_ddmtd    = 1'b1;
    clock_jitter = 8.0;
    ddmtd_noise  = 0.0;
    for (int n = 0; n < 3; n++) begin
      setup_links(n == 0);
      start_cal('1);
      wait_done();
      check_results('1, '0);
    end
    use_ddmtd    = 1'b0;
    clock_jitter = 0.0;
    close_case("with_ddmtd");

    // One far end silent
    setup_links(1'b0);
    silent[3] = 1'b1;
    start_cal(11'b111_1111_1111);
    wait_done();
    check_results('1, 11'b000_0000_1000);

    // The silent port leaves the calibration at its first lost echo: one
    // step-0 push, one echo, one error pulse and no final settings
    if (echoes[3] != 1 || pushes[3] != 1 || cal_errors[3] != 1) begin
      $display("ERROR: lost port 3 had %0d echoes, %0d pushes and %0d errors", echoes[3],
               pushes[3], cal_errors[3]);
      errors++;
    end
    close_case("echo_lost");

    // One copy of a voted register upset in every state the sequencer passes
    // through: the calibration ends with the same results
    setup_links(1'b0);
    begin
      int         upsets_before;
      int         injections_before;
      int         made;
      int         changes;
      int         guard;
      logic [3:0] last_state;
      bit         hit        [16];
      upsets_before     = upsets_seen;
      injections_before = nsk_upset_pkg::registry::single_injections;
      made              = 0;
      changes           = 0;
      guard             = 0;
      last_state        = 4'd0;
      hit               = '{default: 1'b0};
      start_cal('1);
      while (done_pulses == 0 && guard < 400_000) begin
        @(posedge clk_core);
        guard++;
        if (4'(dut.state) != last_state) begin
          last_state = 4'(dut.state);
          changes++;
          if (!hit[last_state] || changes % 97 == 0) begin
            hit[last_state] = 1'b1;
            upset_copy(made % NUM_VOTED, nsk_upset_pkg::copy_e'(made % 3));
            made++;
          end
        end
      end
      if (done_pulses == 0) begin
        $display("ERROR: calibration with upsets did not finish");
        errors++;
      end
      repeat (2) @(negedge clk_core);
      check_results('1, '0);
      if (nsk_upset_pkg::registry::single_injections - injections_before != made) begin
        $display("ERROR: %0d single-copy upsets applied by the hook, %0d made",
                 nsk_upset_pkg::registry::single_injections - injections_before, made);
        errors++;
      end
      if (made < 12 || upsets_seen - upsets_before != made) begin
        $display("ERROR: %0d upsets reported, %0d made", upsets_seen - upsets_before,
                 made);
        errors++;
      end
      // The stat pulse is registered, so the last one lands a cycle later
      repeat (2) @(negedge clk_core);
      if (stat_upsets_seen != upsets_seen) begin
        $display("ERROR: %0d upset pulses on stat, %0d in the unit", stat_upsets_seen,
                 upsets_seen);
        errors++;
      end
    end
    close_case("sequencer_upsets");

    // Target shorter than the longest one-way delay
    setup_links(1'b1);
    cfg.glb.cal_target = RTT_W'(7000);
    start_cal(11'b000_0000_0011);
    wait_done();
    if (cal_errors[1] == 0 || cal_errors[0] != 0) begin
      $display("ERROR: out-of-range result not reported on port 1 only");
      errors++;
    end
    cfg.glb.cal_target = RTT_W'(TARGET);
    close_case("out_of_range");

    // Software updates are forwarded, ahead of calibration pushes
    begin
      int pushes_earlier;
      pushes_earlier = pushes[5];
      start_cal(11'b000_0010_0000);
      repeat (3) @(negedge clk_core);
      cfg.eq_push   = 1'b1;
      cfg.eq_port   = PORT_IDX_W'(7);
      cfg.eq_frame  = FRAME_COUNT_W'(frame + 200);
      cfg.eq_depth  = EQ_DEPTH_W'(5);
      cfg.eq_parity = 1'b1;
      cfg.eq_fine   = FINE_W'(77);
      @(negedge clk_core);
      cfg.eq_push = 1'b0;
      if (!eq.push || eq.push_port != PORT_IDX_W'(7) || eq.depth != EQ_DEPTH_W'(5) ||
          !eq.parity || eq.fine != FINE_W'(77)) begin
        $display("ERROR: software update not forwarded");
        errors++;
      end
      wait_done();
      if (pushes[5] - pushes_earlier != 17) begin
        $display("ERROR: port 5 had %0d pushes", pushes[5] - pushes_earlier);
        errors++;
      end
    end
    close_case("eq_forward");

    // Core reset in mid calibration, then a start in the first cycle after it
    setup_links(1'b0);
    start_cal('1);
    repeat (3000) @(negedge clk_core);
    rst_core_n = 1'b0;
    repeat (5) @(negedge clk_core);
    echo_port = -1;
    for (int p = 0; p < NUM_PORTS; p++) pending[p] = 1'b0;
    rst_core_n = 1'b1;
    for (int p = 0; p < NUM_PORTS; p++) begin
      pushes[p]     = 0;
      echoes[p]     = 0;
      cal_errors[p] = 0;
      push_fine[p].delete();
    end
    cfg.cal_ports = '1;
    cfg.cal_start = 1'b1;
    @(negedge clk_core);
    cfg.cal_start = 1'b0;
    if (!stat.cal_busy) begin
      $display("ERROR: start in the first cycle after reset not taken");
      errors++;
    end
    wait_done();
    check_results('1, '0);
    close_case("core_reset");

    $display("cal: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
