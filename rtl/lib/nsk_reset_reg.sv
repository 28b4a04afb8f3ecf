// =============================================================================
// nsk_reset_reg.sv : reset distribution register, kept through synthesis
// =============================================================================

module nsk_reset_reg #(
    parameter int WIDTH = 1
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  // No reset of its own: the tree carries the reset, and a low input reaches
  // every output within the tree depth from any starting value. Copies that
  // share one input would otherwise be merged into one flop.
  (* keep = "true" *) logic [WIDTH-1:0] level_q;

  always_ff @(posedge clk) begin
    level_q <= d;
  end

  assign q = level_q;

endmodule
