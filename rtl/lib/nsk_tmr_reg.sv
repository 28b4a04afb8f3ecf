// =============================================================================
// nsk_tmr_reg.sv : triplicated register with majority vote and repair
// =============================================================================

module nsk_tmr_reg #(
    parameter int               WIDTH       = 8,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             load,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q,
    output logic             mismatch,
    output logic             uncorrectable
);

  // Three copies, each rewritten from the vote when not loaded, so a single
  // upset is repaired on the next edge
  (* keep = "true" *)logic [WIDTH-1:0] copy_a;
  (* keep = "true" *)logic [WIDTH-1:0] copy_b;
  (* keep = "true" *)logic [WIDTH-1:0] copy_c;

  assign q             = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);
  assign mismatch      = (copy_a != copy_b) || (copy_a != copy_c);

  // No two copies agree, so more than one copy was hit. The bitwise vote may
  // still be right, but the single-upset assumption no longer holds.
  assign uncorrectable = (copy_a != copy_b) && (copy_a != copy_c) && (copy_b != copy_c);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_a <= RESET_VALUE;
      copy_b <= RESET_VALUE;
      copy_c <= RESET_VALUE;
    end else begin
      copy_a <= load ? d : q;
      copy_b <= load ? d : q;
      copy_c <= load ? d : q;
    end
  end

endmodule
