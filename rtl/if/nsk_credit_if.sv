// =============================================================================
// nsk_credit_if.sv : reply credit counts sent on downstream ports
// =============================================================================

interface nsk_credit_if #(
  parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS
) ();
  import nsk_pkg::*;

  logic [CREDIT_W-1:0] count [NUM_PORTS];

  modport merge (output count);
  modport user  (input  count);

endinterface
