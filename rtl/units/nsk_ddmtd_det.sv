// =============================================================================
// nsk_ddmtd_det.sv : DDMTD sampler, deglitcher and edge timestamp
// =============================================================================

module nsk_ddmtd_det
  import nsk_pkg::*;
#(
  parameter  int DEGLITCH_LEN   = 16,
  parameter  int BEAT_TOLERANCE = 8,
  localparam int TIME_W         = DDMTD_COUNT_W + 1
) (
  input  logic                     clk_helper,
  input  logic                     rst_helper_n,
  input  logic                     clk_sampled,
  input  logic [DDMTD_COUNT_W-1:0] count,
  output logic                     edge_valid,
  output logic [       TIME_W-1:0] edge_time
);

  // verilog_format: off
  localparam int RUN_W   = $clog2(DEGLITCH_LEN + 1);
  localparam int GAP_W   = DDMTD_COUNT_W;
  localparam int GAP_MIN = DDMTD_N - BEAT_TOLERANCE;
  localparam int GAP_MAX = DDMTD_N + BEAT_TOLERANCE;
  // verilog_format: on

  typedef enum logic [1:0] {
    DET_WAIT_LOW = 2'd0,
    DET_ARMED    = 2'd1,
    DET_RISING   = 2'd2
  } det_state_e;

  // ===========================================================================
  // Sampler and synchronizer
  // ===========================================================================

  logic level;

  // The sampled clock enters the synchronizer's first stage directly, so the
  // timing exception on that stage covers the sampler too
  nsk_sync_bit #(
    .STAGES     (3),
    .RESET_VALUE(1'b0)
  ) u_sync (
    .clk  (clk_helper),
    .rst_n(rst_helper_n),
    .d    (clk_sampled),
    .q    (level)
  );

  // ===========================================================================
  // Deglitcher
  // ===========================================================================

  // Near the beat edge the sampled clock can toggle several times. An edge is
  // taken as the midpoint of the first and last rising transitions, confirmed
  // by DEGLITCH_LEN high samples after at least DEGLITCH_LEN low ones.

  det_state_e                     state;
  logic                           level_prev;
  logic       [        RUN_W-1:0] run;
  logic       [        RUN_W-1:0] run_next;
  logic                           stable;
  logic       [DDMTD_COUNT_W-1:0] first_rise;
  logic       [DDMTD_COUNT_W-1:0] last_rise;
  logic                           confirm;

  always_comb begin
    if (level != level_prev) begin
      run_next = RUN_W'(1);
    end else if (run == RUN_W'(DEGLITCH_LEN)) begin
      run_next = run;
    end else begin
      run_next = run + RUN_W'(1);
    end
  end

  assign stable  = run_next == RUN_W'(DEGLITCH_LEN);
  assign confirm = state == DET_RISING && level && stable;

  always_ff @(posedge clk_helper) begin
    if (!rst_helper_n) begin
      state      <= DET_WAIT_LOW;
      level_prev <= 1'b0;
      run        <= '0;
      first_rise <= '0;
      last_rise  <= '0;
    end else begin
      level_prev <= level;
      run        <= run_next;

      unique case (state)
        DET_WAIT_LOW: begin
          if (!level && stable) begin
            state <= DET_ARMED;
          end
        end
        DET_ARMED: begin
          if (level) begin
            state      <= DET_RISING;
            first_rise <= count;
            last_rise  <= count;
          end
        end
        DET_RISING: begin
          if (confirm) begin
            state <= DET_WAIT_LOW;
          end else if (!level && stable) begin
            state <= DET_ARMED;
          end else if (level && !level_prev) begin
            last_rise <= count;
          end
        end
        default: begin
          state <= DET_WAIT_LOW;
        end
      endcase
    end
  end

  // ===========================================================================
  // Beat check
  // ===========================================================================

  // A phase jump can raise the sampled level at the jump itself, which gives
  // an edge at a time unrelated to either phase. An edge is therefore passed
  // on only when the previous confirmed edge came one beat period earlier.

  logic [GAP_W-1:0] gap;
  logic             periodic;

  assign periodic = gap >= GAP_W'(GAP_MIN) && gap <= GAP_W'(GAP_MAX);

  always_ff @(posedge clk_helper) begin
    if (!rst_helper_n) begin
      gap <= '1;
    end else if (confirm) begin
      gap <= GAP_W'(1);
    end else if (gap != '1) begin
      gap <= gap + GAP_W'(1);
    end
  end

  // ===========================================================================
  // Timestamp in half counts
  // ===========================================================================

  logic [DDMTD_COUNT_W-1:0] span;
  logic [         TIME_W:0] twice;

  always_comb begin
    if (last_rise >= first_rise) begin
      span = last_rise - first_rise;
    end else begin
      span = last_rise + DDMTD_COUNT_W'(DDMTD_N) - first_rise;
    end
    twice = {first_rise, 1'b0} + (TIME_W + 1)'(span);
    if (twice >= (TIME_W + 1)'(2 * DDMTD_N)) begin
      twice = twice - (TIME_W + 1)'(2 * DDMTD_N);
    end
  end

  always_ff @(posedge clk_helper) begin
    if (!rst_helper_n) begin
      edge_valid <= 1'b0;
      edge_time  <= '0;
    end else begin
      edge_valid <= confirm && periodic;
      if (confirm && periodic) begin
        edge_time <= twice[TIME_W-1:0];
      end
    end
  end

endmodule
