// =============================================================================
// nsk_sc_fwd_chk.sv : bound assertions of the request forwarder
// =============================================================================

module nsk_sc_fwd_chk
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS
) (
    input logic                     clk_core,
    input logic                     rst_core_n,
    input logic     [NUM_PORTS-1:0] scdn_valid,
    input logic     [NUM_PORTS-1:0] scdn_taken,
    input logic     [NUM_PORTS-1:0] port_fail,
    input logic     [NUM_PORTS-1:0] reset_busy,
    input logic     [NUM_PORTS-1:0] ser_busy,
    input logic     [          4:0] port_out      [NUM_PORTS],
    input logic                     inband_valid,
    input logic                     inband_ready,
    input reg_req_t                 inband_req,
    input logic                     complete_valid,
    input logic                     complete_ready,
    input logic                     lookup_valid,
    input logic                     lookup_hit,
    input logic     [NUM_PORTS-1:0] admit,
    input logic     [NUM_PORTS-1:0] lane_lost,
    input logic     [NUM_PORTS-1:0] lane_relock,
    input logic     [NUM_PORTS-1:0] reply_lost,
    input logic     [NUM_PORTS-1:0] expired
);

  default clocking cb @(posedge clk_core);
  endclocking

  default disable iff (!rst_core_n);

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_taken_valid :
    assert property (scdn_taken[p] |-> scdn_valid[p]);
    a_offer_held :
    assert property (scdn_valid[p] && !scdn_taken[p] && !port_fail[p] |=> scdn_valid[p]);
    a_out_range :
    assert property (port_out[p] <= 5'd16);
    a_admit_port_idle :
    assert property (admit[p] |-> !reset_busy[p] && !ser_busy[p]);
  end

  a_admit_one :
  assert property ($onehot0(admit));

  a_inband_held :
  assert property (inband_valid && !inband_ready |=> inband_valid && $stable(inband_req));
  a_complete_held :
  assert property (complete_valid && !complete_ready |=> complete_valid);
  a_hit_valid :
  assert property (lookup_hit |-> lookup_valid);

  // ===========================================================================
  // Port failure trace
  // ===========================================================================

  // With +sc_fail_trace every port failure is printed with its cause
  bit fail_trace;

  initial fail_trace = $test$plusargs("sc_fail_trace");

  always @(posedge clk_core) begin
    if (fail_trace && rst_core_n && port_fail != '0) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_fail[p]) begin
          $display(
              "[%0.3f us] sc_fwd: port %0d failed, lane lost %0d, relock %0d, reply lost %0d, expired %0d",
              $realtime / 1.0e6, p, lane_lost[p], lane_relock[p], reply_lost[p], expired[p]);
        end
      end
    end
  end

endmodule

bind nsk_sc_fwd nsk_sc_fwd_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_chk (
    .clk_core      (clk_core),
    .rst_core_n    (rst_core_n),
    .scdn_valid    (scdn.valid),
    .scdn_taken    (scdn.taken),
    .port_fail     (port_fail),
    .reset_busy    (alloc.reset_busy),
    .ser_busy      (ser_busy),
    .port_out      (port_out),
    .inband_valid  (inband.req_valid),
    .inband_ready  (inband.req_ready),
    .inband_req    (inband.req),
    .complete_valid(alloc.complete_valid),
    .complete_ready(alloc.complete_ready),
    .lookup_valid  (alloc.lookup_valid),
    .lookup_hit    (alloc.lookup_hit),
    .admit         (admit),
    .lane_lost     (dn_rx.lost),
    .lane_relock   (dn_rx.relock),
    .reply_lost    (alloc.reply_lost),
    .expired       (expired)
);
