// =============================================================================
// nsk_cov_sc_fwd.sv : request quota and reservation cover points
// =============================================================================

module nsk_cov_sc_fwd
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS
) (
    input logic            clk_core,
    input logic            rst_core_n,
    input port_cfg_t       port_cfg    [NUM_PORTS],
    input logic      [4:0] port_out    [NUM_PORTS],
    input logic            admit_any,
    input logic            admit_shared,
    input logic            new_valid,
    input logic            accept,
    input logic            never_done,
    input logic            drop_done
);

  // Import std explicitly. A covergroup parsed ahead of the testbench
  // otherwise hides std::mailbox from it in this Verilator release (5.052).
  import std::*;

  // ===========================================================================
  // Ports at their quota
  // ===========================================================================

  // A quota of zero acts as one, as in the forwarder
  logic at_quota;
  logic at_full_quota;

  always_comb begin
    at_quota      = 1'b0;
    at_full_quota = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_out[p] != '0 && port_out[p] >= ((port_cfg[p].quota == '0) ? 5'd1 : port_cfg[p].quota)) begin
        at_quota = 1'b1;
        if (port_out[p] == 5'(MAX_QUOTA)) at_full_quota = 1'b1;
      end
    end
  end

  covergroup cg_sc_fwd_quota @(posedge clk_core iff (rst_core_n && at_quota));
    cp_quota: coverpoint at_full_quota {bins below_max = {1'b0}; bins max = {1'b1};}
  endgroup

  cg_sc_fwd_quota cov_quota = new();

  // ===========================================================================
  // Reserved and shared admissions, pool drops
  // ===========================================================================

  covergroup cg_sc_fwd_share @(posedge clk_core iff (rst_core_n && admit_any));
    cp_shared: coverpoint admit_shared {bins reserved = {1'b0}; bins shared = {1'b1};}
  endgroup

  covergroup cg_sc_fwd_pool @(posedge clk_core iff (rst_core_n && new_valid));
    cp_accept: coverpoint accept {bins dropped = {1'b0}; bins taken = {1'b1};}
  endgroup

  cg_sc_fwd_share cov_share = new();
  cg_sc_fwd_pool  cov_pool = new();

  // ===========================================================================
  // Heads ended at admission without a chance of a grant
  // ===========================================================================

  covergroup cg_sc_fwd_never @(posedge clk_core iff (rst_core_n && (never_done || drop_done)));
    cp_end: coverpoint drop_done {bins bad_route = {1'b0}; bins dropped = {1'b1};}
  endgroup

  cg_sc_fwd_never cov_never = new();

endmodule

bind nsk_sc_fwd nsk_cov_sc_fwd #(
    .NUM_PORTS(NUM_PORTS)
) u_cov (
    .clk_core    (clk_core),
    .rst_core_n  (rst_core_n),
    .port_cfg    (cfg.port),
    .port_out    (port_out),
    .admit_any   (admit != '0),
    .admit_shared(admit_shared),
    .new_valid   (new_valid),
    .accept      (accept),
    .never_done  (never_done),
    .drop_done   (drop_done)
);
