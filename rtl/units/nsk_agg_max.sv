// =============================================================================
// nsk_agg_max.sv : pipelined maximum over the ports of one domain
// =============================================================================

module nsk_agg_max #(
    parameter  int NUM_INPUTS = 47,
    parameter  int WIDTH      = 8,
    parameter  int STAGES     = 3,
    localparam int LEVELS     = (NUM_INPUTS > 1) ? $clog2(NUM_INPUTS) : 1
) (
    input  logic             clk_core,
    input  logic             rst_core_n,
    input  logic [WIDTH-1:0] value     [NUM_INPUTS],
    output logic [WIDTH-1:0] max_value
);

  // ===========================================================================
  // Comparison tree
  // ===========================================================================

  // Level l holds 2**l nodes and the leaves sit at level LEVELS. The root and
  // every second level above the leaves are registered, so the tree adds
  // LEVELS/2 rounded up cycles.
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    logic [WIDTH-1:0] node[1 << l];

    if (l == LEVELS) begin : g_leaves
      for (genvar i = 0; i < (1 << l); i++) begin : g_leaf
        if (i < NUM_INPUTS) begin : g_used
          assign node[i] = value[i];
        end else begin : g_pad
          assign node[i] = '0;
        end
      end
    end else begin : g_nodes
      for (genvar i = 0; i < (1 << l); i++) begin : g_node
        logic [WIDTH-1:0] left;
        logic [WIDTH-1:0] right;
        logic [WIDTH-1:0] larger;

        assign left   = g_level[l+1].node[2*i];
        assign right  = g_level[l+1].node[2*i+1];
        assign larger = (left > right) ? left : right;

        if ((LEVELS - l) % 2 == 0 || l == 0) begin : g_reg
          always_ff @(posedge clk_core) begin
            if (!rst_core_n) node[i] <= '0;
            else node[i] <= larger;
          end
        end else begin : g_comb
          assign node[i] = larger;
        end
      end
    end
  end

  // Builds with fewer ports pad the tree to the same latency
  localparam int TREE_STAGES = (LEVELS + 1) / 2;
  localparam int PAD_STAGES = (STAGES > TREE_STAGES) ? STAGES - TREE_STAGES : 0;

  logic [WIDTH-1:0] pad_q[PAD_STAGES+1];

  assign pad_q[0] = g_level[0].node[0];

  for (genvar s = 1; s <= PAD_STAGES; s++) begin : g_pad
    always_ff @(posedge clk_core) begin
      if (!rst_core_n) pad_q[s] <= '0;
      else pad_q[s] <= pad_q[s-1];
    end
  end

  assign max_value = pad_q[PAD_STAGES];

endmodule
