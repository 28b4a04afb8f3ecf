// =============================================================================
// nsk_rx_lane_sim.sv : alignment properties run in simulation
// =============================================================================

`timescale 1ps / 1ps

module nsk_rx_lane_sim;
  import nsk_pkg::*;

  localparam int CORE_PERIOD  = 12500;
  localparam int PERIOD       = DDMTD_N * (1 << PHASE_FRAC_W);
  localparam int LOCK_CYCLES  = 4000;
  localparam int CHECK_FRAMES = 32;
  localparam int NUM_PHASES   = 4;
  localparam int UPDATE_GAP   = 8;

  // rx_clk leads clk_core by these fractions of a period, in percent: the
  // falling-edge path on the second and on the first core edge, and two
  // direct captures
  localparam int LEAD_PERCENT[NUM_PHASES] = '{15, 85, 50, 70};

  logic               clk_core = 1'b0;
  logic               rx_clk   = 1'b0;
  logic               rst_core_n;
  logic               phase_update;
  logic [PHASE_W-1:0] phase_start;
  logic [SUBCYCLE_W-1:0] sub_start;
  logic [6:0]         offset_start;
  int                 lead_ps  = CORE_PERIOD * LEAD_PERCENT[0] / 100;

  nsk_rx_lane_fv u_fv (
    .clk_core    (clk_core),
    .rx_clk      (rx_clk),
    .rst_core_n  (rst_core_n),
    .phase_update(phase_update),
    .phase_start (phase_start),
    .sub_start   (sub_start),
    .offset_start(offset_start),
    .lock_good   (8'd4),
    .loss_bad    (8'd4)
  );

  // ===========================================================================
  // Clocks
  // ===========================================================================

  // Both clocks come from one loop per period, so the rx_clk edge leads the
  // next clk_core edge by lead_ps. A delayed copy of clk_core does not work
  // here because this simulator samples the right-hand side after the delay.
  always begin
    fork
      begin
        clk_core = 1'b1;
        #(CORE_PERIOD / 2) clk_core = 1'b0;
      end
      #((CORE_PERIOD - lead_ps) % CORE_PERIOD) rx_clk = 1'b1;
      #((3 * CORE_PERIOD / 2 - lead_ps) % CORE_PERIOD) rx_clk = 1'b0;
      #(CORE_PERIOD);
    join
  end

  // ===========================================================================
  // Every offset at every phase
  // ===========================================================================

  int locks      = 0;
  int fall_locks = 0;
  int frames     = 0;
  int failures   = 0;

  initial begin
    rst_core_n   = 1'b0;
    phase_update = 1'b0;
    offset_start = '0;
    phase_start  = '0;
    sub_start    = '0;
    for (int p = 0; p < NUM_PHASES; p++) begin
      // Move the rx_clk edge while the lane is in reset
      @(negedge clk_core);
      lead_ps = CORE_PERIOD * LEAD_PERCENT[p] / 100;
      phase_start = PHASE_W'(PERIOD * LEAD_PERCENT[p] / 100);
      sub_start   = SUBCYCLE_W'(32'(phase_start) / DDMTD_N);
      for (int offset = 0; offset < FRAME_W; offset++) begin
        int waited;
        int seen;
        rst_core_n   = 1'b0;
        offset_start = 7'(offset);
        repeat (4) @(negedge clk_core);
        rst_core_n = 1'b1;

        waited = 0;
        while (!u_fv.rx.up && waited < LOCK_CYCLES) begin
          @(negedge clk_core);
          phase_update = (waited % UPDATE_GAP) == 0;
          waited++;
        end
        phase_update = 1'b0;
        if (!u_fv.rx.up) begin
          $display("FAIL nsk_rx_lane_sim: no lock at offset %0d, lead %0d%%", offset, LEAD_PERCENT[p]);
          failures++;
          continue;
        end
        locks++;
        if (u_fv.rx.cap_fall) fall_locks++;

        seen = 0;
        while (seen < CHECK_FRAMES) begin
          @(negedge clk_core);
          if (u_fv.rx.eof) seen++;
        end
        frames += seen;
      end
    end
    if (failures == 0 && fall_locks == 2 * FRAME_W && locks == NUM_PHASES * FRAME_W) begin
      $display("PASS nsk_rx_lane_sim: %0d locks (%0d on the falling-edge path), %0d frames checked",
               locks, fall_locks, frames);
    end else begin
      $display("FAIL nsk_rx_lane_sim: %0d locks, %0d on the falling-edge path, %0d failed",
               locks, fall_locks, failures);
    end
    $finish;
  end

endmodule
