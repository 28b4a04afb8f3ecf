// =============================================================================
// nsk_cov_ddmtd.sv : DDMTD sample cover points at the wrap
// =============================================================================

module nsk_cov_ddmtd
  import nsk_pkg::*;
#(
    parameter  int NUM_LANES = nsk_pkg::LARGE_NUM_PORTS + 1,
    localparam int SAMPLE_W  = DDMTD_COUNT_W + 1
) (
    input logic                 clk_core,
    input logic                 rst_core_n,
    input logic [NUM_LANES-1:0] sample_valid,
    input logic [ SAMPLE_W-1:0] sample      [NUM_LANES]
);

  // Import std explicitly. A covergroup parsed ahead of the testbench
  // otherwise hides std::mailbox from it in this Verilator release (5.052).
  import std::*;

  // Samples are in half counts, so the wrap sits between 2 * DDMTD_N - 1 and 0.
  // A sample within WRAP_BAND of either end counts as at the wrap.
  localparam int HALF_PERIOD = 2 * DDMTD_N;
  localparam int WRAP_BAND = 16;

  typedef enum logic [1:0] {
    BAND_MID  = 2'd0,
    BAND_LOW  = 2'd1,
    BAND_HIGH = 2'd2
  } wrap_band_e;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    wrap_band_e band;
    logic [1:0] band_code;

    // Transition bins take literal values only (1 low, 2 high)
    assign band_code = band;

    always_comb begin
      if (int'(sample[l]) < WRAP_BAND) begin
        band = BAND_LOW;
      end else if (int'(sample[l]) >= HALF_PERIOD - WRAP_BAND) begin
        band = BAND_HIGH;
      end else begin
        band = BAND_MID;
      end
    end

    // =========================================================================
    // Samples near the wrap and across it
    // =========================================================================

    // Values are passed to sample(), because a covergroup repeated by a
    // generate loop reads the last lane's signals only in this Verilator
    covergroup cg_ddmtd_wrap with function sample (
        wrap_band_e sampled_band, logic [1:0] sampled_code
    );
      cp_band: coverpoint sampled_band {bins low = {BAND_LOW}; bins high = {BAND_HIGH};}
      cp_straddle: coverpoint sampled_code {
        bins low_to_high = (2'd1 => 2'd2); bins high_to_low = (2'd2 => 2'd1);
      }
    endgroup

    cg_ddmtd_wrap cov_wrap = new();

    always_ff @(posedge clk_core) begin
      if (rst_core_n && sample_valid[l]) cov_wrap.sample(band, band_code);
    end
  end

endmodule

bind nsk_ddmtd_avg nsk_cov_ddmtd #(
    .NUM_LANES(NUM_LANES)
) u_cov (
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .sample_valid(sample_valid),
    .sample      (sample)
);
