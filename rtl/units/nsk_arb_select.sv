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

  // ===========================================================================
  // Candidates in priority order
  // ===========================================================================

  // Candidate j < NUM_DOMAINS is domain rr_ptr + j, the last is the timed command
  logic [NUM_CANDS-1:0] cand_valid;
  cmd_t                 cand_cmd   [  NUM_CANDS];
  int                   cand_dom   [NUM_DOMAINS];

  always_comb begin
    for (int j = 0; j < NUM_DOMAINS; j++) begin
      cand_dom[j] = int'(rr_ptr) + j;
      if (cand_dom[j] >= NUM_DOMAINS) cand_dom[j] = cand_dom[j] - NUM_DOMAINS;
      cand_valid[j]    = head_valid[cand_dom[j]] && (head_code[cand_dom[j]] != CODE_NONE);
      cand_cmd[j].code = head_code[cand_dom[j]];
      cand_cmd[j].mask = dmask_t'(1) << cand_dom[j];
    end
    cand_valid[NUM_DOMAINS] = timed_valid && (timed_cmd.code != CODE_NONE);
    cand_cmd[NUM_DOMAINS]   = timed_cmd;
  end

  // ===========================================================================
  // Positions 0 and 1
  // ===========================================================================

  // Each candidate merges into a position holding its code, or else takes
  // the first free position while the hub stays within its limit.
  cmd_t                 pos         [HUB_POSITIONS];
  logic [NUM_CANDS-1:0] cand_merged;
  logic [NUM_CANDS-1:0] cand_placed;

  always_comb begin
    logic [1:0] used;

    for (int k = 0; k < HUB_POSITIONS; k++) begin
      pos[k] = (up_cmd[k].mask != '0) ? up_cmd[k] : '0;
    end
    used        = '0;
    cand_merged = '0;
    cand_placed = '0;

    for (int j = 0; j < NUM_CANDS; j++) begin
      if (cand_valid[j]) begin
        for (int k = 0; k < HUB_POSITIONS; k++) begin
          if (!cand_merged[j] && pos[k].mask != '0 && pos[k].code == cand_cmd[j].code) begin
            pos[k].mask    = pos[k].mask | cand_cmd[j].mask;
            cand_merged[j] = 1'b1;
          end
        end
        for (int k = 0; k < HUB_POSITIONS; k++) begin
          if (!cand_merged[j] && !cand_placed[j] && used < pos_limit && pos[k].mask == '0) begin
            pos[k]         = cand_cmd[j];
            used           = used + 1'b1;
            cand_placed[j] = 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Grants and round robin
  // ===========================================================================

  always_comb begin
    head_grant  = '0;
    grant_first = '0;
    rr_next     = rr_ptr;
    for (int j = 0; j < NUM_DOMAINS; j++) begin
      head_grant[cand_dom[j]]  = cand_merged[j] || cand_placed[j];
      grant_first[cand_dom[j]] = cand_placed[j];
      if (cand_placed[j]) rr_next = PTR_W'(cand_dom[j] + 1);
    end
    timed_grant = cand_merged[NUM_DOMAINS] || cand_placed[NUM_DOMAINS];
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
