// =============================================================================
// nsk_cal_settings.sv : averaged round trips and equalization settings
// =============================================================================

module nsk_cal_settings
  import nsk_pkg::*;
  import nsk_cal_pkg::*;
#(
    parameter  int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS,
    localparam int PORT_W    = $clog2(NUM_PORTS)
) (
    input  logic                         clk_core,
    input  logic                         rst_core_n,
           nsk_cfg_if.unit               cfg,
    input  cal_state_e                   state,
    input  logic           [ PORT_W-1:0] port,
    input  logic                         port_selected,
    input  logic                         echo_lost,
    input  logic                         echo_bad,
    input  logic signed    [  ACC_W-1:0] round_trip,
    output logic           [DELAY_W-1:0] delay,
    output logic                         delay_ok,
    output logic           [  RTT_W-1:0] rtt          [NUM_PORTS],
    output logic           [  RTT_W-1:0] oneway       [NUM_PORTS],
    output logic           [ FRAC_W-1:0] oneway_frac  [NUM_PORTS]
);

  // ===========================================================================
  // Sums of the round trips
  // ===========================================================================

  logic signed [ACC_W-1:0] accum[NUM_PORTS];

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        accum[p] <= '0;
      end
    end else begin
      if (state == CAL_IDLE && cfg.cal_start) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          accum[p] <= '0;
        end
      end

      if (state == CAL_ACCUM && !echo_lost && !echo_bad) begin
        accum[port] <= accum[port] + round_trip;
      end
    end
  end

  // ===========================================================================
  // Settings from the averaged round trip
  // ===========================================================================

  logic signed [ACC_W-1:0] mean_fx;
  logic signed [ACC_W-1:0] oneway_fx;
  logic signed [ACC_W-1:0] delay_fx;
  logic signed [ACC_W-1:0] delay_round;
  logic signed [ACC_W-1:0] rtt_round;
  logic signed [ACC_W-1:0] target_fx;
  logic signed [ACC_W-1:0] half_lsb;

  assign half_lsb = ACC_W'(1) <<< (FRAC_W - 1);

  // The one-way delay keeps its fraction, so that a child hub can take the
  // residual of its trunk port
  function automatic logic [RTT_W+FRAC_W-1:0] clamp_oneway(input logic signed [ACC_W-1:0] value);
    if (value < 0) begin
      return '0;
    end else if (value >= $signed(ACC_W'(1) <<< (RTT_W + FRAC_W))) begin
      return '1;
    end
    return value[RTT_W+FRAC_W-1:0];
  endfunction

  function automatic logic [RTT_W-1:0] clamp_rtt(input logic signed [ACC_W-1:0] value);
    if (value < 0) begin
      return '0;
    end else if (value >= $signed(ACC_W'(1) <<< RTT_W)) begin
      return '1;
    end
    return value[RTT_W-1:0];
  endfunction

  always_comb begin
    mean_fx     = accum[port] >>> STEP_LOG2;
    oneway_fx   = (mean_fx + $signed(ACC_W'(cfg.port[port].asym))) >>> 1;
    target_fx   = $signed(ACC_W'({cfg.glb.cal_target, cfg.glb.cal_target_frac}));
    delay_fx    = target_fx - oneway_fx;
    delay_round = (delay_fx + half_lsb) >>> FRAC_W;
    rtt_round   = (mean_fx + half_lsb) >>> FRAC_W;
  end

  // ===========================================================================
  // Results
  // ===========================================================================

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      delay    <= '0;
      delay_ok <= 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        rtt[p]         <= '0;
        oneway[p]      <= '0;
        oneway_frac[p] <= '0;
      end
    end else begin
      if (state == CAL_FINISH_CALC && port_selected) begin
        delay <= delay_round[DELAY_W-1:0];
        delay_ok <= delay_round >= 0 && delay_round < $signed(ACC_W'(1 << DELAY_W));
        rtt[port] <= clamp_rtt(rtt_round);
        {oneway[port], oneway_frac[port]} <= clamp_oneway(oneway_fx);
      end
    end
  end

endmodule
