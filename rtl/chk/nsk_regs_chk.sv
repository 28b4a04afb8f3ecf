// =============================================================================
// nsk_regs_chk.sv : APB4, in-band and register invariants
// =============================================================================

module nsk_regs_chk
  import nsk_pkg::*;
#(
    parameter int NUM_IRQ = 15
) (
    input logic clk_core,
    input logic rst_core_n,

    // APB4
    input logic        PSEL,
    input logic        PENABLE,
    input logic        PWRITE,
    input logic [11:0] PADDR,
    input logic [31:0] PWDATA,
    input logic [ 3:0] PSTRB,
    input logic        PREADY,
    input logic        PSLVERR,

    // In-band
    input logic     ib_req_valid,
    input reg_req_t ib_req,
    input logic     ib_req_ready,
    input logic     ib_resp_valid,

    // Internals
    input logic               apb_take,
    input logic               ib_take,
    input logic               irq,
    input logic [NUM_IRQ-1:0] irq_status,
    input logic [NUM_IRQ-1:0] irq_enable,
    input logic               upset_corrected,
    input logic [       15:0] vote_repairs,
    input logic               vote_repairs_clear,
    input logic [        7:0] count_value,
    input logic               count_clear
);

  default clocking cb @(posedge clk_core);
  endclocking

  default disable iff (!rst_core_n);

  // Reset at the previous edge. The flag starts at zero because the first
  // edge has no edge before it, and a random start would take that edge for
  // the second edge of a reset that the block has not yet seen.
  logic in_reset_before = 1'b0;

  always @(posedge clk_core) in_reset_before <= !rst_core_n;

  // ===========================================================================
  // APB4 master rules
  // ===========================================================================

  a_setup_then_access :
  assert property (PSEL && !PENABLE |=> PSEL && PENABLE);

  a_hold_while_waiting :
  assert property (PSEL && PENABLE && !PREADY |=> PSEL && PENABLE && $stable(
      PADDR
  ) && $stable(
      PWRITE
  ) && $stable(
      PWDATA
  ) && $stable(
      PSTRB
  ));

  // ===========================================================================
  // APB4 slave
  // ===========================================================================

  a_ready_in_access :
  assert property (PREADY |-> PSEL && PENABLE);
  a_error_with_ready :
  assert property (PSLVERR |-> PREADY);
  a_two_wait_states :
  assert property ($rose(PSEL && PENABLE) |-> !PREADY ##1 !PREADY ##1 PREADY);
  a_ready_one_cycle :
  assert property (PREADY |=> !PREADY);

  // Checked outside the disable, from the first edge of a reset on
  a_no_ready_in_reset :
  assert property (disable iff (1'b0) in_reset_before && !rst_core_n |-> !PREADY && !ib_req_ready);

  // ===========================================================================
  // In-band handshake
  // ===========================================================================

  logic [1:0] outstanding;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 2'(ib_req_valid && ib_req_ready) - 2'(ib_resp_valid);
    end
  end

  a_ib_request_held :
  assert property (ib_req_valid && !ib_req_ready |=> ib_req_valid && $stable(ib_req));
  // One request waits in the holding register and one is in execution
  a_ib_two_outstanding :
  assert property (outstanding <= 2'd2);
  a_ib_response_owed :
  assert property (ib_resp_valid |-> outstanding != 2'd0);
  a_ib_response_bound :
  assert property (ib_req_valid && ib_req_ready |-> ##[3:6] ib_resp_valid);

  // ===========================================================================
  // Register invariants
  // ===========================================================================

  a_one_access_per_cycle :
  assert property (!(apb_take && ib_take));
  a_irq_from_mask :
  assert property (##1 irq == $past(|(irq_status & irq_enable)));
  a_repair_counted :
  assert property (upset_corrected && !vote_repairs_clear && vote_repairs != 16'hFFFF
                   |=> vote_repairs == $past(
      vote_repairs
  ) + 16'd1);
  a_repair_not_counted :
  assert property (!upset_corrected && !vote_repairs_clear |=> $stable(vote_repairs));
  a_count_saturates :
  assert property (count_value == 8'hFF && !count_clear |=> count_value == 8'hFF);
  a_count_steps :
  assert property (!count_clear |=> count_value == $past(
      count_value
  ) || count_value == $past(
      count_value
  ) + 1);

endmodule

bind nsk_regs nsk_regs_chk #(
    .NUM_IRQ(15)
) u_regs_chk (
    .clk_core          (clk_core),
    .rst_core_n        (rst_core_n),
    .PSEL              (PSEL),
    .PENABLE           (PENABLE),
    .PWRITE            (PWRITE),
    .PADDR             (PADDR),
    .PWDATA            (PWDATA),
    .PSTRB             (PSTRB),
    .PREADY            (PREADY),
    .PSLVERR           (PSLVERR),
    .ib_req_valid      (inband.req_valid),
    .ib_req            (inband.req),
    .ib_req_ready      (inband.req_ready),
    .ib_resp_valid     (inband.resp_valid),
    .apb_take          (apb_take),
    .ib_take           (ib_take),
    .irq               (irq),
    .irq_status        (u_glb.irq_status),
    .irq_enable        (u_glb.irq_enable),
    .upset_corrected   (u_glb.upset_corrected),
    .vote_repairs      (u_glb.vote_repairs),
    .vote_repairs_clear(u_glb.u_vote_repairs.clear),
    .count_value       (g_lane[NUM_PORTS].u_port.crc_errs),
    .count_clear       (g_lane[NUM_PORTS].u_port.u_crc_errs.clear)
);
