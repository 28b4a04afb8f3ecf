// =============================================================================
// nsk_cov_fc_arb.sv : command selector cover points
// =============================================================================

module nsk_cov_fc_arb
  import nsk_pkg::*;
#(
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
    input logic                     clk_core,
    input logic                     rst_core_n,
    input logic                     sel,
    input logic                     decide,
    input cmd_t                     up_cmd      [NUM_POSITIONS],
    input cmd_t                     pos_cmd     [NUM_POSITIONS],
    input logic   [NUM_DOMAINS-1:0] head_grant,
    input logic   [NUM_DOMAINS-1:0] grant_first,
    input code_t                    head_code   [  NUM_DOMAINS],
    input dmask_t                   throttle_on,
    input logic                     timed_merged,
    input logic                     timed_placed
);

  // Import std explicitly. A covergroup parsed ahead of the testbench
  // otherwise hides std::mailbox from it in this Verilator release (5.052).
  import std::*;

  typedef enum logic [2:0] {
    KIND_NONE         = 3'd0,
    KIND_THROTTLE_ON  = 3'd1,
    KIND_THROTTLE_OFF = 3'd2,
    KIND_FIFO_CLEAR   = 3'd3,
    KIND_TIME_SYNC    = 3'd4,
    KIND_RESERVED     = 3'd5,
    KIND_GENERIC      = 3'd6
  } cmd_kind_e;

  typedef enum logic [1:0] {
    SRC_NONE     = 2'd0,
    SRC_UPSTREAM = 2'd1,
    SRC_HUB      = 2'd2,
    SRC_MERGED   = 2'd3
  } cmd_source_e;

  function automatic cmd_kind_e kind_of(input cmd_t cmd);
    if (cmd.mask == '0 || cmd.code == CODE_NONE) return KIND_NONE;
    if (cmd.code == CODE_THROTTLE_ON) return KIND_THROTTLE_ON;
    if (cmd.code == CODE_THROTTLE_OFF) return KIND_THROTTLE_OFF;
    if (cmd.code == CODE_FIFO_CLEAR) return KIND_FIFO_CLEAR;
    if (cmd.code == CODE_TIME_SYNC) return KIND_TIME_SYNC;
    if (cmd.code <= CODE_RSVD_LAST) return KIND_RESERVED;
    return KIND_GENERIC;
  endfunction

  function automatic cmd_source_e source_of(input cmd_t up, input cmd_t pos);
    if (pos.mask == '0) return SRC_NONE;
    if (up.mask == '0) return SRC_HUB;
    if (pos.mask == up.mask) return SRC_UPSTREAM;
    return SRC_MERGED;
  endfunction

  // ===========================================================================
  // Decision summary
  // ===========================================================================

  cmd_kind_e                     kind           [NUM_POSITIONS];
  cmd_source_e                   source         [NUM_POSITIONS];
  logic        [NUM_DOMAINS-1:0] merged;
  logic                          merged_up;
  logic                          merged_hub;
  logic        [            1:0] throttle_src;
  logic                          merged_up_q;
  logic                          merged_hub_q;
  logic        [            1:0] throttle_src_q;
  logic                          timed_merged_q;
  logic                          timed_placed_q;

  always_comb begin
    for (int k = 0; k < NUM_POSITIONS; k++) begin
      kind[k]   = kind_of(pos_cmd[k]);
      source[k] = source_of(up_cmd[k], pos_cmd[k]);
    end

    merged     = head_grant & ~grant_first;
    merged_up  = 1'b0;
    merged_hub = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (merged[d]) begin
        if ((up_cmd[0].mask != '0 && up_cmd[0].code == head_code[d]) ||
            (up_cmd[1].mask != '0 && up_cmd[1].code == head_code[d])) begin
          merged_up = 1'b1;
        end else begin
          merged_hub = 1'b1;
        end
      end
    end

    throttle_src = {
      throttle_on != '0,
      up_cmd[POS_THROTTLE].code == CODE_THROTTLE_ON && up_cmd[POS_THROTTLE].mask != '0
    };
  end

  // Merges are decided the cycle before the sel cycle that samples them
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      merged_up_q    <= 1'b0;
      merged_hub_q   <= 1'b0;
      throttle_src_q <= '0;
      timed_merged_q <= 1'b0;
      timed_placed_q <= 1'b0;
    end else if (decide) begin
      merged_up_q    <= merged_up;
      merged_hub_q   <= merged_hub;
      throttle_src_q <= throttle_src;
      timed_merged_q <= timed_merged;
      timed_placed_q <= timed_placed;
    end
  end

  // ===========================================================================
  // Positions, kinds and sources
  // ===========================================================================

  covergroup cg_fc_arb_position @(posedge clk_core iff (rst_core_n && sel));
    cp_kind0: coverpoint kind[POS_FC_SLOT] {
      bins none = {KIND_NONE};
      bins throttle_on = {KIND_THROTTLE_ON};
      bins throttle_off = {KIND_THROTTLE_OFF};
      bins fifo_clear = {KIND_FIFO_CLEAR};
      bins time_sync = {KIND_TIME_SYNC};
      bins generic = {KIND_GENERIC};
      ignore_bins reserved = {KIND_RESERVED};
    }
    cp_kind1: coverpoint kind[POS_SHARED_A] {
      bins none = {KIND_NONE};
      bins throttle_on = {KIND_THROTTLE_ON};
      bins throttle_off = {KIND_THROTTLE_OFF};
      bins fifo_clear = {KIND_FIFO_CLEAR};
      bins time_sync = {KIND_TIME_SYNC};
      bins generic = {KIND_GENERIC};
      ignore_bins reserved = {KIND_RESERVED};
    }
    cp_kind2: coverpoint kind[POS_THROTTLE] {
      bins none = {KIND_NONE};
      bins throttle_on = {KIND_THROTTLE_ON};
      illegal_bins other = {KIND_THROTTLE_OFF, KIND_FIFO_CLEAR, KIND_TIME_SYNC,
                            KIND_RESERVED, KIND_GENERIC};
    }
    cp_source0: coverpoint source[POS_FC_SLOT] {
      bins upstream = {SRC_UPSTREAM}; bins hub = {SRC_HUB}; bins merged = {SRC_MERGED};
    }
    cp_source1: coverpoint source[POS_SHARED_A] {
      bins upstream = {SRC_UPSTREAM}; bins hub = {SRC_HUB}; bins merged = {SRC_MERGED};
    }
  endgroup

  // ===========================================================================
  // Merged codes and the reserved position
  // ===========================================================================

  covergroup cg_fc_arb_merge @(posedge clk_core iff (rst_core_n && sel));
    cp_local_into_upstream: coverpoint merged_up_q {bins hit = {1'b1};}
    cp_local_into_local: coverpoint merged_hub_q {bins hit = {1'b1};}
    cp_timed: coverpoint {
      timed_merged_q, timed_placed_q
    } {
      bins placed = {2'b01}; bins merged = {2'b10};
    }
    cp_throttle: coverpoint throttle_src_q {
      bins upstream = {2'b01}; bins local_on = {2'b10}; bins both = {2'b11};
    }
  endgroup

  cg_fc_arb_position cov_position = new();
  cg_fc_arb_merge    cov_merge    = new();

endmodule

bind nsk_fc_arb nsk_cov_fc_arb #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_cov (
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .sel         (sel),
    .decide      (decide),
    .up_cmd      (up_cmd),
    .pos_cmd     (pos_cmd),
    .head_grant  (head_grant),
    .grant_first (grant_first),
    .head_code   (domcmd.head_code),
    .throttle_on (domcmd.throttle_on),
    .timed_merged(u_select.cand_merged[NUM_DOMAINS]),
    .timed_placed(u_select.cand_placed[NUM_DOMAINS])
);
