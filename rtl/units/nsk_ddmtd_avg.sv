// =============================================================================
// nsk_ddmtd_avg.sv : shared DDMTD averaging engine in the core domain
// =============================================================================

module nsk_ddmtd_avg
  import nsk_pkg::*;
#(
  parameter  int NUM_LANES  = nsk_pkg::LARGE_NUM_PORTS + 1,
  parameter  int BLOCK_LOG2 = 4,
  localparam int SAMPLE_W   = DDMTD_COUNT_W + 1
) (
  input  logic                 clk_core,
  input  logic                 rst_core_n,
  input  logic [NUM_LANES-1:0] sample_valid,
  input  logic [ SAMPLE_W-1:0] sample      [NUM_LANES],
  input  logic [  PHASE_W-1:0] offset,
  output logic [  PHASE_W-1:0] phase       [NUM_LANES],
  output logic [SUBCYCLE_W-1:0] phase_sub   [NUM_LANES],
  output logic [NUM_LANES-1:0] phase_valid,
  output logic [NUM_LANES-1:0] phase_update
);

  // Samples are in half counts, the result in counts with PHASE_FRAC_W bits
  // verilog_format: off
  localparam int LANE_W       = $clog2(NUM_LANES);
  localparam int FILL_W       = BLOCK_LOG2;
  localparam int SUM_W        = SAMPLE_W + BLOCK_LOG2 + 1;
  localparam int MEAN_W       = PHASE_W + 2;
  localparam int HALF_PERIOD  = 2 * DDMTD_N;
  localparam int REF_SHIFT    = PHASE_FRAC_W - 1;
  localparam int SUM_SHIFT    = PHASE_FRAC_W - 1 - BLOCK_LOG2;
  localparam int PHASE_PERIOD = DDMTD_N << PHASE_FRAC_W;
  // verilog_format: on

  // ===========================================================================
  // Per-lane state
  // ===========================================================================

  logic        [NUM_LANES-1:0] pending;
  logic        [ SAMPLE_W-1:0] block_ref [NUM_LANES];
  logic signed [    SUM_W-1:0] block_sum [NUM_LANES];
  logic        [   FILL_W-1:0] block_fill[NUM_LANES];

  // ===========================================================================
  // Stage A: lane pointer and read
  // ===========================================================================

  // The pointer visits every lane in turn, so a lane's state is written back
  // long before it is read again and no forwarding is needed.

  logic        [   LANE_W-1:0] pointer;
  logic                        take;
  logic                        a_valid;
  logic        [   LANE_W-1:0] a_lane;
  logic        [ SAMPLE_W-1:0] a_sample;
  logic        [ SAMPLE_W-1:0] a_ref;
  logic signed [    SUM_W-1:0] a_sum;
  logic        [   FILL_W-1:0] a_fill;

  assign take = pending[pointer];

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      pointer  <= '0;
      a_valid  <= 1'b0;
      a_lane   <= '0;
      a_sample <= '0;
      a_ref    <= '0;
      a_sum    <= '0;
      a_fill   <= '0;
    end else begin
      if (pointer == LANE_W'(NUM_LANES - 1)) begin
        pointer <= '0;
      end else begin
        pointer <= pointer + LANE_W'(1);
      end
      a_valid  <= take;
      a_lane   <= pointer;
      a_sample <= sample[pointer];
      a_ref    <= block_ref[pointer];
      a_sum    <= block_sum[pointer];
      a_fill   <= block_fill[pointer];
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      pending <= '0;
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        if (sample_valid[l]) begin
          pending[l] <= 1'b1;
        end else if (take && pointer == LANE_W'(l)) begin
          pending[l] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Stage B: unwrap and accumulate
  // ===========================================================================

  logic signed [SAMPLE_W+1:0] delta;
  logic signed [   SUM_W-1:0] b_sum_next;
  logic                       a_first;
  logic                       a_last;
  logic                       b_valid;
  logic        [  LANE_W-1:0] b_lane;
  logic        [SAMPLE_W-1:0] b_ref;
  logic signed [   SUM_W-1:0] b_sum;

  // Each sample is taken within half a period of the block's first sample,
  // so a block that straddles the 0/239 wrap averages correctly
  always_comb begin
    delta = $signed({2'b00, a_sample}) - $signed({2'b00, a_ref});
    if (delta >= (SAMPLE_W + 2)'(DDMTD_N)) begin
      delta = delta - (SAMPLE_W + 2)'(HALF_PERIOD);
    end else if (delta < -(SAMPLE_W + 2)'(DDMTD_N)) begin
      delta = delta + (SAMPLE_W + 2)'(HALF_PERIOD);
    end
  end

  assign a_first    = a_fill == '0;
  assign a_last     = a_fill == '1;
  assign b_sum_next = a_first ? '0 : a_sum + SUM_W'(delta);

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        block_ref[l]  <= '0;
        block_sum[l]  <= '0;
        block_fill[l] <= '0;
      end
      b_valid <= 1'b0;
      b_lane  <= '0;
      b_ref   <= '0;
      b_sum   <= '0;
    end else begin
      if (a_valid) begin
        block_ref[a_lane]  <= a_first ? a_sample : a_ref;
        block_sum[a_lane]  <= b_sum_next;
        block_fill[a_lane] <= a_fill + FILL_W'(1);
      end
      b_valid <= a_valid && a_last;
      b_lane  <= a_lane;
      b_ref   <= a_ref;
      b_sum   <= b_sum_next;
    end
  end

  // ===========================================================================
  // Stage C: block mean
  // ===========================================================================

  logic signed [ MEAN_W-1:0] mean;
  logic                      c_valid;
  logic        [ LANE_W-1:0] c_lane;
  logic        [PHASE_W-1:0] c_mean;

  always_comb begin
    mean = $signed(MEAN_W'(b_ref) << REF_SHIFT) + (MEAN_W'(b_sum) <<< SUM_SHIFT);
    if (mean < 0) begin
      mean = mean + MEAN_W'(PHASE_PERIOD);
    end else if (mean >= MEAN_W'(PHASE_PERIOD)) begin
      mean = mean - MEAN_W'(PHASE_PERIOD);
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      c_valid <= 1'b0;
      c_lane  <= '0;
      c_mean  <= '0;
    end else begin
      c_valid <= b_valid;
      c_lane  <= b_lane;
      c_mean  <= mean[PHASE_W-1:0];
    end
  end

  // ===========================================================================
  // Stage D: global offset and result
  // ===========================================================================

  logic [PHASE_W+1:0] shifted;
  logic [SUBCYCLE_W-1:0] sub_next;

  // floor(phase / 239) gives T/256 units
  assign sub_next = SUBCYCLE_W'((32'(shifted[PHASE_W-1:0]) * 32'(PHASE_SUB_MULT)) >> PHASE_SUB_SHIFT);

  always_comb begin
    shifted = (PHASE_W + 2)'(c_mean) + (PHASE_W + 2)'(offset);
    if (shifted >= (PHASE_W + 2)'(2 * PHASE_PERIOD)) begin
      shifted = shifted - (PHASE_W + 2)'(2 * PHASE_PERIOD);
    end else if (shifted >= (PHASE_W + 2)'(PHASE_PERIOD)) begin
      shifted = shifted - (PHASE_W + 2)'(PHASE_PERIOD);
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        phase[l]     <= '0;
        phase_sub[l] <= '0;
      end
      phase_valid  <= '0;
      phase_update <= '0;
    end else begin
      phase_update <= '0;
      if (c_valid) begin
        phase[c_lane]        <= shifted[PHASE_W-1:0];
        phase_sub[c_lane]    <= sub_next;
        phase_valid[c_lane]  <= 1'b1;
        phase_update[c_lane] <= 1'b1;
      end
    end
  end

endmodule
