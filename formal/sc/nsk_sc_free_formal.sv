// =============================================================================
// nsk_sc_free_formal.sv : free reply cell supply, inductive proof
// =============================================================================

module nsk_sc_free_formal #(
    parameter int NUM_CELLS   = 16,
    parameter int CELL_W      = 4,
    parameter int NUM_TAILS   = 2,
    parameter int QUEUE_DEPTH = 4
) (
    input logic              clk_core,
    input logic              rst_core_n,
    input logic              take,
    input logic              give,
    input logic [CELL_W-1:0] give_cell
);

  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int GROUP_W = (CELL_W + 1) / 2;
  localparam int GROUP_SIZE = 1 << GROUP_W;
  localparam int INDEX_W = CELL_W - GROUP_W;

  logic [   CELL_W-1:0] free_cell;
  logic [NUM_CELLS-1:0] free_map;
  logic [   CELL_W-1:0] free_queue   [QUEUE_DEPTH];
  logic [  COUNT_W-1:0] queue_count;
  logic                 search_valid;
  logic [  INDEX_W-1:0] search_group;

  nsk_sc_merge_free #(
      .NUM_CELLS  (NUM_CELLS),
      .CELL_W     (CELL_W),
      .NUM_TAILS  (NUM_TAILS),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_free (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .take        (take),
      .give        (give),
      .give_cell   (give_cell),
      .free_cell   (free_cell),
      .free_map    (free_map),
      .free_queue  (free_queue),
      .queue_count (queue_count),
      .search_valid(search_valid),
      .search_group(search_group)
  );

  // ===========================================================================
  // Environment: the cells it holds, given back only once
  // ===========================================================================

  logic                 init = 1'b1;
  logic [NUM_CELLS-1:0] held;
  logic [NUM_CELLS-1:0] held_init;

  always_comb begin
    for (int c = 0; c < NUM_CELLS; c++) held_init[c] = c < NUM_TAILS;
  end

  always_ff @(posedge clk_core) begin
    init <= 1'b0;
    if (!rst_core_n) begin
      held <= held_init;
    end else begin
      if (take) held[free_cell] <= 1'b1;
      if (give) held[give_cell] <= 1'b0;
    end
  end

  // The reservations of the merger allow a take only while a cell is free
  always_comb begin
    if (init) assume (!rst_core_n);
    if (give) assume (32'(give_cell) < NUM_CELLS && held[give_cell]);
    if (take) assume (32'($countones(held)) < NUM_CELLS);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic [NUM_CELLS-1:0] owned_once;
  logic                 queue_cells;
  logic                 search_group_any;

  always_comb begin
    queue_cells = 1'b1;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      if (32'(i) < 32'(queue_count)) queue_cells = queue_cells && 32'(free_queue[i]) < NUM_CELLS;
    end
    for (int c = 0; c < NUM_CELLS; c++) begin
      logic [3:0] owners;
      owners = 4'(held[c]) + 4'(free_map[c]);
      for (int i = 0; i < QUEUE_DEPTH; i++) begin
        owners = owners + 4'(32'(i) < 32'(queue_count) && 32'(free_queue[i]) == c);
      end
      owned_once[c] = owners == 4'd1;
    end
    search_group_any = 1'b0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      if (c / GROUP_SIZE == 32'(search_group)) search_group_any = search_group_any || free_map[c];
    end
  end

  // A take always finds a cell, every cell has exactly one owner
  always_comb begin
    if (!init && rst_core_n) begin
      a_take_finds_cell : assert (!take || queue_count != '0);
    end
    if (!init) begin
      a_owned_once : assert (&owned_once);
      a_queue_cells : assert (queue_cells);
      a_queue_bound : assert (32'(queue_count) + 32'(search_valid) <= QUEUE_DEPTH);
      a_search_group : assert (!search_valid || search_group_any);
      a_queue_ahead :
      assert (!(free_map != '0 || search_valid) || 32'(queue_count) + 32'(search_valid) >= 2);
    end
  end

endmodule
