// =============================================================================
// nsk_sync_handshake.sv : four-phase request and acknowledge word crossing
// =============================================================================

module nsk_sync_handshake #(
  parameter int WIDTH  = 16,
  parameter int STAGES = 2
) (
  // Source domain
  input  logic             src_clk,
  input  logic             src_rst_n,
  input  logic             src_valid,
  input  logic [WIDTH-1:0] src_data,
  output logic             src_ready,

  // Destination domain
  input  logic             dst_clk,
  input  logic             dst_rst_n,
  output logic             dst_valid,
  output logic [WIDTH-1:0] dst_data
);

  // Level handshake, so a reset of either side alone returns both to idle
  // without a spurious transfer. Data is held from request to acknowledge.

  // ===========================================================================
  // Source side
  // ===========================================================================

  logic             req;
  logic             ack_sync;
  logic [WIDTH-1:0] hold_data;

  assign src_ready = !req && !ack_sync;

  always_ff @(posedge src_clk) begin
    if (!src_rst_n) begin
      req       <= 1'b0;
      hold_data <= '0;
    end else if (src_valid && src_ready) begin
      req       <= 1'b1;
      hold_data <= src_data;
    end else if (req && ack_sync) begin
      req       <= 1'b0;
    end
  end

  // ===========================================================================
  // Destination side
  // ===========================================================================

  logic req_sync;
  logic ack;

  nsk_sync_bit #(
    .STAGES     (STAGES),
    .RESET_VALUE(1'b0)
  ) u_req_sync (
    .clk  (dst_clk),
    .rst_n(dst_rst_n),
    .d    (req),
    .q    (req_sync)
  );

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
      ack       <= 1'b0;
      dst_valid <= 1'b0;
      dst_data  <= '0;
    end else begin
      ack       <= req_sync;
      dst_valid <= req_sync && !ack;
      if (req_sync && !ack) begin
        dst_data <= hold_data;
      end
    end
  end

  nsk_sync_bit #(
    .STAGES     (STAGES),
    .RESET_VALUE(1'b0)
  ) u_ack_sync (
    .clk  (src_clk),
    .rst_n(src_rst_n),
    .d    (ack),
    .q    (ack_sync)
  );

endmodule
