// =============================================================================
// nsk_regs_upset.sv : upset events and status by group
// =============================================================================

module nsk_regs_upset (
    input logic clk,
    input logic rst_n,

    // Voted registers of the block
    input logic glb_upset,
    input logic glb_upset_fatal,
    input logic dom_upset,
    input logic dom_upset_fatal,
    input logic port_upset,
    input logic port_upset_fatal,

    // Status clear, one bit per group
    input logic [2:0] clear_corrected,
    input logic [2:0] clear_fatal,

    output logic                  upset_corrected,
    output logic                  upset_fatal,
    output logic            [2:0] corrected_status,
    output logic            [2:0] fatal_status,
           nsk_stat_if.regs       stat
);

  // Group order in every vector and in UPSET_STATUS
  localparam int G_GLOBAL = 0;
  localparam int G_DOMAIN = 1;
  localparam int G_PORT = 2;

  logic [2:0] group_corrected;
  logic [2:0] group_fatal;
  logic [2:0] group_corrected_q;
  logic [2:0] group_fatal_q;

  // ===========================================================================
  // Groups
  // ===========================================================================

  // A pulse with its fatal line also high counts as uncorrectable only
  assign group_corrected[G_GLOBAL] = glb_upset
                                  || (stat.time_upset && !stat.time_upset_fatal)
                                  || (stat.cal_upset && !stat.cal_upset_fatal);
  assign group_fatal[G_GLOBAL] = glb_upset_fatal || stat.time_upset_fatal || stat.cal_upset_fatal;

  assign group_corrected[G_DOMAIN] = dom_upset || (stat.dom_upset && !stat.dom_upset_fatal);
  assign group_fatal[G_DOMAIN] = dom_upset_fatal || stat.dom_upset_fatal;

  assign group_corrected[G_PORT] = port_upset
                                || |(stat.lane_upset & ~stat.lane_upset_fatal)
                                || |(stat.sc_fwd_upset & ~stat.sc_fwd_upset_fatal)
                                || |(stat.sc_merge_upset & ~stat.sc_merge_upset_fatal);
  assign group_fatal[G_PORT] = port_upset_fatal || |stat.lane_upset_fatal
                            || |stat.sc_fwd_upset_fatal || |stat.sc_merge_upset_fatal;

  // ===========================================================================
  // Events and status
  // ===========================================================================

  // One register stage after the wide OR of all lanes and blocks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_corrected_q <= '0;
      group_fatal_q     <= '0;
      corrected_status  <= '0;
      fatal_status      <= '0;
    end else begin
      group_corrected_q <= group_corrected;
      group_fatal_q     <= group_fatal;
      corrected_status  <= (corrected_status & ~clear_corrected) | group_corrected_q;
      fatal_status      <= (fatal_status & ~clear_fatal) | group_fatal_q;
    end
  end

  assign upset_corrected = |group_corrected_q;
  assign upset_fatal     = |group_fatal_q;

endmodule
