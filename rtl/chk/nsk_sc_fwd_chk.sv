// =============================================================================
// nsk_sc_fwd_chk.sv : bound assertions of the request forwarder
// =============================================================================

module nsk_sc_fwd_chk
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
    input logic                         clk_core,
    input logic                         rst_core_n,
    input logic       [  NUM_PORTS-1:0] scdn_valid,
    input dn_shared_t                   scdn_frame    [  NUM_PORTS],
    input logic       [  NUM_PORTS-1:0] scdn_taken,
    input logic       [  NUM_PORTS-1:0] port_fail,
    input logic       [  NUM_PORTS-1:0] reset_busy,
    input logic       [  NUM_PORTS-1:0] ser_busy,
    input logic       [            4:0] port_out      [  NUM_PORTS],
    input logic                         inband_valid,
    input logic                         inband_ready,
    input reg_req_t                     inband_req,
    input logic                         complete_valid,
    input logic                         complete_ready,
    input logic                         lookup_valid,
    input logic                         lookup_hit,
    input logic       [  NUM_PORTS-1:0] admit,
    input logic       [  NUM_PORTS-1:0] lane_lost,
    input logic       [  NUM_PORTS-1:0] lane_relock,
    input logic       [  NUM_PORTS-1:0] reply_lost,
    input logic       [  NUM_PORTS-1:0] fail_wait,
    input logic       [  NUM_PORTS-1:0] expired,
    input port_cfg_t                    port_cfg      [  NUM_PORTS],
    input logic                         new_valid,
    input logic                         accept,
    input logic                         admit_shared,
    input logic                         never_done,
    input logic                         drop_done,
    input logic                         reject,
    input dom_cfg_t                     dom_cfg       [NUM_DOMAINS],
    input logic       [           11:0] pool_cells,
    input logic       [   REQ_POOL-1:0] pool_busy,
    input logic       [   REQ_POOL-1:0] pool_sent,
    input logic       [   REQ_POOL-1:0] pool_orphan,
    input logic       [ROUTE_HOP_W-1:0] pool_hop0     [   REQ_POOL],
    input logic       [  DOM_IDX_W-1:0] pool_dom      [   REQ_POOL],
    input logic       [            6:0] deficit       [NUM_DOMAINS],
    input logic       [            4:0] shared_limit  [  NUM_PORTS],
    input logic                         parent_reset,
    input logic                         orphans_held,
    input logic       [  DOM_IDX_W-1:0] admit_dom
);

  default clocking cb @(posedge clk_core);
  endclocking

  default disable iff (!rst_core_n);

  // ===========================================================================
  // Reservation by counting
  // ===========================================================================

  localparam int SHARED_ENTRIES = REQ_POOL - NUM_DOMAINS;
  localparam int DOM_W = $clog2(NUM_DOMAINS);

  logic [            4:0] quota_used   [NUM_PORTS];
  logic [NUM_DOMAINS-1:0] port_domains [NUM_PORTS];
  logic [            4:0] shared_used  [NUM_PORTS];
  logic [NUM_DOMAINS-1:0] pool_domains;
  logic [            4:0] pool_used;
  logic [            4:0] pool_holders;

  always_comb begin
    pool_domains = '0;
    pool_used    = '0;
    pool_holders = '0;
    for (int e = 0; e < REQ_POOL; e++) begin
      if (pool_busy[e]) begin
        pool_used = pool_used + 1'b1;
        pool_domains[DOM_W'(pool_dom[e])] = 1'b1;
      end
    end
    for (int d = 0; d < NUM_DOMAINS; d++) pool_holders = pool_holders + 5'(pool_domains[d]);

    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [4:0] members;
      quota_used[p]   = (port_cfg[p].quota == '0) ? 5'd1 : port_cfg[p].quota;
      port_domains[p] = '0;
      members         = '0;
      for (int e = 0; e < REQ_POOL; e++) begin
        if (pool_sent[e] && 32'(pool_hop0[e]) == p) port_domains[p][DOM_W'(pool_dom[e])] = 1'b1;
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        members = members + 5'(port_domains[p][d] && port_cfg[p].dmask[d]);
      end
      shared_used[p] = port_out[p] - members;
    end
  end

  // ===========================================================================
  // Handshakes and admissions
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_taken_valid :
    assert property (scdn_taken[p] |-> scdn_valid[p]);
    a_offer_held :
    assert property (scdn_valid[p] && !scdn_taken[p] && !port_fail[p] |=> scdn_valid[p]);
    a_out_range :
    assert property (port_out[p] <= 5'd16);
    a_admit_port_idle :
    assert property (admit[p] |-> !reset_busy[p] && !ser_busy[p] && !fail_wait[p]);
    a_fail_joins_wait :
    assert property (port_fail[p] && fail_wait[p] |-> reply_lost[p]);
    a_admit_quota :
    assert property (admit[p] |-> port_out[p] < quota_used[p]);
    a_admit_shared_free :
    assert property (admit[p] && admit_shared |-> shared_used[p] < shared_limit[p]);
    a_admit_reserved :
    assert property (admit[p] && !admit_shared |-> port_cfg[p].dmask[admit_dom] && !port_domains[p][DOM_W'(admit_dom)]);
    a_reset_payload :
    assert property (scdn_valid[p] && scdn_frame[p].kind == DN_KIND_CREDIT_RESET
                     |-> scdn_frame[p].payload[33:0] == '0);
    a_body_padding :
    assert property (scdn_valid[p] && scdn_frame[p].kind == DN_KIND_SC_BODY && scdn_frame[p].payload[34]
                     |-> scdn_frame[p].payload[13:0] == '0);
  end

  a_admit_one :
  assert property ($onehot0(admit));

  a_inband_held :
  assert property (inband_valid && !inband_ready |=> inband_valid && $stable(inband_req));
  a_complete_held :
  assert property (complete_valid && !complete_ready |=> complete_valid);
  a_hit_valid :
  assert property (lookup_hit |-> lookup_valid);

  // Pool and deficit bounds
  a_pool_shared :
  assert property (pool_used - pool_holders <= 5'(SHARED_ENTRIES));
  a_accept_free :
  assert property (accept |-> pool_used < 5'(REQ_POOL));
  a_accept_valid :
  assert property (accept |-> new_valid);

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_deficit
    a_deficit_range :
    assert property (deficit[d] < 7'd76);
  end

  // ===========================================================================
  // Heads that can never be admitted
  // ===========================================================================

  // Admission judges with the settings of the cycle before
  logic [NUM_DOMAINS-1:0] no_cells_q;

  always_ff @(posedge clk_core) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      no_cells_q[d] <= dom_cfg[d].min_cells == '0 && pool_cells == '0;
    end
  end

  a_drop_no_cells :
  assert property (drop_done |-> no_cells_q[DOM_W'(admit_dom)]);
  a_drop_counted :
  assert property (drop_done || never_done |-> reject);
  a_never_not_admitted :
  assert property (never_done |-> admit == '0);

  // ===========================================================================
  // Orphans
  // ===========================================================================

  a_orphans_marked :
  assert property (parent_reset |=> orphans_held || pool_busy == '0);
  a_orphans_released :
  assert property (!orphans_held |-> pool_orphan == '0);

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
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
) u_chk (
    .clk_core      (clk_core),
    .rst_core_n    (rst_core_n),
    .scdn_valid    (scdn.valid),
    .scdn_frame    (scdn.frame),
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
    .fail_wait     (alloc.fail_wait),
    .expired       (expired),
    .port_cfg      (cfg.port),
    .new_valid     (new_valid),
    .accept        (accept),
    .admit_shared  (admit_shared),
    .never_done    (never_done),
    .drop_done     (drop_done),
    .reject        (reject),
    .dom_cfg       (cfg.dom),
    .pool_cells    (cfg.glb.pool_cells),
    .pool_busy     (pool_busy),
    .pool_sent     (pool_sent),
    .pool_orphan   (pool_orphan),
    .pool_hop0     (pool_hop0),
    .pool_dom      (pool_dom),
    .deficit       (deficit),
    .shared_limit  (shared_limit),
    .parent_reset  (alloc.parent_reset),
    .orphans_held  (alloc.orphans_held),
    .admit_dom     (admit_req.domain)
);
