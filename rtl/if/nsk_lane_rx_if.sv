// =============================================================================
// nsk_lane_rx_if.sv : one receive lane's frames and state in the core domain
// =============================================================================

interface nsk_lane_rx_if ();
  import nsk_pkg::*;

  lane_state_e      state;
  logic             up;           // state is LANE_UP

  // Frame timing: sof while word 0 sits in the capture register, eof while
  // word 1 does. Fields, frame and crc_ok are valid in the eof cycle. A
  // frame that fails in a follow window ends one cycle late, with crc_ok
  // low, beside the sof of the next frame.
  logic             sof;
  logic             eof;
  logic             crc_ok;
  dn_frame_t        dn;           // decode for a downstream-format lane
  up_frame_t        up_fields;    // decode for an upstream-format lane

  // Capture of word 0, relative to its launching rx_clk edge
  logic [CAP_OFFSET_W-1:0] cap_offset;  // T/256 units, held cycle included
  logic             cap_fall;     // falling-edge path selected
  logic             cap_late;     // captured at the second core edge
  logic             cap_hold;     // delivered one cycle later, held

  // Events, one pulse each
  logic             crc_err;
  logic             hdr_err;
  logic             relock;       // entered LANE_UP
  logic             lost;         // left LANE_UP
  logic             cap_switch;   // capture path changed on low margin
  logic             upset;        // one voted copy repaired
  logic             upset_fatal;  // vote could not repair

  // Fine code in force on the port's own transmit lane. The top level
  // drives it, so it is no output of the core modport: a core unit that
  // took it as an output port would drive it against the top's assign.
  logic [FINE_W-1:0] tx_fine;

  modport lane (
    output state, up, sof, eof, crc_ok, dn, up_fields,
    output cap_offset, cap_fall, cap_late, cap_hold,
    output crc_err, hdr_err, relock, lost, cap_switch,
    output upset, upset_fatal,
    input  tx_fine
  );

  modport core (
    input  state, up, sof, eof, crc_ok, dn, up_fields,
    input  cap_offset, cap_fall, cap_late, cap_hold,
    input  crc_err, hdr_err, relock, lost, cap_switch,
    input  upset, upset_fatal
  );

endinterface
