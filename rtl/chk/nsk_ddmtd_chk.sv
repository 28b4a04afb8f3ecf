// =============================================================================
// nsk_ddmtd_chk.sv : assertions on the DDMTD averaging engine
// =============================================================================

module nsk_ddmtd_chk
  import nsk_pkg::*;
#(
  parameter  int NUM_LANES = nsk_pkg::LARGE_NUM_PORTS + 1,
  localparam int SAMPLE_W  = DDMTD_COUNT_W + 1
) (
  input logic                 clk_core,
  input logic                 rst_core_n,
  input logic [NUM_LANES-1:0] sample_valid,
  input logic [ SAMPLE_W-1:0] sample      [NUM_LANES],
  input logic [NUM_LANES-1:0] pending,
  input logic [  PHASE_W-1:0] phase       [NUM_LANES],
  input logic [NUM_LANES-1:0] phase_valid,
  input logic [NUM_LANES-1:0] phase_update
);

  localparam int PHASE_PERIOD = DDMTD_N << PHASE_FRAC_W;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane

    logic [PHASE_W-1:0] lane_phase;

    assign lane_phase = phase[l];

    // Samples in half counts, below one period
    a_sample_range :
    assert property (
      @(posedge clk_core) disable iff (!rst_core_n)
      sample_valid[l] |-> sample[l] < SAMPLE_W'(2 * DDMTD_N)
    );

    // A sample is taken before the next one arrives
    a_no_overrun :
    assert property (@(posedge clk_core) disable iff (!rst_core_n) sample_valid[l] |-> !pending[l]);

    a_served :
    assert property (@(posedge clk_core) disable iff (!rst_core_n) $rose(
        pending[l]
    ) |-> ##[1:NUM_LANES+1] !pending[l]);

    // Results below one period, updates only with valid
    a_phase_range :
    assert property (
      @(posedge clk_core) disable iff (!rst_core_n)
      lane_phase < PHASE_W'(PHASE_PERIOD)
    );

    a_update_valid :
    assert property (
      @(posedge clk_core) disable iff (!rst_core_n)
      phase_update[l] |-> phase_valid[l]
    );

    a_valid_sticky :
    assert property (
      @(posedge clk_core) disable iff (!rst_core_n)
      phase_valid[l] |=> phase_valid[l]
    );

    // Compared on the falling edge against a copy, because Verilator reads
    // the element of an unpacked port after the rising edge has updated it
    logic [PHASE_W-1:0] phase_seen;

    always_ff @(negedge clk_core) begin
      phase_seen <= lane_phase;
    end

    // A reset of one cycle clears the phase at its rising edge and can be
    // released before the next falling edge, so that edge is not compared
    logic reset_edge_q;

    always_ff @(posedge clk_core) begin
      reset_edge_q <= !rst_core_n;
    end

    a_stable_between_updates :
    assert property (
      @(negedge clk_core) disable iff (!rst_core_n || reset_edge_q)
      lane_phase == phase_seen || phase_update[l]
    );

  end

endmodule

bind nsk_ddmtd_avg nsk_ddmtd_chk #(
  .NUM_LANES(NUM_LANES)
) u_chk (
  .clk_core    (clk_core),
  .rst_core_n  (rst_core_n),
  .sample_valid(sample_valid),
  .sample      (sample),
  .pending     (pending),
  .phase       (phase),
  .phase_valid (phase_valid),
  .phase_update(phase_update)
);
