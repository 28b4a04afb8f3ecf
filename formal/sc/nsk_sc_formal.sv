// =============================================================================
// nsk_sc_formal.sv : reply buffer proof harness at four ports
// =============================================================================

module nsk_sc_formal
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS    = 4,
    parameter int NUM_DOMAINS  = 2,
    parameter int REPLY_WORDS  = 16,
    parameter int REPLY_WINDOW = 2
) (
    input logic                      clk_core,
    input logic                      rst_core_n,
    // Lanes
    input logic                      up_eof,
    input logic                      up_crc_ok,
    input dn_frame_t                 up_dn,
    input logic      [NUM_PORTS-1:0] dn_eof,
    input logic      [NUM_PORTS-1:0] dn_crc_ok,
    input up_frame_t                 dn_frame        [NUM_PORTS],
    input logic      [NUM_PORTS-1:0] dn_lost,
    input logic                      up_take,
    // Forwarder side of the allocation interface
    input logic                      rsv_valid,
    input logic                      rsv_domain,
    input logic                      rsv_two,
    input logic                      complete_valid,
    input logic                      complete_domain,
    input logic                      complete_release,
    input logic                      complete_drop,
    input logic                      lookup_hit,
    input logic                      lookup_domain,
    input logic                      lookup_release,
    input logic                      lookup_drop,
    input logic      [NUM_PORTS-1:0] reset_start,
    input logic                      orphans_held
);

  localparam int CELLS = REPLY_WORDS / 2;

  nsk_cfg_if #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) cfg ();
  nsk_lane_rx_if up_rx ();
  nsk_dn_rx_if #(.NUM_PORTS(NUM_PORTS)) dn_rx ();
  nsk_scdn_if #(.NUM_PORTS(NUM_PORTS)) scdn ();
  nsk_sc_alloc_if #(.NUM_PORTS(NUM_PORTS)) alloc ();
  nsk_upreply_if upreply ();
  nsk_credit_if #(.NUM_PORTS(NUM_PORTS)) credit ();
  nsk_stat_if #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) stat ();

  // ===========================================================================
  // Lanes and upstream, free
  // ===========================================================================

  assign up_rx.eof    = up_eof;
  assign up_rx.sof    = 1'b0;
  assign up_rx.crc_ok = up_crc_ok;
  assign up_rx.dn     = up_dn;
  assign up_rx.lost   = 1'b0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign dn_rx.frame[p] = dn_frame[p];
  end

  assign dn_rx.up      = '1;
  assign dn_rx.sof     = '0;
  assign dn_rx.eof     = dn_eof;
  assign dn_rx.crc_ok  = dn_crc_ok;
  assign dn_rx.relock  = '0;
  assign dn_rx.lost    = dn_lost;
  assign upreply.taken = up_take && upreply.valid;
  assign scdn.valid    = '0;
  assign scdn.taken    = '0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_scdn
    assign scdn.frame[p] = '0;
  end

  // ===========================================================================
  // Configuration: free initial values, held, within the cells
  // ===========================================================================

  logic [ 9:0] min_cells  [NUM_DOMAINS];
  logic [11:0] pool_cells;

  always_ff @(posedge clk_core) begin
    min_cells  <= min_cells;
    pool_cells <= pool_cells;
  end

  always_comb begin
    cfg.glb            = '0;
    cfg.glb.pool_cells = pool_cells;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      cfg.dom[d]           = '0;
      cfg.dom[d].weight    = 4'(d + 1);
      cfg.dom[d].min_cells = min_cells[d];
    end
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p] = '0;
  end

  always_comb begin
    assume (32'(min_cells[0]) + 32'(min_cells[1]) + 32'(pool_cells) <= CELLS - NUM_DOMAINS);
  end

  logic init = 1'b1;
  always_ff @(posedge clk_core) init <= 1'b0;
  always_comb begin
    if (init) assume (!rst_core_n);
  end

  // ===========================================================================
  // Forwarder contract: it writes at most the cells it reserved
  // ===========================================================================

  logic [4:0] owed[NUM_DOMAINS];  // reserved cells not yet written

  assign alloc.rsv_valid        = rsv_valid;
  assign alloc.rsv_domain       = 3'(rsv_domain);
  assign alloc.rsv_cells        = rsv_two ? 5'd2 : 5'd1;
  assign alloc.complete_valid   = complete_valid;
  assign alloc.complete_domain  = 3'(complete_domain);
  assign alloc.complete_tag     = '0;
  assign alloc.complete_gen     = '0;
  assign alloc.complete_status  = ST_TIMEOUT;
  assign alloc.complete_data    = '0;
  assign alloc.complete_release = 5'(complete_release);
  assign alloc.complete_drop    = complete_drop;
  assign alloc.lookup_hit       = lookup_hit && alloc.lookup_valid;
  assign alloc.lookup_domain    = 3'(lookup_domain);
  assign alloc.lookup_up_tag    = '0;
  assign alloc.lookup_up_gen    = '0;
  assign alloc.lookup_up_status = ST_OK;
  assign alloc.lookup_release   = 5'(lookup_release);
  assign alloc.lookup_drop      = lookup_drop;
  assign alloc.reset_start      = reset_start;
  assign alloc.orphans_held     = orphans_held;

  // Payload bits that carry only data are held at zero to keep the proof small
  always_comb begin
    assume (up_dn.payload[33:0] == '0);
    assume (up_dn.fc == '0);
    for (int p = 0; p < NUM_PORTS; p++) begin
      assume (dn_frame[p].payload[21:16] == '0);
      assume (dn_frame[p].payload[10:0] == '0);
      assume (dn_frame[p].throttled == '0 && dn_frame[p].fill == '0);
      assume (dn_frame[p].fill_dom == '0 && dn_frame[p].almost_full == '0);
      assume (dn_frame[p].error == '0);
    end
  end

  always_comb begin
    if (complete_valid) begin
      assume (owed[complete_domain] >= 5'(1) + 5'(complete_release));
    end
    if (lookup_hit) begin
      assume (owed[lookup_domain] >= 5'(1) + 5'(lookup_release));
    end
    if (complete_valid && lookup_hit) begin
      assume (complete_domain != lookup_domain);
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_owed
    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        owed[d] <= '0;
      end else begin
        owed[d] <= owed[d]
                   + ((alloc.rsv_ready && 32'(rsv_domain) == d) ? alloc.rsv_cells : 5'd0)
                   - ((alloc.complete_ready && 32'(complete_domain) == d)
                      ? 5'd1 + 5'(complete_release) : 5'd0)
                   - ((alloc.lookup_hit && 32'(lookup_domain) == d)
                      ? 5'd1 + 5'(lookup_release) : 5'd0);
      end
    end
  end

  // ===========================================================================
  // Reserved cells per domain
  // ===========================================================================

  // A reservation is owed by the forwarder, then in the write stage, then on
  // a list, then in a read, until the read gives it back
  logic [31:0] cells_placed[NUM_DOMAINS];
  logic        owed_match;

  always_comb begin
    owed_match = 1'b1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      cells_placed[d] = 32'(owed[d]) + 32'(u_merge.list_count[d])
                        + 32'(u_merge.rd_pend && 32'(u_merge.rd_dom) == d);
      if (u_merge.wr_valid && 32'(u_merge.wr_dom) == d) begin
        cells_placed[d] = cells_placed[d] + 32'd1 + 32'(u_merge.wr_release);
      end
      owed_match = owed_match && cells_placed[d] == 32'(stat.sc_dom_cells[d]);
    end
  end

  // A reservation inside the unused minimum is always granted
  logic [11:0] min_free;
  assign min_free = 12'(min_cells[rsv_domain]) - u_merge.min_used[rsv_domain];

  always_ff @(posedge clk_core) begin
    if (rst_core_n) begin
      a_owed_match : assert (owed_match);
      a_min_granted : assert (!(rsv_valid && 12'(alloc.rsv_cells) <= min_free) || alloc.rsv_ready);
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  logic [31:0] cells_listed;
  always_comb begin
    cells_listed = 32'(u_merge.rd_pend);
    for (int d = 0; d < NUM_DOMAINS; d++) cells_listed = cells_listed + 32'(u_merge.list_count[d]);
  end

  always_ff @(posedge clk_core) begin
    if (rst_core_n) begin
      c_all_held : cover (cells_listed == 32'(CELLS - NUM_DOMAINS));
      c_last_cell : cover (u_merge.write_now && u_merge.free_map == '0 && u_merge.queue_count == 1);
      c_map_return : cover (u_merge.rd_pend && u_merge.free_map != '0 && u_merge.queue_count == 3);
      c_long_read : cover (u_merge.rd_pend && u_merge.list_count[1] == 12'd3);
    end
  end

  // ===========================================================================
  // Merger
  // ===========================================================================

  nsk_sc_merge #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .REPLY_WORDS (REPLY_WORDS),
      .REPLY_WINDOW(REPLY_WINDOW),
      .CELL_W      ($clog2(CELLS))
  ) u_merge (
      .clk_core  (clk_core),
      .rst_core_n(rst_core_n),
      .cfg       (cfg),
      .up_rx     (up_rx),
      .dn_rx     (dn_rx),
      .alloc     (alloc),
      .scdn      (scdn),
      .upreply   (upreply),
      .credit    (credit),
      .stat      (stat)
  );

endmodule
