// =============================================================================
// nsk_agg_if.sv : per-domain status reduced over member ports
// =============================================================================

interface nsk_agg_if #(
  parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) ();
  import nsk_pkg::*;

  // Registered one cycle after the capture of a frame's last word
  logic [NUM_DOMAINS-1:0] almost_full;
  logic [NUM_DOMAINS-1:0] error;

  // Pipelined, at most two frames behind
  logic [7:0]             max_fill  [NUM_DOMAINS];
  logic                   reduce_valid;

  modport agg  (output almost_full, error, max_fill, reduce_valid);
  modport user (input  almost_full, error, max_fill, reduce_valid);

endinterface
