// =============================================================================
// nsk_regs.sv : APB4 and in-band register block
// =============================================================================

// Placeholder: ports only, outputs tied off

/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
module nsk_regs
  import nsk_pkg::*;
#(
  parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
  parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
  input  logic                           clk_core,
  input  logic                           rst_core_n,
  input  logic                           PSEL,
  input  logic                           PENABLE,
  input  logic                           PWRITE,
  input  logic [nsk_pkg::REG_ADDR_W-1:0] PADDR,
  input  logic [31:0]                    PWDATA,
  input  logic [3:0]                     PSTRB,
  input  logic [2:0]                     PPROT,
  output logic [31:0]                    PRDATA,
  output logic                           PREADY,
  output logic                           PSLVERR,
  output logic                           irq,
  nsk_cfg_if.regs                        cfg,
  nsk_stat_if.regs                       stat,
  nsk_phase_if.user                      phase,
  nsk_eq_if.user                         eq,
  nsk_time_if.user                       ftime,
  nsk_inband_if.regs                     inband
);

  assign PRDATA            = '0;
  assign PREADY            = 1'b1;
  assign PSLVERR           = 1'b0;
  assign irq               = 1'b0;
  assign cfg.glb           = '0;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign cfg.port[p] = '0;
  end
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    assign cfg.dom[d] = '0;
  end
  assign cfg.up_cap_force      = 1'b0;
  assign cfg.up_cap_force_fall = 1'b0;
  assign cfg.time_sync     = 1'b0;
  assign cfg.tq_push       = 1'b0;
  assign cfg.tq_entry      = '0;
  assign cfg.cal_start     = 1'b0;
  assign cfg.cal_ports     = '0;
  assign cfg.eq_push       = 1'b0;
  assign cfg.eq_port       = '0;
  assign cfg.eq_frame      = '0;
  assign cfg.eq_depth      = '0;
  assign cfg.eq_parity     = 1'b0;
  assign cfg.eq_fine       = '0;
  assign cfg.cap_reselect  = '0;
  assign inband.req_ready  = 1'b1;
  assign inband.resp_valid = 1'b0;
  assign inband.resp       = '0;

endmodule
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
