// =============================================================================
// nsk_ref_sc_request.svh : one slow-control request and its predicted replies
// =============================================================================

class nsk_ref_sc_request;

  int          domain;
  int          port;
  int          tag;
  int          generation;
  longint      issued;
  bit          arrived;
  int          status[$];
  logic [31:0] data[$];
  bit          data_valid[$];
  bit          hub_may_end;
  int          replies_seen;

  function new(int request_domain, int request_port, int request_tag, int request_generation,
               longint issue_frame);
    domain     = request_domain;
    port       = request_port;
    tag        = request_tag;
    generation = request_generation;
    issued     = issue_frame;
    arrived    = 1'b0;
    hub_may_end = 1'b0;
    replies_seen = 0;
  endfunction

  function void add_reply(int reply_status, logic [31:0] reply_data, bit check_data);
    status.push_back(reply_status);
    data.push_back(reply_data);
    data_valid.push_back(check_data);
  endfunction

endclass

