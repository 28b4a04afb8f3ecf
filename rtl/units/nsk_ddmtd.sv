// =============================================================================
// nsk_ddmtd.sv : DDMTD phase detectors and averaging engine
// =============================================================================

module nsk_ddmtd
  import nsk_pkg::*;
#(
  parameter int NUM_LANES = nsk_pkg::LARGE_NUM_PORTS + 1
) (
  input logic                              clk_core,
  input logic                              rst_core_n,
  input logic                              clk_helper,
  input logic                              rst_helper_n,
  input logic              [NUM_LANES-1:0] rx_clk,
        nsk_cfg_if.unit                    cfg,
        nsk_phase_if.ddmtd                 phase
);

  // verilog_format: off
  localparam int SAMPLE_W       = DDMTD_COUNT_W + 1;
  localparam int HALF_PERIOD    = 2 * DDMTD_N;
  localparam int DEGLITCH_LEN   = 16;
  localparam int BEAT_TOLERANCE = 8;
  localparam int CROSS_W        = SAMPLE_W + 1;
  // verilog_format: on

  // Samples of one lane come at least a beat period less the tolerance apart.
  // The engine needs NUM_LANES core cycles between them, and 16 more cover
  // the handshake.
  if (NUM_LANES + 16 > DDMTD_N - BEAT_TOLERANCE) begin : g_lanes_check
    $error("nsk_ddmtd: too many lanes for the averaging engine");
  end

  // ===========================================================================
  // Helper counter
  // ===========================================================================

  logic [DDMTD_COUNT_W-1:0] count;

  always_ff @(posedge clk_helper) begin
    if (!rst_helper_n) begin
      count <= '0;
    end else if (count == DDMTD_COUNT_W'(DDMTD_N - 1)) begin
      count <= '0;
    end else begin
      count <= count + DDMTD_COUNT_W'(1);
    end
  end

  // ===========================================================================
  // Core clock detector
  // ===========================================================================

  logic                core_edge;
  logic [SAMPLE_W-1:0] core_edge_time;
  logic                core_seen;
  logic [SAMPLE_W-1:0] core_time;

  nsk_ddmtd_det #(
    .DEGLITCH_LEN  (DEGLITCH_LEN),
    .BEAT_TOLERANCE(BEAT_TOLERANCE)
  ) u_core_det (
    .clk_helper  (clk_helper),
    .rst_helper_n(rst_helper_n),
    .clk_sampled (clk_core),
    .count       (count),
    .edge_valid  (core_edge),
    .edge_time   (core_edge_time)
  );

  always_ff @(posedge clk_helper) begin
    if (!rst_helper_n) begin
      core_seen <= 1'b0;
      core_time <= '0;
    end else if (core_edge) begin
      core_seen <= 1'b1;
      core_time <= core_edge_time;
    end
  end

  // ===========================================================================
  // Lane detectors and crossing
  // ===========================================================================

  logic [NUM_LANES-1:0] sample_valid;
  logic [ SAMPLE_W-1:0] sample       [NUM_LANES];

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane

    logic                lane_edge;
    logic [SAMPLE_W-1:0] lane_edge_time;
    logic [  SAMPLE_W:0] difference;
    logic                send;
    logic [SAMPLE_W-1:0] send_sample;
    logic                send_ready;
    logic                recv_valid;
    logic [ CROSS_W-1:0] recv_data;

    nsk_ddmtd_det #(
      .DEGLITCH_LEN  (DEGLITCH_LEN),
      .BEAT_TOLERANCE(BEAT_TOLERANCE)
    ) u_det (
      .clk_helper  (clk_helper),
      .rst_helper_n(rst_helper_n),
      .clk_sampled (rx_clk[l]),
      .count       (count),
      .edge_valid  (lane_edge),
      .edge_time   (lane_edge_time)
    );

    // Core edge time less lane edge time: delay from the rx_clk edge to the
    // next clk_core edge, because the slow helper keeps the order of edges
    always_comb begin
      difference = {1'b0, core_time} - {1'b0, lane_edge_time};
      if (core_time < lane_edge_time) begin
        difference = difference + (SAMPLE_W + 1)'(HALF_PERIOD);
      end
    end

    always_ff @(posedge clk_helper) begin
      if (!rst_helper_n) begin
        send        <= 1'b0;
        send_sample <= '0;
      end else if (lane_edge && core_seen) begin
        send        <= 1'b1;
        send_sample <= difference[SAMPLE_W-1:0];
      end else if (send_ready) begin
        send <= 1'b0;
      end
    end

    // The marker bit is zero in the wrapper's reset data, so a transfer cut
    // short by a helper reset delivers a word that is thrown away
    nsk_sync_handshake #(
      .WIDTH (CROSS_W),
      .STAGES(2)
    ) u_cross (
      .src_clk  (clk_helper),
      .src_rst_n(rst_helper_n),
      .src_valid(send),
      .src_data ({1'b1, send_sample}),
      .src_ready(send_ready),
      .dst_clk  (clk_core),
      .dst_rst_n(rst_core_n),
      .dst_valid(recv_valid),
      .dst_data (recv_data)
    );

    assign sample_valid[l] = recv_valid && recv_data[CROSS_W-1];
    assign sample[l]       = recv_data[SAMPLE_W-1:0];

  end

  // ===========================================================================
  // Averaging engine
  // ===========================================================================

  nsk_ddmtd_avg #(
    .NUM_LANES (NUM_LANES),
    .BLOCK_LOG2(4)
  ) u_avg (
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .sample_valid(sample_valid),
    .sample      (sample),
    .offset      (cfg.glb.ddmtd_offset),
    .phase       (phase.phase),
    .phase_sub   (phase.sub),
    .phase_valid (phase.valid),
    .phase_update(phase.update)
  );

endmodule
