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

  // The reservation arrives late through the forwarder's admission, so a
  // granted take is registered and added to the counts one cycle later. Every
  // count output is the register plus the pending take, which gives the same
  // value in every cycle as adding the take at once, and no path runs from
  // the reservation into the counters.

  // ===========================================================================
  // Pending take
  // ===========================================================================

  logic               take_valid;
  logic [  DOM_W-1:0] take_dom;
  logic [WORDS_W-1:0] take_min;
  logic [WORDS_W-1:0] take_pool;
  logic [CELLS_W-1:0] pending_min   [NUM_DOMAINS];
  logic [CELLS_W-1:0] pending_pool  [NUM_DOMAINS];
  logic [CELLS_W-1:0] pending_total;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      pending_min[d]  = '0;
      pending_pool[d] = '0;
      if (take_valid && 32'(take_dom) == d) begin
        pending_min[d]  = CELLS_W'(take_min);
        pending_pool[d] = CELLS_W'(take_pool);
      end
    end
    pending_total = take_valid ? CELLS_W'(take_pool) : '0;
  end

  // ===========================================================================
  // Counts
  // ===========================================================================

  logic [CELLS_W-1:0] min_base    [NUM_DOMAINS];
  logic [CELLS_W-1:0] pool_base   [NUM_DOMAINS];
  logic [CELLS_W-1:0] total_base;
  logic [CELLS_W-1:0] pool_release[NUM_DOMAINS];
  logic [CELLS_W-1:0] total_next;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_acct
    logic [CELLS_W-1:0] release_cells;
    logic [CELLS_W-1:0] release_pool;

    assign min_used[d]  = min_base[d] + pending_min[d];
    assign pool_used[d] = pool_base[d] + pending_pool[d];
    assign dom_cells[d] = min_used[d] + pool_used[d];

    // Released to the pool first while the domain holds pool cells
    always_comb begin
      release_cells = '0;
      if (wr_valid && 32'(wr_dom) == d) begin
        release_cells = CELLS_W'(wr_release) + CELLS_W'(wr_drop);
      end
      if (dom_load[d]) begin
        release_cells = release_cells + 1'b1;
      end
      release_pool = (release_cells < pool_used[d]) ? release_cells : pool_used[d];
    end

    assign pool_release[d] = release_pool;

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        min_base[d]  <= '0;
        pool_base[d] <= '0;
      end else begin
        min_base[d]  <= min_used[d] - (release_cells - release_pool);
        pool_base[d] <= pool_used[d] - release_pool;
      end
    end
  end

  assign pool_total = total_base + pending_total;

  always_comb begin
    total_next = pool_total;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      total_next = total_next - pool_release[d];
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      total_base <= '0;
    end else begin
      total_base <= total_next;
    end
  end

  // ===========================================================================
  // Reservation check
  // ===========================================================================

  // A request of n cells is granted when n fits in the free minimum of its
  // domain and the free pool together. Both are found for every domain from
  // the counts, so only the domain choice and one compare follow the request.
  logic [CELLS_W-1:0] min_free      [NUM_DOMAINS];
  logic [  CELLS_W:0] room          [NUM_DOMAINS];
  logic [CELLS_W-1:0] rsv_min_free;
  logic [  CELLS_W:0] rsv_room;
  logic [WORDS_W-1:0] rsv_take_min;
  logic [WORDS_W-1:0] rsv_take_pool;

  assign pool_free = (pool_cells > pool_total) ? pool_cells - pool_total : '0;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      min_free[d] = (CELLS_W'(dom_cfg[d].min_cells) > min_used[d])
                    ? CELLS_W'(dom_cfg[d].min_cells) - min_used[d] : '0;
      room[d] = {1'b0, min_free[d]} + {1'b0, pool_free};
    end
  end

  assign rsv_min_free = min_free[DOM_W'(rsv_domain)];
  assign rsv_room = room[DOM_W'(rsv_domain)];
  assign rsv_ready = rsv_valid && 32'(rsv_domain) < NUM_DOMAINS &&
      (CELLS_W + 1)'(rsv_cells) <= rsv_room;

  always_comb begin
    if (CELLS_W'(rsv_cells) < rsv_min_free) begin
      rsv_take_min = rsv_cells;
    end else begin
      rsv_take_min = WORDS_W'(rsv_min_free);
    end
    rsv_take_pool = rsv_cells - rsv_take_min;
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      take_valid <= 1'b0;
      take_dom   <= '0;
      take_min   <= '0;
      take_pool  <= '0;
    end else begin
      take_valid <= rsv_ready;
      take_dom   <= DOM_W'(rsv_domain);
      take_min   <= rsv_take_min;
      take_pool  <= rsv_take_pool;
    end
  end

endmodule
