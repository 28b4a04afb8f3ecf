// =============================================================================
// nsk_cov_regs.sv : APB and in-band access cover points
// =============================================================================

module nsk_cov_regs
  import nsk_pkg::*;
(
    input logic                      clk_core,
    input logic                      rst_core_n,
    input logic                      PSEL,
    input logic                      PENABLE,
    input logic                      PWRITE,
    input logic                      PREADY,
    input logic     [REG_ADDR_W-1:0] PADDR,
    input logic                      ib_req_valid,
    input logic                      ib_req_ready,
    input reg_req_t                  ib_req,
    input logic                      ib_resp_valid
);

  // Import std explicitly. A covergroup parsed ahead of the testbench
  // otherwise hides std::mailbox from it in this Verilator release (5.052).
  import std::*;

  // ===========================================================================
  // In-band access in flight
  // ===========================================================================

  logic                  ib_busy;
  logic                  ib_write;
  logic [REG_ADDR_W-1:0] ib_addr;
  logic                  apb_done;
  logic                  meet;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      ib_busy  <= 1'b0;
      ib_write <= 1'b0;
      ib_addr  <= '0;
    end else if (ib_req_valid && ib_req_ready) begin
      ib_busy  <= 1'b1;
      ib_write <= ib_req.write;
      ib_addr  <= ib_req.addr;
    end else if (ib_resp_valid) begin
      ib_busy <= 1'b0;
    end
  end

  assign apb_done = PSEL && PENABLE && PREADY;
  assign meet     = apb_done && ib_busy && PADDR == ib_addr;

  // ===========================================================================
  // Both masters on one register
  // ===========================================================================

  covergroup cg_regs_meet @(posedge clk_core iff (rst_core_n && meet));
    cp_apb: coverpoint PWRITE {bins read = {1'b0}; bins write = {1'b1};}
    cp_inband: coverpoint ib_write {bins read = {1'b0}; bins write = {1'b1};}
    x_access: cross cp_apb, cp_inband;
  endgroup

  cg_regs_meet cov_meet = new();

endmodule

bind nsk_regs nsk_cov_regs u_cov (
    .clk_core     (clk_core),
    .rst_core_n   (rst_core_n),
    .PSEL         (PSEL),
    .PENABLE      (PENABLE),
    .PWRITE       (PWRITE),
    .PREADY       (PREADY),
    .PADDR        (PADDR),
    .ib_req_valid (inband.req_valid),
    .ib_req_ready (inband.req_ready),
    .ib_req       (inband.req),
    .ib_resp_valid(inband.resp_valid)
);
