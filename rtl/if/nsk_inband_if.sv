// =============================================================================
// nsk_inband_if.sv : register access from slow control
// =============================================================================

interface nsk_inband_if ();
  import nsk_pkg::*;

  logic      req_valid;
  reg_req_t  req;
  logic      req_ready;
  logic      resp_valid;     // one cycle, in order of requests
  reg_resp_t resp;

  modport sc   (output req_valid, req, input  req_ready, resp_valid, resp);
  modport regs (input  req_valid, req, output req_ready, resp_valid, resp);

endinterface
