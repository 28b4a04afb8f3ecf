// =============================================================================
// nsk_sc_merge_acct.sv : reply cell reservations per domain
// =============================================================================

module nsk_sc_merge_acct
  import nsk_pkg::*;
#(
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter int DOM_W       = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1,
    parameter int WORDS_W     = 5,
    parameter int CELLS_W     = 12
) (
    input  logic                       clk_core,
    input  logic                       rst_core_n,
    input  dom_cfg_t                   dom_cfg   [NUM_DOMAINS],
    input  logic     [           11:0] pool_cells,
    input  logic                       rsv_valid,
    input  logic     [  DOM_IDX_W-1:0] rsv_domain,
    input  logic     [    WORDS_W-1:0] rsv_cells,
    output logic                       rsv_ready,
    input  logic                       wr_valid,
    input  logic                       wr_drop,
    input  logic     [      DOM_W-1:0] wr_dom,
    input  logic     [    WORDS_W-1:0] wr_release,
    input  logic     [NUM_DOMAINS-1:0] dom_load,
    output logic     [    CELLS_W-1:0] min_used  [NUM_DOMAINS],
    output logic     [    CELLS_W-1:0] pool_used [NUM_DOMAINS],
    output logic     [    CELLS_W-1:0] pool_total,
    output logic     [    CELLS_W-1:0] pool_free,
    output logic     [    CELLS_W-1:0] dom_cells [NUM_DOMAINS]
);

  // ===========================================================================
  // Reservation check
  // ===========================================================================

  // Checked against the counts at the start of the cycle
  logic [CELLS_W-1:0] rsv_min_free;
  logic [CELLS_W-1:0] rsv_take_min;
  logic [CELLS_W-1:0] rsv_take_pool;

  always_comb begin
    logic [DOM_W-1:0] d;
    d = DOM_W'(rsv_domain);
    rsv_min_free  = (CELLS_W'(dom_cfg[d].min_cells) > CELLS_W'(min_used[d]))
                    ? CELLS_W'(dom_cfg[d].min_cells) - CELLS_W'(min_used[d]) : '0;
    rsv_take_min = (CELLS_W'(rsv_cells) < rsv_min_free) ? CELLS_W'(rsv_cells) : rsv_min_free;
    rsv_take_pool = CELLS_W'(rsv_cells) - rsv_take_min;
    pool_free = (pool_cells > pool_total) ? pool_cells - pool_total : '0;
  end

  assign rsv_ready = rsv_valid && 32'(rsv_domain) < NUM_DOMAINS && rsv_take_pool <= pool_free;

  // ===========================================================================
  // Counts per domain
  // ===========================================================================

  logic [CELLS_W-1:0] pool_release[NUM_DOMAINS];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_acct
    logic [CELLS_W-1:0] release_cells;
    logic [CELLS_W-1:0] release_pool;
    logic [CELLS_W-1:0] take_min;
    logic [CELLS_W-1:0] take_pool;

    always_comb begin
      release_cells = '0;
      if (wr_valid && 32'(wr_dom) == d) begin
        release_cells = CELLS_W'(wr_release) + CELLS_W'(wr_drop);
      end
      if (dom_load[d]) begin
        release_cells = release_cells + 1'b1;
      end
      release_pool = (release_cells < pool_used[d]) ? release_cells : pool_used[d];
      take_min     = '0;
      take_pool    = '0;
      if (rsv_ready && 32'(rsv_domain) == d) begin
        take_min  = rsv_take_min;
        take_pool = rsv_take_pool;
      end
    end

    assign pool_release[d] = release_pool;

    // The releases come from registers and the takes from the reservation,
    // which arrives late through the forwarder's admission. The releases are
    // therefore subtracted first and the take is added last.
    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        min_used[d]  <= '0;
        pool_used[d] <= '0;
      end else begin
        min_used[d]  <= (min_used[d] - (release_cells - release_pool)) + take_min;
        pool_used[d] <= (pool_used[d] - release_pool) + take_pool;
      end
    end

    assign dom_cells[d] = min_used[d] + pool_used[d];
  end

  // ===========================================================================
  // Pool total
  // ===========================================================================

  // At most one domain takes in a cycle, so the take enters once, after the
  // releases of every domain. A take never exceeds rsv_cells, so it is added
  // in the low WORDS_W bits and the carry selects a high part computed early.
  localparam int HIGH_W = CELLS_W - WORDS_W;

  logic [CELLS_W-1:0] pool_kept;
  logic [ HIGH_W-1:0] kept_high_next;
  logic [WORDS_W-1:0] pool_take;
  logic [  WORDS_W:0] low_sum;
  logic [CELLS_W-1:0] pool_total_next;

  always_comb begin
    pool_kept = pool_total;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      pool_kept = pool_kept - pool_release[d];
    end
  end

  assign kept_high_next = pool_kept[CELLS_W-1:WORDS_W] + 1'b1;
  assign pool_take = rsv_ready ? rsv_take_pool[WORDS_W-1:0] : '0;
  assign low_sum = {1'b0, pool_kept[WORDS_W-1:0]} + {1'b0, pool_take};
  assign pool_total_next = {
    low_sum[WORDS_W] ? kept_high_next : pool_kept[CELLS_W-1:WORDS_W], low_sum[WORDS_W-1:0]
  };

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      pool_total <= '0;
    end else begin
      pool_total <= pool_total_next;
    end
  end

endmodule
