// =============================================================================
// nsk_tmr_reg_chk.sv : vote assertions and upset injection
// =============================================================================

module nsk_tmr_reg_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             load,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q,
    input logic             mismatch,
    input logic             uncorrectable,
    input logic [WIDTH-1:0] copy_a,
    input logic [WIDTH-1:0] copy_b,
    input logic [WIDTH-1:0] copy_c
);

  import nsk_upset_pkg::*;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Registration
  // ===========================================================================

  string path;
  int    index;

  // The checker path less its own instance name is the register path
  initial begin
    path = $sformatf("%m");
    for (int i = path.len() - 1; i > 0; i--) begin
      if (path[i] == ".") begin
        path = path.substr(0, i - 1);
        break;
      end
    end
    index = registry::add(path, WIDTH);
  end

  // ===========================================================================
  // Injection
  // ===========================================================================

  // Applied at a falling edge, so the flop holds the flipped value for half a
  // cycle and the vote rewrites it at the next rising edge. Force and release
  // deposit the value without a lasting driver.
  int unsigned             single_flips = 0;
  int unsigned             multi_flips = 0;
  flip_t                   requests         [$];
  logic        [WIDTH-1:0] mask_a;
  logic        [WIDTH-1:0] mask_b;
  logic        [WIDTH-1:0] mask_c;
  logic        [WIDTH-1:0] value_a;
  logic        [WIDTH-1:0] value_b;
  logic        [WIDTH-1:0] value_c;

  // With +upset_trace every injection event is printed with its masks
  bit                      upset_trace;

  initial upset_trace = $test$plusargs("upset_trace");

  always @(negedge clk) begin
    if (registry::pending != 0) begin
      registry::take(index, requests);
      if (requests.size() != 0) begin
        mask_a = '0;
        mask_b = '0;
        mask_c = '0;
        foreach (requests[i]) begin
          unique case (requests[i].copy)
            COPY_A:  mask_a[requests[i].bit_index] = ~mask_a[requests[i].bit_index];
            COPY_B:  mask_b[requests[i].bit_index] = ~mask_b[requests[i].bit_index];
            default: mask_c[requests[i].bit_index] = ~mask_c[requests[i].bit_index];
          endcase
        end
        value_a = copy_a ^ mask_a;
        value_b = copy_b ^ mask_b;
        value_c = copy_c ^ mask_c;
        if (mask_a != '0) begin
          force nsk_tmr_reg.copy_a = value_a;
          release nsk_tmr_reg.copy_a;
        end
        if (mask_b != '0) begin
          force nsk_tmr_reg.copy_b = value_b;
          release nsk_tmr_reg.copy_b;
        end
        if (mask_c != '0) begin
          force nsk_tmr_reg.copy_c = value_c;
          release nsk_tmr_reg.copy_c;
        end
        if (int'(mask_a != '0) + int'(mask_b != '0) + int'(mask_c != '0) > 1) multi_flips++;
        else single_flips++;
        registry::applied(index, requests,
                          int'(mask_a != '0) + int'(mask_b != '0) + int'(mask_c != '0));
        if (upset_trace) begin
          $display("[%0.3f us] upset hook: %s masks %h %h %h", $realtime / 1.0e6, path, mask_a,
                   mask_b, mask_c);
        end
      end
    end
  end

  // ===========================================================================
  // Vote
  // ===========================================================================

  logic single_upset;

  assign single_upset = mismatch && !uncorrectable;

  a_mismatch_flag :
  assert property (mismatch == ((copy_a != copy_b) || (copy_a != copy_c)));

  // A flip between the two edges may start a new difference
  a_repaired_next_edge :
  assert property (mismatch |=> !mismatch || (single_flips + multi_flips) != $past(
      single_flips + multi_flips
  ));

  // Two copies flipped in one bit outvote the third, so such a cycle is left out
  a_single_upset_keeps_value :
  assert property (single_upset && $past(
      rst_n
  ) && multi_flips == $past(
      multi_flips
  ) |-> q == $past(
      load ? d : q
  ));

  a_uncorrectable_copies_differ :
  assert property (uncorrectable |-> copy_a != copy_b && copy_a != copy_c && copy_b != copy_c);

endmodule

bind nsk_tmr_reg nsk_tmr_reg_chk #(
    .WIDTH(WIDTH)
) u_tmr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .load         (load),
    .d            (d),
    .q            (q),
    .mismatch     (mismatch),
    .uncorrectable(uncorrectable),
    .copy_a       (copy_a),
    .copy_b       (copy_b),
    .copy_c       (copy_c)
);
