// =============================================================================
// nsk_sc_merge_receive.sv : reply receive, staging groups and group select
// =============================================================================

module nsk_sc_merge_receive
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS    = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS  = nsk_pkg::LARGE_NUM_DOMAINS,
    parameter int REPLY_WINDOW = nsk_pkg::LARGE_REPLY_WINDOW,
    parameter int OCC_W        = $clog2(REPLY_WINDOW) + 1,
    parameter int GROUP_PORTS  = 6,
    parameter int MEMBER_W     = 3,
    parameter int NUM_GROUPS   = (NUM_PORTS + GROUP_PORTS - 1) / GROUP_PORTS,
    parameter int ROW_W        = $clog2(REPLY_WINDOW) + MEMBER_W
) (
    input  logic                                 clk_core,
    input  logic                                 rst_core_n,
           nsk_dn_rx_if.user                     dn_rx,
           nsk_scdn_if.mon                       scdn,
           nsk_credit_if.merge                   credit,
    input  logic               [  NUM_PORTS-1:0] reset_start,
    input  logic               [NUM_DOMAINS-1:0] list_empty,
    input  logic                                 select_open,
    output logic                                 lookup_valid,
    output logic               [ PORT_IDX_W-1:0] lookup_port,
    output sc_staged_t                           lookup_entry,
    output logic               [  NUM_PORTS-1:0] reply_lost,
    output logic               [  NUM_PORTS-1:0] fail_wait,
    output logic               [  NUM_PORTS-1:0] resetting,
    output logic               [  NUM_PORTS-1:0] reset_id,
    output logic               [  NUM_PORTS-1:0] upset,
    output logic               [  NUM_PORTS-1:0] upset_fatal,
    output logic               [  NUM_PORTS-1:0] stage_pop,
    output logic               [  NUM_PORTS-1:0] push,
    output logic               [      OCC_W-1:0] stage_occ     [ NUM_PORTS],
    output logic               [  NUM_PORTS-1:0] stage_overflow,
    output logic               [  NUM_PORTS-1:0] loss_found,
    output logic               [   CREDIT_W-1:0] lost_count    [ NUM_PORTS],
    output logic               [  NUM_PORTS-1:0] hold_valid,
    output logic               [  NUM_PORTS-1:0] hold_write,
    output logic               [ NUM_GROUPS-1:0] read_issue,
    output logic               [      ROW_W-1:0] read_row      [NUM_GROUPS],
    output logic               [      ROW_W-1:0] write_row_a   [NUM_GROUPS],
    output logic               [ NUM_GROUPS-1:0] write_a,
    output logic               [ NUM_GROUPS-1:0] write_b,
    output logic               [ NUM_GROUPS-1:0] group_valid,
    output logic               [ NUM_GROUPS-1:0] group_first,
    output logic               [ NUM_GROUPS-1:0] group_take
);

  localparam int DOM_W = (NUM_DOMAINS > 1) ? $clog2(NUM_DOMAINS) : 1;
  localparam int GROUP_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;

  // ===========================================================================
  // Receive protocol, credits and sequence numbers per port
  // ===========================================================================

  sc_staged_t push_entry[NUM_PORTS];

  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] ack_taken;
  logic [ROW_W-1:0] write_row_b[NUM_GROUPS];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rx
    nsk_sc_merge_rx #(
        .REPLY_WINDOW(REPLY_WINDOW)
    ) u_rx (
        .clk_core      (clk_core),
        .rst_core_n    (rst_core_n),
        .frame         (dn_rx.frame[p]),
        .eof           (dn_rx.eof[p]),
        .crc_ok        (dn_rx.crc_ok[p]),
        .lost          (dn_rx.lost[p]),
        .reset_start   (reset_start[p]),
        .stage_pop     (stage_pop[p]),
        .push          (push[p]),
        .push_entry    (push_entry[p]),
        .stage_occ     (stage_occ[p]),
        .stage_overflow(stage_overflow[p]),
        .loss_found    (loss_found[p]),
        .fail_wait     (fail_wait[p]),
        .reply_lost    (reply_lost[p]),
        .lost_count    (lost_count[p]),
        .ack_taken     (ack_taken[p]),
        .resetting     (resetting[p]),
        .reset_id      (reset_id[p]),
        .credit_count  (credit.count[p]),
        .upset         (upset[p]),
        .upset_fatal   (upset_fatal[p])
    );
  end


  // ===========================================================================
  // Domain of each link tag, taken from the request heads sent downstream
  // ===========================================================================

  logic [DOM_IDX_W-1:0] tag_domain[REQ_POOL];

  // A tag is sent on one port at a time, so the heads of one cycle are
  // merged by OR rather than by a priority chain over the ports
  logic [REQ_POOL-1:0] tag_sent;
  logic [DOM_IDX_W-1:0] tag_sent_domain[REQ_POOL];

  always_comb begin
    tag_sent = '0;
    tag_sent_domain = '{default: '0};
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int t = 0; t < REQ_POOL; t++) begin
        if (scdn.valid[p] && scdn.taken[p] && scdn.frame[p].kind == DN_KIND_SC_HEAD
            && scdn.frame[p].payload[19:16] == TAG_W'(t)) begin
          tag_sent[t] = 1'b1;
          tag_sent_domain[t] = tag_sent_domain[t] | scdn.frame[p].payload[22:20];
        end
      end
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      tag_domain <= '{default: '0};
    end else begin
      for (int t = 0; t < REQ_POOL; t++) begin
        if (tag_sent[t]) begin
          tag_domain[t] <= tag_sent_domain[t];
        end
      end
    end
  end

  // ===========================================================================
  // Staging groups
  // ===========================================================================

  logic       [          1:0] slot;
  logic       [ MEMBER_W-1:0] group_member[NUM_GROUPS];
  sc_staged_t                 group_entry [NUM_GROUPS];
  logic       [DOM_IDX_W-1:0] group_domain[NUM_GROUPS];

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      slot <= '0;
    end else begin
      slot <= slot + 1'b1;
    end
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int FIRST = g * GROUP_PORTS;
    localparam int MEMBERS = (NUM_PORTS - FIRST < GROUP_PORTS) ? NUM_PORTS - FIRST : GROUP_PORTS;

    sc_staged_t member_entry[MEMBERS];

    for (genvar m = 0; m < MEMBERS; m++) begin : g_member
      assign member_entry[m]    = push_entry[FIRST+m];
      assign stage_pop[FIRST+m] = group_take[g] && group_member[g] == MEMBER_W'(m);
    end

    nsk_sc_merge_stage #(
        .NUM_MEMBERS (MEMBERS),
        .REPLY_WINDOW(REPLY_WINDOW),
        .MEMBER_W    (MEMBER_W)
    ) u_stage (
        .clk_core   (clk_core),
        .rst_core_n (rst_core_n),
        .slot       (slot),
        .tag_domain (tag_domain),
        .push       (push[FIRST+:MEMBERS]),
        .push_entry (member_entry),
        .take       (group_take[g]),
        .out_valid  (group_valid[g]),
        .out_member (group_member[g]),
        .out_entry  (group_entry[g]),
        .out_domain (group_domain[g]),
        .hold_valid (hold_valid[FIRST+:MEMBERS]),
        .hold_write (hold_write[FIRST+:MEMBERS]),
        .read_issue (read_issue[g]),
        .read_row   (read_row[g]),
        .write_row_a(write_row_a[g]),
        .write_row_b(write_row_b[g]),
        .write_a    (write_a[g]),
        .write_b    (write_b[g])
    );
  end

  // ===========================================================================
  // Group select, round robin with the empty-list domains first
  // ===========================================================================

  logic                  group_found;
  logic [   GROUP_W-1:0] group_pick;
  logic [   GROUP_W-1:0] rr_group;

  // A group whose reply belongs to a domain with an empty list goes first
  logic [NUM_GROUPS-1:0] group_want;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_first
    assign group_first[g] = group_valid[g] && 32'(group_domain[g]) < NUM_DOMAINS
                            && list_empty[DOM_W'(group_domain[g])];
  end

  assign group_want  = (group_first != '0) ? group_first : group_valid;
  assign group_found = group_valid != '0;

  always_comb begin
    group_pick = '0;
    for (int k = NUM_GROUPS; k >= 1; k--) begin
      int g;
      g = int'(rr_group) + k;
      if (g >= NUM_GROUPS) begin
        g = g - NUM_GROUPS;
      end
      if (group_want[g]) begin
        group_pick = GROUP_W'(g);
      end
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      rr_group <= GROUP_W'(NUM_GROUPS - 1);
    end else if (lookup_valid) begin
      rr_group <= group_pick;
    end
  end

  // Port number of each group member
  logic [PORT_IDX_W-1:0] group_base[NUM_GROUPS];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_base
    assign group_base[g] = PORT_IDX_W'(g * GROUP_PORTS);
  end

  assign lookup_valid = group_found && select_open;
  assign lookup_port  = group_base[group_pick] + PORT_IDX_W'(group_member[group_pick]);
  assign lookup_entry = group_entry[group_pick];

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_take
    assign group_take[g] = lookup_valid && group_pick == GROUP_W'(g);
  end

endmodule
