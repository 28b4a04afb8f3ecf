// =============================================================================
// nsk_member_if.sv : port membership of domains after enables and fences
// =============================================================================

interface nsk_member_if #(
  parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS
) ();
  import nsk_pkg::*;

  logic [NUM_PORTS-1:0] active;          // enabled, unfenced
  nsk_pkg::dmask_t      dmask [NUM_PORTS]; // domain mask, zero when not active

  modport dom  (output active, dmask);
  modport user (input  active, dmask);

endinterface
