// =============================================================================
// nsk_tb_regs.svh : register addresses and fields used by the tests
// =============================================================================

// =============================================================================
// Global registers
// =============================================================================

localparam logic [11:0] REG_ID           = 12'h000;
localparam logic [11:0] REG_BUILD        = 12'h004;
localparam logic [11:0] REG_IRQ_ENABLE   = 12'h00C;
localparam logic [11:0] REG_UP_BASE      = 12'h0C0;

localparam logic [31:0] ID_VALUE         = 32'h4E53_4B01;

// =============================================================================
// Lane blocks
// =============================================================================

localparam int PORT_STATUS       = 'h0C;
localparam int PORT_PHASE        = 'h10;

localparam int LANE_CHECK_STATE  = 3;
localparam int LANE_UP_STATE     = 4;
localparam int STATUS_CAP_FALL   = 4;
localparam int PHASE_VALID       = 16;

// Lane NUM_PORTS is the upstream lane, whose block sits in the global region
function automatic logic [11:0] lane_reg(int lane, int num_ports, int offset);
  if (lane == num_ports) return REG_UP_BASE + 12'(offset);
  return 12'(12'h200 + 12'h40 * lane + offset);
endfunction
