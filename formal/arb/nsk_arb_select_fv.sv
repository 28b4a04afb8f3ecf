// =============================================================================
// nsk_arb_select_fv.sv : bounded wait of the command selector
// =============================================================================

module nsk_arb_select_fv
  import nsk_pkg::*;
#(
  parameter int NUM_DOMAINS = 4,
  localparam int PTR_W      = $clog2(NUM_DOMAINS)
) (
  input logic                   clk,
  input logic                   rst_n,
  input logic [1:0]             pos_limit,
  input logic [NUM_DOMAINS-1:0] head_valid,
  input code_t                  head_code   [NUM_DOMAINS],
  input cmd_t                   up_cmd      [NUM_POSITIONS],
  input dmask_t                 throttle_on,
  input logic                   timed_valid,
  input cmd_t                   timed_cmd
);

  // ===========================================================================
  // Selector with its round-robin pointer
  // ===========================================================================

  logic [PTR_W-1:0]       rr_ptr;
  logic [PTR_W-1:0]       rr_next;
  cmd_t                   pos_cmd     [NUM_POSITIONS];
  logic [NUM_DOMAINS-1:0] head_grant;
  logic [NUM_DOMAINS-1:0] grant_first;
  logic                   timed_grant;

  nsk_arb_select #(
    .NUM_DOMAINS(NUM_DOMAINS)
  ) u_select (
    .up_cmd     (up_cmd),
    .pos_limit  (pos_limit),
    .rr_ptr     (rr_ptr),
    .head_valid (head_valid),
    .head_code  (head_code),
    .throttle_on(throttle_on),
    .timed_valid(timed_valid),
    .timed_cmd  (timed_cmd),
    .pos_cmd    (pos_cmd),
    .head_grant (head_grant),
    .grant_first(grant_first),
    .timed_grant(timed_grant),
    .rr_next    (rr_next)
  );

  // One decision per cycle stands for one decision per frame
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_ptr <= '0;
    end else begin
      rr_ptr <= rr_next;
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic past_valid;

`ifdef FORMAL
  // The proof starts in reset
  logic f_first = 1'b1;

  always_ff @(posedge clk) f_first <= 1'b0;

  always_comb begin
    if (f_first) assume (!rst_n);
  end
`endif

  always_ff @(posedge clk) begin
    if (!rst_n) past_valid <= 1'b0;
    else        past_valid <= 1'b1;
  end

  // A queue head holds its command until it is taken, and upstream leaves
  // positions 0 and 1 free, with the default limit of one position
  logic [NUM_DOMAINS-1:0] held_valid;
  code_t                  held_code [NUM_DOMAINS];

  always_ff @(posedge clk) begin
    held_valid <= head_valid & ~head_grant;
    held_code  <= head_code;
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_env
    always_comb begin
      if (rst_n && past_valid && held_valid[d]) begin
        assume (head_valid[d]);
        assume (head_code[d] == held_code[d]);
      end
      if (head_valid[d]) assume (head_code[d] != CODE_NONE);
    end
  end

  always_comb begin
    assume (pos_limit == 2'd1);
    assume (up_cmd[0].mask == '0);
    assume (up_cmd[1].mask == '0);
  end

  // ===========================================================================
  // Bounded wait: a waiting head is taken within NUM_DOMAINS decisions
  // ===========================================================================

  logic [3:0] wait_count [NUM_DOMAINS];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_wait
    always_ff @(posedge clk) begin
      if (!rst_n || !head_valid[d] || head_grant[d]) begin
        wait_count[d] <= '0;
      end else begin
        wait_count[d] <= wait_count[d] + 1'b1;
      end
    end

    always_comb begin
      if (rst_n && past_valid) begin
        assert (wait_count[d] < 4'(NUM_DOMAINS));
      end
    end

    // The bound is reached, so the proof is not vacuous
    always_comb begin
      if (rst_n && past_valid) cover (wait_count[d] == 4'(NUM_DOMAINS - 1));
    end

`ifndef FORMAL
    // Same property as concurrent SVA, for simulation
    a_bounded_wait: assert property (@(posedge clk) disable iff (!rst_n)
      head_valid[d] && !head_grant[d] |-> wait_count[d] < 4'(NUM_DOMAINS - 1));
`endif
  end

endmodule
