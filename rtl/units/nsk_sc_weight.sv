// =============================================================================
// nsk_sc_weight.sv : deficit gain per domain weight
// =============================================================================

module nsk_sc_weight #(
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter int DEFICIT_W   = 7
) (
    input  logic [          3:0] weight[NUM_DOMAINS],
    output logic [DEFICIT_W-1:0] gain  [NUM_DOMAINS]
);

  // A weight of 0 counts as 1, so every backlogged domain keeps a share
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    assign gain[d] = DEFICIT_W'({(weight[d] == '0) ? 4'd1 : weight[d], 2'b00});
  end

endmodule
