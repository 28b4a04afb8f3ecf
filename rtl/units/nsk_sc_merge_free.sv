// =============================================================================
// nsk_sc_merge_free.sv : free reply cells, map and prefetch queue
// =============================================================================

module nsk_sc_merge_free #(
    parameter int NUM_CELLS   = 1024,
    parameter int CELL_W      = 10,
    parameter int NUM_TAILS   = 8,
    parameter int QUEUE_DEPTH = 4,
    parameter int GROUP_W     = (CELL_W + 1) / 2,
    parameter int GROUP_SIZE  = 1 << GROUP_W,
    parameter int NUM_GROUPS  = (NUM_CELLS + GROUP_SIZE - 1) / GROUP_SIZE,
    parameter int INDEX_W     = CELL_W - GROUP_W,
    parameter int COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input  logic                 clk_core,
    input  logic                 rst_core_n,
    input  logic                 take,
    input  logic                 give,
    input  logic [   CELL_W-1:0] give_cell,
    output logic [   CELL_W-1:0] free_cell,
    output logic [NUM_CELLS-1:0] free_map,
    output logic [   CELL_W-1:0] free_queue  [QUEUE_DEPTH],
    output logic [  COUNT_W-1:0] queue_count,
    output logic                 search_valid,
    output logic [  INDEX_W-1:0] search_group
);

  localparam int QUEUE_IDX_W = $clog2(QUEUE_DEPTH);

  // Groups beyond the cells are padding and stay empty
  localparam int MAP_BITS = NUM_GROUPS * GROUP_SIZE;

  if (NUM_TAILS + QUEUE_DEPTH > NUM_CELLS || INDEX_W > GROUP_W ||
      GROUP_SIZE > nsk_pkg::LOWEST_SET_SLOTS) begin : g_size_check
    $error("nsk_sc_merge_free: cell count too small for the tails, queue and groups");
  end

  // ===========================================================================
  // Tree searches
  // ===========================================================================

  // Log-depth tree, because a loop over the bits synthesizes to a ripple
  // chain as long as the vector
  function automatic logic two_or_more(input logic [GROUP_SIZE-1:0] bits);
    logic [GROUP_SIZE-1:0] any;
    logic [GROUP_SIZE-1:0] two;
    any = bits;
    two = '0;
    for (int level = 0; level < GROUP_W; level++) begin
      for (int node = 0; node < (GROUP_SIZE >> (level + 1)); node++) begin
        logic left_any;
        logic right_any;
        logic left_two;
        logic right_two;
        left_any  = any[2*node];
        right_any = any[2*node+1];
        left_two  = two[2*node];
        right_two = two[2*node+1];
        any[node] = left_any || right_any;
        two[node] = left_two || right_two || (left_any && right_any);
      end
    end
    return two[0];
  endfunction

  // ===========================================================================
  // Map state and reset contents
  // ===========================================================================

  logic [GROUP_SIZE-1:0] map        [ NUM_GROUPS];
  logic [GROUP_SIZE-1:0] map_next   [ NUM_GROUPS];
  logic [GROUP_SIZE-1:0] map_init   [ NUM_GROUPS];
  logic [    CELL_W-1:0] queue_next [QUEUE_DEPTH];
  logic [   COUNT_W-1:0] count_next;

  // The tails hold the first cells and the queue the next QUEUE_DEPTH
  always_comb begin
    for (int c = 0; c < MAP_BITS; c++) begin
      map_init[c/GROUP_SIZE][c%GROUP_SIZE] = c >= NUM_TAILS + QUEUE_DEPTH && c < NUM_CELLS;
    end
  end

  // ===========================================================================
  // Search stage 1: lowest group with a cell to spare
  // ===========================================================================

  logic [NUM_GROUPS-1:0] group_any;
  logic [NUM_GROUPS-1:0] group_two;
  logic [GROUP_SIZE-1:0] group_open;
  logic                  issue;
  logic [   GROUP_W-1:0] issue_group;

  // A group whose last cell is being taken by stage 2 is not offered again
  always_comb begin
    group_open = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      group_any[g]  = |map[g];
      group_two[g]  = two_or_more(map[g]);
      group_open[g] = group_any[g] && !(search_valid && 32'(search_group) == g && !group_two[g]);
    end
    issue_group = GROUP_W'(nsk_pkg::lowest_set(nsk_pkg::LOWEST_SET_SLOTS'(group_open)));
  end

  // Room is kept for the search result and one returned cell
  assign issue = |group_open && 32'(queue_count) + 32'(search_valid) <= QUEUE_DEPTH - 2;

  // ===========================================================================
  // Search stage 2: lowest cell of that group
  // ===========================================================================

  logic [GROUP_W-1:0] found_bit;
  logic [ CELL_W-1:0] found_cell;

  assign found_bit  = GROUP_W'(nsk_pkg::lowest_set(nsk_pkg::LOWEST_SET_SLOTS'(map[search_group])));
  assign found_cell = CELL_W'({search_group, found_bit});

  // ===========================================================================
  // Queue and map update
  // ===========================================================================

  logic give_queued;
  assign give_queued = give && 32'(queue_count) - 32'(take) + 32'(search_valid) < QUEUE_DEPTH;

  always_comb begin
    map_next   = map;
    queue_next = free_queue;
    count_next = queue_count;

    if (take) begin
      for (int i = 0; i < QUEUE_DEPTH - 1; i++) queue_next[i] = free_queue[i+1];
      count_next = count_next - 1'b1;
    end

    if (search_valid) begin
      map_next[search_group][found_bit] = 1'b0;
      queue_next[QUEUE_IDX_W'(count_next)] = found_cell;
      count_next = count_next + 1'b1;
    end

    // A returned cell skips the map while the queue has room
    if (give_queued) begin
      queue_next[QUEUE_IDX_W'(count_next)] = give_cell;
      count_next = count_next + 1'b1;
    end else if (give) begin
      map_next[give_cell[CELL_W-1:GROUP_W]][give_cell[GROUP_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      map          <= map_init;
      queue_count  <= COUNT_W'(QUEUE_DEPTH);
      search_valid <= 1'b0;
      search_group <= '0;
      for (int i = 0; i < QUEUE_DEPTH; i++) free_queue[i] <= CELL_W'(NUM_TAILS + i);
    end else begin
      map          <= map_next;
      free_queue   <= queue_next;
      queue_count  <= count_next;
      search_valid <= issue;
      search_group <= INDEX_W'(issue_group);
    end
  end

  assign free_cell = free_queue[0];

  for (genvar c = 0; c < NUM_CELLS; c++) begin : g_map
    assign free_map[c] = map[c/GROUP_SIZE][c%GROUP_SIZE];
  end

endmodule
