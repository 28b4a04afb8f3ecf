// =============================================================================
// nsk_sc_fwd_age.sv : ages and expiry of outstanding requests
// =============================================================================

module nsk_sc_fwd_age
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS,
    parameter int TIMER_W   = 20
) (
    input  logic                   clk_core,
    input  logic                   rst_core_n,
    input  logic [    TIMER_W-1:0] sc_timeout,
    input  logic [   REQ_POOL-1:0] ent_sent,
    input  logic [ROUTE_HOP_W-1:0] ent_hop0  [REQ_POOL],
    output logic [  NUM_PORTS-1:0] expired
);

  localparam int POOL = REQ_POOL;
  localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  // Each request outstanding on a port has its own age, so a request that the
  // far end dropped still times out while the port answers later ones.
  logic [TIMER_W-1:0] ent_age     [POOL];
  logic [   POOL-1:0] ent_expired;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      for (int e = 0; e < POOL; e++) begin
        ent_age[e] <= '0;
      end
      ent_expired <= '0;
    end else begin
      for (int e = 0; e < POOL; e++) begin
        if (!ent_sent[e]) begin
          ent_age[e] <= '0;
        end else if (ent_age[e] != '1) begin
          ent_age[e] <= ent_age[e] + 1'b1;
        end
        ent_expired[e] <= (sc_timeout != '0) && ent_sent[e] && ent_age[e] >= sc_timeout;
      end
    end
  end

  // The expiry flag is one cycle old, so it counts only while the entry is
  // still outstanding
  always_comb begin
    expired = '0;
    for (int e = 0; e < POOL; e++) begin
      if (ent_expired[e] && ent_sent[e] && 32'(ent_hop0[e]) < NUM_PORTS) begin
        expired[PORT_W'(ent_hop0[e])] = 1'b1;
      end
    end
  end

endmodule
