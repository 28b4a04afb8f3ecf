// =============================================================================
// nsk_arb_select.sv : hub-wide command selector, one decision per frame
// =============================================================================

module nsk_arb_select
  import nsk_pkg::*;
#(
    parameter  int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS,
    localparam int PTR_W       = $clog2(NUM_DOMAINS)
) (
    input  cmd_t                     up_cmd     [NUM_POSITIONS],
    input  logic   [            1:0] pos_limit,
    input  logic   [      PTR_W-1:0] rr_ptr,
    input  logic   [NUM_DOMAINS-1:0] head_valid,
    input  code_t                    head_code  [  NUM_DOMAINS],
    input  dmask_t                   throttle_on,
    input  logic                     timed_valid,
    input  cmd_t                     timed_cmd,
    output cmd_t                     pos_cmd    [NUM_POSITIONS],
    output logic   [NUM_DOMAINS-1:0] head_grant,
    output logic   [NUM_DOMAINS-1:0] grant_first,
    output logic                     timed_grant,
    output logic   [      PTR_W-1:0] rr_next
);

  localparam int HUB_POSITIONS = 2;
  localparam int NUM_CANDS = NUM_DOMAINS + 1;
  localparam int TIMED = NUM_DOMAINS;

  // The candidates are the domain heads in round-robin order from rr_ptr,
  // then the timed command. Each merges into a position holding its code,
  // or else takes the first free position while the hub stays within its
  // limit. The decision is computed in parallel below: the first candidate
  // left after the upstream merges takes the first free position, every
  // candidate of its code joins it, and the first candidate of another code
  // takes the second.

  // ===========================================================================
  // Candidates
  // ===========================================================================

  logic [NUM_CANDS-1:0] cand_valid;
  cmd_t                 cand_cmd   [NUM_CANDS];
  logic [NUM_CANDS-1:0] ahead      [NUM_CANDS];
  logic [NUM_CANDS-1:0] same_code  [NUM_CANDS];

  always_comb begin
    logic [NUM_DOMAINS-1:0] from_ptr;

    for (int d = 0; d < NUM_DOMAINS; d++) begin
      from_ptr[d]      = d >= int'(rr_ptr);
      cand_valid[d]    = head_valid[d] && (head_code[d] != CODE_NONE);
      cand_cmd[d].code = head_code[d];
      cand_cmd[d].mask = dmask_t'(1) << d;
    end
    cand_valid[TIMED] = timed_valid && (timed_cmd.code != CODE_NONE);
    cand_cmd[TIMED]   = timed_cmd;

    // ahead[j][i]: candidate i comes before candidate j
    for (int j = 0; j < NUM_CANDS; j++) begin
      for (int i = 0; i < NUM_CANDS; i++) begin
        if (i == j) begin
          ahead[j][i] = 1'b0;
        end else if (j == TIMED) begin
          ahead[j][i] = 1'b1;
        end else if (i == TIMED) begin
          ahead[j][i] = 1'b0;
        end else if (i < j) begin
          ahead[j][i] = from_ptr[i] || !from_ptr[j];
        end else begin
          ahead[j][i] = from_ptr[i] && !from_ptr[j];
        end
        same_code[j][i] = cand_cmd[i].code == cand_cmd[j].code;
      end
    end
  end

  // ===========================================================================
  // Merges into upstream commands
  // ===========================================================================

  logic [HUB_POSITIONS-1:0] up_taken;
  logic [    NUM_CANDS-1:0] join_up   [HUB_POSITIONS];
  logic [    NUM_CANDS-1:0] left_over;

  always_comb begin
    for (int k = 0; k < HUB_POSITIONS; k++) up_taken[k] = up_cmd[k].mask != '0;

    for (int j = 0; j < NUM_CANDS; j++) begin
      join_up[0][j] = cand_valid[j] && up_taken[0] && up_cmd[0].code == cand_cmd[j].code;
      join_up[1][j] = cand_valid[j] && up_taken[1] && up_cmd[1].code == cand_cmd[j].code
                   && !join_up[0][j];
      left_over[j] = cand_valid[j] && !join_up[0][j] && !join_up[1][j];
    end
  end

  // ===========================================================================
  // First and second new command
  // ===========================================================================

  logic [NUM_CANDS-1:0] first;
  logic [NUM_CANDS-1:0] group_first;
  logic [NUM_CANDS-1:0] left_second;
  logic [NUM_CANDS-1:0] second;
  logic [NUM_CANDS-1:0] group_second;
  logic                 allow_first;
  logic                 allow_second;

  always_comb begin
    for (int j = 0; j < NUM_CANDS; j++) begin
      first[j] = left_over[j] && (left_over & ahead[j]) == '0;
    end
    for (int j = 0; j < NUM_CANDS; j++) begin
      group_first[j] = left_over[j] && (first & same_code[j]) != '0;
      left_second[j] = left_over[j] && !group_first[j];
    end
    for (int j = 0; j < NUM_CANDS; j++) begin
      second[j] = left_second[j] && (left_second & ahead[j]) == '0;
    end
    for (int j = 0; j < NUM_CANDS; j++) begin
      group_second[j] = left_second[j] && (second & same_code[j]) != '0;
    end

    allow_first  = pos_limit >= 2'd1 && up_taken != '1;
    allow_second = pos_limit >= 2'd2 && up_taken == '0;
  end

  // ===========================================================================
  // Positions 0 and 1
  // ===========================================================================

  cmd_t                 new_cmd     [HUB_POSITIONS];
  cmd_t                 pos         [HUB_POSITIONS];
  logic [NUM_CANDS-1:0] cand_merged;
  logic [NUM_CANDS-1:0] cand_placed;

  always_comb begin
    for (int k = 0; k < HUB_POSITIONS; k++) new_cmd[k] = '0;
    for (int j = 0; j < NUM_CANDS; j++) begin
      if (first[j]) new_cmd[0].code = cand_cmd[j].code;
      if (group_first[j]) new_cmd[0].mask = new_cmd[0].mask | cand_cmd[j].mask;
      if (second[j]) new_cmd[1].code = cand_cmd[j].code;
      if (group_second[j]) new_cmd[1].mask = new_cmd[1].mask | cand_cmd[j].mask;
    end
    if (!allow_first) new_cmd[0] = '0;
    if (!allow_second) new_cmd[1] = '0;

    for (int k = 0; k < HUB_POSITIONS; k++) begin
      pos[k] = up_taken[k] ? up_cmd[k] : '0;
      for (int j = 0; j < NUM_CANDS; j++) begin
        if (join_up[k][j]) pos[k].mask = pos[k].mask | cand_cmd[j].mask;
      end
    end
    if (!up_taken[0]) pos[0] = new_cmd[0];
    if (!up_taken[1]) pos[1] = up_taken[0] ? new_cmd[0] : new_cmd[1];

    cand_placed = ({NUM_CANDS{allow_first}} & first) | ({NUM_CANDS{allow_second}} & second);
    cand_merged = join_up[0] | join_up[1]
                | ({NUM_CANDS{allow_first}} & group_first & ~first)
                | ({NUM_CANDS{allow_second}} & group_second & ~second);
  end

  // ===========================================================================
  // Grants and round robin
  // ===========================================================================

  always_comb begin
    head_grant = cand_merged[NUM_DOMAINS-1:0] | cand_placed[NUM_DOMAINS-1:0];
    grant_first = cand_placed[NUM_DOMAINS-1:0];
    timed_grant = cand_merged[TIMED] || cand_placed[TIMED];

    // The pointer moves past the later placed domain
    rr_next = rr_ptr;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (allow_first && first[d] && !(allow_second && second[NUM_DOMAINS-1:0] != '0)) begin
        rr_next = PTR_W'(d + 1);
      end
      if (allow_second && second[d]) rr_next = PTR_W'(d + 1);
    end
  end

  // ===========================================================================
  // Reserved throttle position
  // ===========================================================================

  dmask_t throttle_mask;
  dmask_t up_throttle;

  // Local throttle on joins any upstream throttle on, outside the limit
  assign up_throttle   = (up_cmd[POS_THROTTLE].code == CODE_THROTTLE_ON) ? up_cmd[POS_THROTTLE].mask : '0;
  assign throttle_mask = throttle_on | up_throttle;

  assign pos_cmd[0] = pos[0];
  assign pos_cmd[1] = pos[1];
  assign pos_cmd[POS_THROTTLE] = '{
          code: (throttle_mask != '0) ? CODE_THROTTLE_ON : CODE_NONE,
          mask: throttle_mask
      };

endmodule
