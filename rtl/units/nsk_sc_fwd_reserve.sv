// =============================================================================
// nsk_sc_fwd_reserve.sv : pool and link tag reservation by counting
// =============================================================================

module nsk_sc_fwd_reserve
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter int IDX_W       = 4,
    parameter int DEFICIT_W   = 7
) (
    input  logic                                clk_core,
    input  logic                                rst_core_n,
    input  port_cfg_t                           port_cfg    [  NUM_PORTS],
    input  logic      [                    3:0] dom_weight  [NUM_DOMAINS],
    input  logic      [           REQ_POOL-1:0] ent_busy,
    input  logic      [           REQ_POOL-1:0] ent_sent,
    input  logic      [        ROUTE_HOP_W-1:0] ent_hop0    [   REQ_POOL],
    input  logic      [          DOM_IDX_W-1:0] ent_dom     [   REQ_POOL],
    input  logic      [              IDX_W-1:0] head_idx    [NUM_DOMAINS],
    input  logic      [        NUM_DOMAINS-1:0] head_present,
    input  logic      [        NUM_DOMAINS-1:0] head_change,
    input  logic      [        NUM_DOMAINS-1:0] fifo_start,
    input  logic      [          NUM_PORTS-1:0] port_ready,
    input  logic      [          NUM_PORTS-1:0] port_active,
    input  logic                                cand_valid,
    input  logic      [$clog2(NUM_DOMAINS)-1:0] cand_dom,
    input  logic                                cand_spend,
    input  logic                                cand_refused,
    output logic      [        NUM_DOMAINS-1:0] pool_take,
    output logic      [        NUM_DOMAINS-1:0] tag_grant,
    output logic      [        NUM_DOMAINS-1:0] tag_shared,
    output logic      [        NUM_DOMAINS-1:0] tag_never,
    output logic      [          DEFICIT_W-1:0] deficit     [NUM_DOMAINS],
    output logic      [                    4:0] shared_limit[  NUM_PORTS]
);

  localparam int POOL = REQ_POOL;
  localparam int COUNT_W = $clog2(POOL) + 1;
  localparam int PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int DOM_W = $clog2(NUM_DOMAINS);
  localparam int SHARED_ENTRIES = POOL - NUM_DOMAINS;

  localparam logic [DEFICIT_W-1:0] SHARED_COST = DEFICIT_W'(16);

  // ===========================================================================
  // Shared-tag limit per port
  // ===========================================================================

  logic [4:0] port_quota[NUM_PORTS];

  // A quota of zero acts as one
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        port_quota[p]   <= 5'd1;
        shared_limit[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [4:0] quota;
        logic [4:0] members;
        quota   = (port_cfg[p].quota == '0) ? 5'd1 : port_cfg[p].quota;
        members = '0;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          members = members + 5'(port_cfg[p].dmask[d]);
        end
        port_quota[p]   <= quota;
        shared_limit[p] <= (quota > members) ? quota - members : '0;
      end
    end
  end

  // ===========================================================================
  // Pool check for a new request
  // ===========================================================================

  logic [NUM_DOMAINS-1:0] pool_held;
  logic                   pool_full;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      pool_held <= '0;
      pool_full <= 1'b0;
    end else begin
      logic [NUM_DOMAINS-1:0] held;
      logic [    COUNT_W-1:0] used;
      logic [    COUNT_W-1:0] holders;
      held    = '0;
      used    = '0;
      holders = '0;
      for (int e = 0; e < POOL; e++) begin
        if (ent_busy[e]) begin
          used = used + 1'b1;
          if (32'(ent_dom[e]) < NUM_DOMAINS) held[DOM_W'(ent_dom[e])] = 1'b1;
        end
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        holders = holders + COUNT_W'(held[d]);
      end
      pool_held <= held;
      pool_full <= (used - holders) >= COUNT_W'(SHARED_ENTRIES);
    end
  end

  assign pool_take = ~pool_held | {NUM_DOMAINS{!pool_full}};

  // ===========================================================================
  // Link tag use on the port of each domain head
  // ===========================================================================

  // Registered once per head, so a new head is judged from the second cycle
  // after it reaches the head of its FIFO.
  logic [NUM_DOMAINS-1:0] info_ok;
  logic [NUM_DOMAINS-1:0] info_reserved;
  logic [NUM_DOMAINS-1:0] info_free;
  logic [NUM_DOMAINS-1:0] info_quota;
  logic [NUM_DOMAINS-1:0] info_never;
  logic [     PORT_W-1:0] info_port     [NUM_DOMAINS];

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      info_ok       <= '0;
      info_reserved <= '0;
      info_free     <= '0;
      info_quota    <= '0;
      info_never    <= '0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        info_port[d] <= '0;
      end
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        logic [ROUTE_HOP_W-1:0] hop0;
        logic [     PORT_W-1:0] port;
        logic [NUM_DOMAINS-1:0] active;
        logic [    COUNT_W-1:0] outstanding;
        logic [    COUNT_W-1:0] members;
        logic                   is_port;

        hop0        = ent_hop0[head_idx[d]];
        is_port     = 32'(hop0) < NUM_PORTS;
        port        = is_port ? PORT_W'(hop0) : '0;
        active      = '0;
        outstanding = '0;
        members     = '0;

        for (int e = 0; e < POOL; e++) begin
          if (ent_sent[e] && ent_hop0[e] == hop0) begin
            outstanding = outstanding + 1'b1;
            if (32'(ent_dom[e]) < NUM_DOMAINS) active[DOM_W'(ent_dom[e])] = 1'b1;
          end
        end
        for (int k = 0; k < NUM_DOMAINS; k++) begin
          members = members + COUNT_W'(active[k] && port_cfg[port].dmask[k]);
        end
        info_ok[d]       <= head_present[d] && !head_change[d] && is_port;
        info_port[d]     <= port;
        info_reserved[d] <= port_cfg[port].dmask[d] && !active[d];
        info_free[d]     <= (outstanding - members) < COUNT_W'(shared_limit[port]);
        info_quota[d]    <= outstanding < COUNT_W'(port_quota[port]);
        info_never[d]    <= !port_cfg[port].dmask[d] && shared_limit[port] == '0;
      end
    end
  end

  // ===========================================================================
  // Weighted grant of shared tags
  // ===========================================================================

  logic [NUM_DOMAINS-1:0] refused;
  logic [NUM_DOMAINS-1:0] eligible;
  logic [NUM_DOMAINS-1:0] rich;
  logic                   gain;
  logic [  DEFICIT_W-1:0] refill_gain[NUM_DOMAINS];

  nsk_sc_weight #(
      .NUM_DOMAINS(NUM_DOMAINS),
      .DEFICIT_W  (DEFICIT_W)
  ) u_weight (
      .weight(dom_weight),
      .gain  (refill_gain)
  );

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      rich[d] = deficit[d] >= SHARED_COST;
      tag_shared[d] = !info_reserved[d];
      tag_never[d] = info_ok[d] && info_never[d];
      tag_grant[d] = info_ok[d] && info_quota[d] && (info_reserved[d] || (info_free[d] && rich[d]));
      eligible[d]   = info_ok[d] && info_quota[d] && !info_reserved[d] && info_free[d]
                      && port_ready[info_port[d]] && port_active[info_port[d]];
    end
  end

  // A head refused its reply cells neither holds back nor takes gains while
  // it has enough deficit, because the wait for cells is not a tag wait.
  assign gain = (eligible != '0) && ((eligible & rich & ~refused) == '0);

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      refused <= '0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        deficit[d] <= '0;
      end
    end else begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        logic is_cand;
        is_cand = cand_valid && 32'(cand_dom) == d;

        if (head_change[d]) begin
          refused[d] <= 1'b0;
        end else if (is_cand && cand_refused) begin
          refused[d] <= 1'b1;
        end

        if (fifo_start[d]) begin
          deficit[d] <= SHARED_COST;
        end else if (!head_present[d]) begin
          deficit[d] <= '0;
        end else if (is_cand && cand_spend) begin
          deficit[d] <= deficit[d] - SHARED_COST;
        end else if (gain && eligible[d] && !(rich[d] && refused[d])) begin
          deficit[d] <= deficit[d] + refill_gain[d];
        end
      end
    end
  end

endmodule
