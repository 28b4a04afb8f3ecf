// =============================================================================
// nsk_reset_tree_chk.sv : bound assertions of the reset tree
// =============================================================================

module nsk_reset_tree_chk
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS   = 1,
    parameter int NUM_LEAVES  = 1,
    parameter int NUM_ENABLES = 1,
    parameter int RESET_DELAY = 3
) (
    input logic                               clk_core,
    input logic                               rst_core_n,
    input logic                               clk_helper,
    input logic                               rst_helper_n,
    input logic [ NUM_LEAVES-1:0]             rst_leaf_n,
    input logic [NUM_ENABLES-1:0]             out_enable,
    input logic                               rst_helper_leaf_n,
    input logic                               PREADY,
    input logic                               PSLVERR,
    input logic [     WORD_W-1:0]             up_tx_word,
    input logic [  NUM_PORTS-1:0][WORD_W-1:0] dn_tx_word
);

  default clocking cb @(posedge clk_core);
  endclocking

  // ===========================================================================
  // Start
  // ===========================================================================

  // The tree registers have no reset and the simulator starts them at random
  // values, so the units would run on random resets for the first edges
  // while the pin is already low. They are started as a pin held low since
  // power-up leaves them, which lets the unit checkers rely on their resets.
  initial begin
    force nsk_top.u_rst_root.level_q = '0;
    force nsk_top.u_rst_branch.level_q = '0;
    force nsk_top.u_rst_leaf.level_q = '0;
    force nsk_top.u_out_enable.level_q = '0;
    force nsk_top.u_helper_root.level_q = '0;
    force nsk_top.g_helper[1].u_helper_level.level_q = '0;
    force nsk_top.g_helper[2].u_helper_level.level_q = '0;
    release nsk_top.u_rst_root.level_q;
    release nsk_top.u_rst_branch.level_q;
    release nsk_top.u_rst_leaf.level_q;
    release nsk_top.u_out_enable.level_q;
    release nsk_top.u_helper_root.level_q;
    release nsk_top.g_helper[1].u_helper_level.level_q;
    release nsk_top.g_helper[2].u_helper_level.level_q;
  end

  // ===========================================================================
  // Pin history
  // ===========================================================================

  // The tree starts from unknown values, so nothing is checked until the pin
  // has been sampled RESET_DELAY times
  int unsigned                 core_edges = 0;
  int unsigned                 helper_edges = 0;
  logic        [RESET_DELAY:1] core_pin;
  logic        [RESET_DELAY:1] helper_pin;

  always @(posedge clk_core) begin
    if (core_edges <= RESET_DELAY) core_edges <= core_edges + 1;
    core_pin <= {core_pin[RESET_DELAY-1:1], rst_core_n};
  end

  always @(posedge clk_helper) begin
    if (helper_edges <= RESET_DELAY) helper_edges <= helper_edges + 1;
    helper_pin <= {helper_pin[RESET_DELAY-1:1], rst_helper_n};
  end

  logic core_history;
  logic helper_history;

  assign core_history   = core_edges > RESET_DELAY;
  assign helper_history = helper_edges > RESET_DELAY;

  // ===========================================================================
  // Delay from the pin
  // ===========================================================================

  // A leaf follows the pin by exactly RESET_DELAY edges, and the enables are
  // low while any of the last RESET_DELAY samples was low
  a_leaf_delay :
  assert property (disable iff (!core_history) rst_leaf_n == {NUM_LEAVES{core_pin[RESET_DELAY]}});

  a_enable_delay :
  assert property (disable iff (!core_history) out_enable == {NUM_ENABLES{&core_pin}});

  a_helper_delay :
  assert property (@(posedge clk_helper) disable iff (!helper_history)
      rst_helper_leaf_n == helper_pin[RESET_DELAY]);

  // ===========================================================================
  // Quiet outputs
  // ===========================================================================

  // From the first low edge of the pin until every leaf has released its
  // unit, no transfer completes and every transmit word is zero
  logic quiet;

  assign quiet = !PREADY && !PSLVERR && up_tx_word == '0 && dn_tx_word == '0;

  a_quiet_pin :
  assert property (disable iff (!core_history) !rst_core_n |=> quiet);

  a_quiet_leaf :
  assert property (disable iff (!core_history) !(&rst_leaf_n) |-> quiet);

endmodule

bind nsk_top nsk_reset_tree_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_LEAVES (NUM_LEAVES),
    .NUM_ENABLES(NUM_ENABLES),
    .RESET_DELAY(RESET_DELAY)
) u_reset_tree_chk (
    .clk_core         (clk_core),
    .rst_core_n       (rst_core_n),
    .clk_helper       (clk_helper),
    .rst_helper_n     (rst_helper_n),
    .rst_leaf_n       (rst_leaf_n),
    .out_enable       (out_enable),
    .rst_helper_leaf_n(rst_helper_q[RESET_DELAY-1]),
    .PREADY           (PREADY),
    .PSLVERR          (PSLVERR),
    .up_tx_word       (up_tx_word),
    .dn_tx_word       (dn_tx_word)
);
