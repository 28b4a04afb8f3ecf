// =============================================================================
// nsk_dn_rx_if.sv : frames received on all downstream ports
// =============================================================================

interface nsk_dn_rx_if #(
  parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS
) ();
  import nsk_pkg::*;

  logic [NUM_PORTS-1:0] up;
  logic [NUM_PORTS-1:0] sof;
  logic [NUM_PORTS-1:0] eof;
  logic [NUM_PORTS-1:0] crc_ok;
  up_frame_t            frame      [NUM_PORTS];
  logic [CAP_OFFSET_W-1:0] cap_offset [NUM_PORTS];
  logic [NUM_PORTS-1:0] crc_err;
  logic [NUM_PORTS-1:0] hdr_err;
  logic [NUM_PORTS-1:0] relock;
  logic [NUM_PORTS-1:0] lost;

  modport gather (
    output up, sof, eof, crc_ok, frame, cap_offset, crc_err, hdr_err, relock, lost
  );

  modport user (
    input  up, sof, eof, crc_ok, frame, cap_offset, crc_err, hdr_err, relock, lost
  );

endinterface
