// =============================================================================
// nsk_arb_select_sim.sv : bounded-wait assertion run in simulation
// =============================================================================

module nsk_arb_select_sim;
  import nsk_pkg::*;

  localparam int NUM_DOMAINS = 4;
  localparam int CYCLES      = 20000;

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic [1:0]             pos_limit;
  logic [NUM_DOMAINS-1:0] head_valid;
  code_t                  head_code [NUM_DOMAINS];
  cmd_t                   up_cmd    [NUM_POSITIONS];
  dmask_t                 throttle_on;
  logic                   timed_valid;
  cmd_t                   timed_cmd;

  nsk_arb_select_fv #(
    .NUM_DOMAINS(NUM_DOMAINS)
  ) u_fv (
    .clk        (clk),
    .rst_n      (rst_n),
    .pos_limit  (pos_limit),
    .head_valid (head_valid),
    .head_code  (head_code),
    .up_cmd     (up_cmd),
    .throttle_on(throttle_on),
    .timed_valid(timed_valid),
    .timed_cmd  (timed_cmd)
  );

  always #5 clk = ~clk;

  int max_wait = 0;

  always @(posedge clk) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (int'(u_fv.wait_count[d]) > max_wait) max_wait = int'(u_fv.wait_count[d]);
    end
  end

  // Stimulus within the proof's assumptions
  initial begin
    rst_n       = 1'b0;
    pos_limit   = 2'd1;
    head_valid  = '0;
    throttle_on = '0;
    timed_valid = 1'b0;
    timed_cmd   = '0;
    for (int k = 0; k < NUM_POSITIONS; k++) up_cmd[k] = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) head_code[d] = CODE_NONE;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < CYCLES; n++) begin
      @(negedge clk);
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (!u_fv.held_valid[d]) begin
          head_valid[d] = ($urandom % 4) != 0;
          head_code[d]  = code_t'(1 + ($urandom % 3));
        end
      end
      up_cmd[POS_THROTTLE] = ($urandom % 2) ? '{code: CODE_THROTTLE_ON, mask: dmask_t'($urandom)} : '0;
      throttle_on = dmask_t'($urandom % 16);
      timed_valid = ($urandom % 3) == 0;
      timed_cmd   = '{code: code_t'($urandom % 8), mask: dmask_t'($urandom)};
    end
    if (max_wait == 0) begin
      $display("FAIL nsk_arb_select_sim: no head ever waited, the check saw nothing");
    end else begin
      $display("PASS nsk_arb_select_sim: longest wait %0d decisions", max_wait);
    end
    $finish;
  end

endmodule
