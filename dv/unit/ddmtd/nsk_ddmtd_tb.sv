// =============================================================================
// nsk_ddmtd_tb.sv : DDMTD unit testbench against a clock-phase model
// =============================================================================

`timescale 1ps / 1fs

module nsk_ddmtd_tb;
  import nsk_pkg::*;

  // verilog_format: off
  localparam int  NUM_LANES     = LARGE_NUM_PORTS + 1;
  localparam real PERIOD        = 12500.0;
  localparam real HELPER_PERIOD = PERIOD * 240.0 / 239.0;
  localparam real COUNT_PS      = PERIOD / 239.0;
  localparam real BEAT_PS       = 239.0 * HELPER_PERIOD;
  localparam real TOLERANCE     = 1.0;
  localparam int  WATCHDOG      = 600_000;
  localparam int  BEAT_CYCLES   = 239;
  localparam int  BEAT_MARGIN   = 8;
  localparam real JUMP_TOL      = 9.5;
  // verilog_format: on

  // ===========================================================================
  // Clocks with phase and jitter
  // ===========================================================================

  logic                 clk_core = 1'b0;
  logic                 clk_helper = 1'b0;
  logic                 rst_core_n = 1'b0;
  logic                 rst_helper_n = 1'b0;
  logic [NUM_LANES-1:0] rx_clk = '0;

  real                  core_phase = 3100.0;
  real                  lane_phase          [NUM_LANES];
  real                  jitter_rms = 0.0;
  bit                   lane_stopped        [NUM_LANES];

  function automatic real gauss();
    real sum;
    sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'($urandom % 1_000_000) / 1_000_000.0;
    return sum - 6.0;
  endfunction

  function automatic real next_edge(input real phase_ps);
    real now;
    real k;
    real t;
    now = $realtime;
    k   = $ceil((now - phase_ps) / PERIOD);
    t   = phase_ps + k * PERIOD + jitter_rms * gauss();
    while (t <= now) t += PERIOD;
    return t;
  endfunction

  initial begin
    real t;
    forever begin
      t = next_edge(core_phase);
      #(t - $realtime) clk_core = 1'b1;
      #(PERIOD / 2.0) clk_core = 1'b0;
    end
  end

  // Helper edges are placed on an absolute grid so that no rounding piles up
  initial begin
    longint k;
    k = 1;
    forever begin
      #(k * HELPER_PERIOD - $realtime) clk_helper = 1'b1;
      #(HELPER_PERIOD / 2.0) clk_helper = 1'b0;
      k++;
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_rx_clk
    initial begin
      real t;
      #1;
      forever begin
        t = next_edge(lane_phase[l]);
        #(t - $realtime) rx_clk[l] = !lane_stopped[l];
        #(PERIOD / 2.0) rx_clk[l] = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Design under test
  // ===========================================================================

  nsk_cfg_if #(
    .NUM_PORTS  (NUM_LANES - 1),
    .NUM_DOMAINS(4)
  ) cfg ();

  nsk_phase_if #(.NUM_LANES(NUM_LANES)) phase ();

  nsk_ddmtd #(
    .NUM_LANES(NUM_LANES)
  ) dut (
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .clk_helper  (clk_helper),
    .rst_helper_n(rst_helper_n),
    .rx_clk      (rx_clk),
    .cfg         (cfg),
    .phase       (phase)
  );

  // ===========================================================================
  // Phase model and checks on every update
  // ===========================================================================

  real offset_counts = 0.0;
  int  skip                  [NUM_LANES];
  int  checked               [NUM_LANES];
  real last_update           [NUM_LANES];
  int  errors = 0;
  int  case_errors = 0;
  real min_interval = 1.0e12;
  real worst = 0.0;
  int  total_checks = 0;

  // Delay from the rx_clk rising edge to the next clk_core rising edge
  function automatic real model_counts(input int lane);
    real delay;
    delay = core_phase - lane_phase[lane];
    while (delay < 0.0) delay += PERIOD;
    while (delay >= PERIOD) delay -= PERIOD;
    delay = delay / COUNT_PS + offset_counts;
    while (delay >= 239.0) delay -= 239.0;
    return delay;
  endfunction

  function automatic real wrap_error(input real measured, input real expected);
    real difference;
    difference = measured - expected;
    while (difference > 119.5) difference -= 239.0;
    while (difference <= -119.5) difference += 239.0;
    return difference;
  endfunction

  always @(posedge clk_core) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      if (rst_core_n && phase.update[l]) begin
        real measured;
        real error;
        measured = real'(phase.phase[l]) / 256.0;
        if (!phase.valid[l]) begin
          $display("ERROR: lane %0d update without valid", l);
          errors++;
        end
        if (last_update[l] > 0.0 && $realtime - last_update[l] < min_interval) begin
          min_interval = $realtime - last_update[l];
        end
        last_update[l] = $realtime;
        if (skip[l] > 0) begin
          skip[l]--;
        end else begin
          error = wrap_error(measured, model_counts(l));
          checked[l]++;
          total_checks++;
          if (error > worst) worst = error;
          if (-error > worst) worst = -error;
          if (error > TOLERANCE || error < -TOLERANCE) begin
            $display("ERROR: lane %0d phase %0.3f model %0.3f at %0t", l, measured, model_counts(l
                     ), $time);
            errors++;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Cycle watchdog
  // ===========================================================================

  int cycles = 0;

  always @(posedge clk_core) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("ERROR: watchdog after %0d core cycles", cycles);
      $display("ddmtd: 0 passed, 1 failed");
      $fatal(1);
    end
  end

  // ===========================================================================
  // Edge spacing and samples at phase jumps
  // ===========================================================================

  // While jump_check is set, every edge the detector passes on must come at
  // least a beat period less the margin after the lane's previous one, and
  // every sample must match the lane's phase before or after its last jump.
  // Signals are read on the falling edge, half a cycle after they change.

  bit  jump_check = 1'b0;
  real prev_phase [NUM_LANES];
  int  edge_count [NUM_LANES];
  int  edge_total [NUM_LANES];
  int  sample_count[NUM_LANES];
  real worst_sample = 0.0;

  function automatic real counts_at(input real phase_ps);
    real delay;
    delay = core_phase - phase_ps;
    while (delay < 0.0) delay += PERIOD;
    while (delay >= PERIOD) delay -= PERIOD;
    return delay / COUNT_PS;
  endfunction

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_jump_check
    longint since_edge = 0;

    always @(negedge clk_helper) begin
      since_edge++;
      if (dut.g_lane[l].lane_edge) edge_total[l]++;
      if (jump_check && rst_helper_n && dut.g_lane[l].lane_edge) begin
        if (edge_count[l] > 0 && since_edge < longint'(BEAT_CYCLES - BEAT_MARGIN)) begin
          $display("ERROR: lane %0d edges %0d helper cycles apart at %0t", l, since_edge, $time);
          errors++;
        end
        if (dut.g_lane[l].send) begin
          $display("ERROR: lane %0d edge replaced a sample still crossing at %0t", l, $time);
          errors++;
        end
        edge_count[l]++;
        since_edge = 0;
      end
    end

    always @(negedge clk_core) begin
      if (jump_check && rst_core_n && dut.sample_valid[l]) begin
        real measured;
        real error_old;
        real error_new;
        real error;
        measured  = real'(dut.sample[l]) / 2.0;
        error_old = wrap_error(measured, counts_at(prev_phase[l]));
        error_new = wrap_error(measured, counts_at(lane_phase[l]));
        if (error_old < 0.0) error_old = -error_old;
        if (error_new < 0.0) error_new = -error_new;
        error = error_old < error_new ? error_old : error_new;
        if (error > worst_sample) worst_sample = error;
        if (error > JUMP_TOL) begin
          $display("ERROR: lane %0d sample %0.1f is %0.1f counts from phases %0.1f and %0.1f at %0t",
                   l, measured, error, counts_at(prev_phase[l]), counts_at(lane_phase[l]), $time);
          errors++;
        end
        sample_count[l]++;
      end
    end
  end

  // Each lane jumps at its own random points of the beat, three to six beats
  // apart, so that a sample follows at most one jump. A third of the jumps
  // are small, as bitslips and equalization steps are. Another third come
  // just after an edge and move the edge 32 to 54 counts later, which gives
  // a second edge soon after the first, as at a relock.
  int jumps_done = 0;

  task automatic jump_lane(input int lane, input int jumps);
    for (int n = 0; n < jumps; n++) begin
      real step;
      int  kind;
      int  edges;
      int  delay;
      #((3.0 + real'($urandom % 3000) / 1000.0) * BEAT_PS);
      kind = $urandom % 3;
      if (kind == 0) begin
        step = real'(1 + $urandom % 24) * COUNT_PS;
        if ($urandom % 2 == 0) step = -step;
      end else if (kind == 1) begin
        edges = edge_total[lane];
        delay = $urandom % 8;
        wait (edge_total[lane] != edges);
        repeat (delay) @(negedge clk_helper);
        step = real'(32 + delay + $urandom % 16) * COUNT_PS;
      end else begin
        step = real'($urandom % 100_000) / 100_000.0 * PERIOD;
      end
      prev_phase[lane] = lane_phase[lane];
      lane_phase[lane] = lane_phase[lane] + step;
      while (lane_phase[lane] < 0.0) lane_phase[lane] += PERIOD;
      while (lane_phase[lane] >= PERIOD) lane_phase[lane] -= PERIOD;
    end
    #(3.0 * BEAT_PS);
    prev_phase[lane] = lane_phase[lane];
    jumps_done++;
  endtask

  bit jump_start = 1'b0;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_jump
    initial begin
      wait (jump_start);
      jump_lane(l, 25);
    end
  end

  // ===========================================================================
  // Test steps
  // ===========================================================================

  int passed = 0;
  int failed = 0;

  task automatic set_phase(input int lane, input real delay_counts);
    real value;
    value = core_phase - delay_counts * COUNT_PS;
    while (value < 0.0) value += PERIOD;
    lane_phase[lane] = value;
    skip[lane]       = 1;
    checked[lane]    = 0;
  endtask

  task automatic wait_beats(input int beats);
    #(real'(beats) * BEAT_PS);
  endtask

  // Every lane must have been checked at least once since its phase was set
  task automatic close_case(input string name);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (checked[l] == 0) begin
        $display("ERROR: %s lane %0d never checked", name, l);
        errors++;
      end
    end
    if (errors == case_errors) begin
      passed++;
      $display("PASS %s (%0d results checked, worst error %0.3f counts)", name, total_checks,
               worst);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - case_errors);
    end
    case_errors  = errors;
    worst        = 0.0;
    total_checks = 0;
  endtask

  task automatic sweep_round(input int round, input int rounds);
    for (int l = 0; l < NUM_LANES; l++) begin
      set_phase(l, 239.0 * (real'(l) + real'(round) / real'(rounds)) / real'(NUM_LANES) + 0.37);
    end
    // Lanes 0 and 1 sit on both sides of the 0/239 wrap
    set_phase(0, 0.23 * real'(round) + 0.05);
    set_phase(1, 238.95 - 0.27 * real'(round));
    wait_beats(56);
  endtask

  initial begin
    void'($urandom(32'd20261220));
    cfg.glb               = '0;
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
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_phase[l]   = 0.0;
      lane_stopped[l] = 1'b0;
      skip[l]         = 1;
      checked[l]      = 0;
      last_update[l]  = 0.0;
    end

    #(20 * PERIOD);
    rst_core_n   = 1'b1;
    rst_helper_n = 1'b1;

    // Phases over the whole period, no jitter
    for (int r = 0; r < 4; r++) sweep_round(r, 4);
    close_case("sweep");

    // Jitter on every sampled clock
    jitter_rms   = 12.0;
    min_interval = 1.0e12;
    for (int r = 0; r < 2; r++) sweep_round(r * 2 + 1, 4);
    if (min_interval < 15.0 * BEAT_PS) begin
      $display("ERROR: updates %0.1f ns apart, deglitcher passed extra edges",
               min_interval / 1000.0);
      errors++;
    end
    close_case("jitter");
    jitter_rms           = 0.0;

    // Global offset added modulo 239
    cfg.glb.ddmtd_offset = PHASE_W'(200 * 256 + 128);
    offset_counts        = 200.5;
    sweep_round(2, 4);
    close_case("offset");
    cfg.glb.ddmtd_offset = '0;
    offset_counts        = 0.0;

    // Helper reset alone, many times, at random points
    for (int l = 0; l < NUM_LANES; l++) set_phase(l, 60.0 + 10.0 * real'(l) + 0.4);
    wait_beats(40);
    for (int n = 0; n < 40; n++) begin
      logic [NUM_LANES-1:0] valid_before;
      logic [  PHASE_W-1:0] value_before [NUM_LANES];
      #(real'($urandom % 239) * HELPER_PERIOD);
      @(posedge clk_helper);
      valid_before = phase.valid;
      for (int l = 0; l < NUM_LANES; l++) value_before[l] = phase.phase[l];
      rst_helper_n = 1'b0;
      repeat (1 + $urandom % 300) @(posedge clk_helper);
      if (phase.valid != valid_before) begin
        $display("ERROR: helper reset changed valid %b -> %b", valid_before, phase.valid);
        errors++;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (phase.phase[l] != value_before[l]) begin
          $display("ERROR: helper reset changed lane %0d phase", l);
          errors++;
        end
      end
      rst_helper_n = 1'b1;
      wait_beats(2 + $urandom % 6);
    end
    wait_beats(40);
    close_case("helper_reset");

    // A stopped receive clock gives no samples and the average is held
    begin
      logic [PHASE_W-1:0] held;
      int                 updates;
      held            = phase.phase[3];
      lane_stopped[3] = 1'b1;
      updates         = 0;
      repeat (int'(40.0 * BEAT_PS / PERIOD)) begin
        @(posedge clk_core);
        if (phase.update[3]) updates++;
      end
      if (updates > 1 || phase.phase[3] != held || !phase.valid[3]) begin
        $display("ERROR: stopped lane 3 updated %0d times", updates);
        errors++;
      end
      lane_stopped[3] = 1'b0;
      set_phase(3, 200.4);
      wait_beats(56);
    end
    close_case("clock_stop");

    // Core reset alone clears the averages, then they return
    @(posedge clk_core);
    rst_core_n = 1'b0;
    repeat (3) @(posedge clk_core);
    if (phase.valid != '0) begin
      $display("ERROR: valid not cleared by core reset");
      errors++;
    end
    repeat (20) @(posedge clk_core);
    rst_core_n = 1'b1;
    for (int l = 0; l < NUM_LANES; l++) begin
      skip[l]    = 0;
      checked[l] = 0;
    end
    wait_beats(40);
    if (phase.valid != '1) begin
      $display("ERROR: valid not back after core reset: %b", phase.valid);
      errors++;
    end
    close_case("core_reset");

    // Phase jumps at random points of the beat on every lane
    for (int l = 0; l < NUM_LANES; l++) begin
      set_phase(l, 239.0 * real'(l) / real'(NUM_LANES) + 0.37);
      prev_phase[l] = lane_phase[l];
    end
    wait_beats(40);
    for (int l = 0; l < NUM_LANES; l++) begin
      skip[l]         = 1_000_000;
      edge_count[l]   = 0;
      sample_count[l] = 0;
    end
    jump_check = 1'b1;
    jumps_done = 0;
    jump_start = 1'b1;
    wait (jumps_done == NUM_LANES);

    // After the last jump every beat must give a sample again, and averages
    // from the third on must match the model
    for (int l = 0; l < NUM_LANES; l++) begin
      skip[l]         = 2;
      checked[l]      = 0;
      sample_count[l] = 0;
    end
    wait_beats(56);
    for (int l = 0; l < NUM_LANES; l++) begin
      if (sample_count[l] < 55) begin
        $display("ERROR: lane %0d gave %0d samples in 56 beats after the jumps", l,
                 sample_count[l]);
        errors++;
      end
    end
    jump_check = 1'b0;
    $display("phase_jump: %0d jumps, worst sample %0.2f counts from the nearer phase",
             25 * NUM_LANES, worst_sample);
    close_case("phase_jump");

    $display("ddmtd: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
