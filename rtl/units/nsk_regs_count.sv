// =============================================================================
// nsk_regs_count.sv : saturating event counter with clear
// =============================================================================

module nsk_regs_count #(
    parameter int WIDTH = 16
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             event_in,
    output logic [WIDTH-1:0] count
);

  localparam logic [WIDTH-1:0] COUNT_MAX = '1;

  // An event in the clearing cycle is counted after the clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= WIDTH'(event_in);
    end else if (event_in && count != COUNT_MAX) begin
      count <= count + 1'b1;
    end
  end

endmodule
