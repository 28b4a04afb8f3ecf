// =============================================================================
// nsk_sc_merge_rate.sv : rate credits of the reply reader
// =============================================================================

module nsk_sc_merge_rate #(
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter int DOM_W       = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1,
    parameter int RATE_W      = 10,
    parameter int RATE_CAP    = 255,
    parameter int HOLD_W      = 7
) (
    input  logic                   clk_core,
    input  logic                   rst_core_n,
    input  logic [            3:0] weight     [NUM_DOMAINS],
    input  logic [NUM_DOMAINS-1:0] hold_next,
    input  logic                   head_taken,
    input  logic                   charge,
    input  logic [      DOM_W-1:0] charge_dom,
    input  logic [     HOLD_W-1:0] charge_cost,
    output logic [NUM_DOMAINS-1:0] ready,
    output logic [     HOLD_W-1:0] hold_weight,
    output logic [NUM_DOMAINS-1:0] holding,
    output logic [     RATE_W-1:0] credit     [NUM_DOMAINS]
);

  // ===========================================================================
  // Domains that hold replies and the sum of their weights
  // ===========================================================================

  logic [HOLD_W-1:0] weight_next;

  always_comb begin
    weight_next = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (hold_next[d]) weight_next = weight_next + HOLD_W'(weight[d]);
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      holding     <= '0;
      hold_weight <= '0;
    end else begin
      holding     <= hold_next;
      hold_weight <= weight_next;
    end
  end

  // ===========================================================================
  // Credits
  // ===========================================================================

  // Sums are taken one bit wider, so the limits are applied before a wrap
  localparam int WIDE_W = RATE_W + 1;
  localparam logic signed [WIDE_W-1:0] CAP_WIDE = WIDE_W'(RATE_CAP);
  localparam logic signed [WIDE_W-1:0] FLOOR_WIDE = -WIDE_W'(RATE_CAP);
  localparam logic signed [WIDE_W-1:0] ONE_WIDE = 1;

  logic signed [WIDE_W-1:0] cost_wide;
  logic signed [WIDE_W-1:0] hold_wide;
  logic signed [RATE_W-1:0] credit_q  [NUM_DOMAINS];

  assign cost_wide = $signed(WIDE_W'(charge_cost));
  assign hold_wide = $signed(WIDE_W'(hold_weight));

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    logic signed [WIDE_W-1:0] credit_wide;
    logic signed [WIDE_W-1:0] weight_wide;
    logic signed [WIDE_W-1:0] limit;
    logic signed [WIDE_W-1:0] gained;
    logic signed [WIDE_W-1:0] after_gain;
    logic signed [WIDE_W-1:0] after_cost;

    assign credit_wide = {credit_q[d][RATE_W-1], credit_q[d]};
    assign weight_wide = $signed(WIDE_W'(weight[d]));
    assign gained      = credit_wide + weight_wide;

    // A domain that holds replies gains only up to one less than a reply, so
    // it is ready only from a store gained while it held none
    assign limit       = holding[d] ? hold_wide - ONE_WIDE : CAP_WIDE;

    always_comb begin
      after_gain = credit_wide;
      if (head_taken && credit_wide < limit) begin
        after_gain = (gained > limit) ? limit : gained;
      end
      after_cost = after_gain;
      if (charge && charge_dom == DOM_W'(d)) begin
        after_cost = after_gain - cost_wide;
      end
      if (after_cost < FLOOR_WIDE) begin
        after_cost = FLOOR_WIDE;
      end
    end

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        credit_q[d] <= CAP_WIDE[RATE_W-1:0];
      end else begin
        credit_q[d] <= after_cost[RATE_W-1:0];
      end
    end

    assign credit[d] = credit_q[d];
    assign ready[d]  = holding[d] && credit_wide >= hold_wide;
  end

endmodule
