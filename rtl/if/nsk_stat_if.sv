// =============================================================================
// nsk_stat_if.sv : status and event pulses from the units to the registers
// =============================================================================

interface nsk_stat_if #(
  parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
  parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) ();
  import nsk_pkg::*;

  localparam int NUM_LANES = NUM_PORTS + 1;

  // ===========================================================================
  // Receive lanes, gathered (index NUM_PORTS is the upstream lane)
  // ===========================================================================

  lane_state_e                lane_state    [NUM_LANES];
  logic [NUM_LANES-1:0]       lane_cap_fall;
  logic [NUM_LANES-1:0]       lane_cap_late;
  logic [NUM_LANES-1:0]       lane_cap_hold;
  logic [NUM_LANES-1:0]       lane_crc_err;
  logic [NUM_LANES-1:0]       lane_hdr_err;
  logic [NUM_LANES-1:0]       lane_relock;
  logic [NUM_LANES-1:0]       lane_lost;
  logic [NUM_LANES-1:0]       lane_cap_switch;

  // ===========================================================================
  // Time
  // ===========================================================================

  time_state_e                time_state;
  logic [FRAME_COUNT_W-1:0]   time_count;
  logic                       time_mismatch;   // pulse
  logic [6:0]                 tq_fill;
  logic                       tq_reject;       // pulse
  logic                       tq_late;         // pulse
  logic                       tq_fired;        // pulse
  logic                       phase_moved;     // pulse

  // ===========================================================================
  // Domains and aggregation
  // ===========================================================================

  logic [NUM_DOMAINS-1:0]     dom_throttling;
  logic [NUM_DOMAINS-1:0]     dom_clear;       // pulse: FIFO clear issued
  logic [NUM_DOMAINS-1:0]     dom_wait;        // pulse: local command waited
  logic [NUM_DOMAINS-1:0]     dom_qfull;       // pulse: local command dropped
  logic [NUM_PORTS-1:0]       port_autofence;  // pulse: fenced on errors
  logic [NUM_PORTS-1:0]       port_fenced;
  logic [NUM_DOMAINS-1:0]     agg_almost_full;
  logic [NUM_DOMAINS-1:0]     agg_error;
  logic [7:0]                 agg_max_fill  [NUM_DOMAINS];
  logic [5:0]                 agg_throttled [NUM_DOMAINS];
  logic                       up_crc_cmd_drop; // pulse: command lost to a bad frame

  // ===========================================================================
  // Calibration and equalization
  // ===========================================================================

  logic                       cal_busy;
  logic                       cal_done;        // pulse
  logic [RTT_W-1:0]           cal_rtt       [NUM_PORTS];
  logic [RTT_W-1:0]           cal_oneway    [NUM_PORTS];
  logic [CAL_FRAC_W-1:0]      cal_oneway_frac [NUM_PORTS];
  logic [NUM_PORTS-1:0]       cal_error;       // pulse: echo lost or out of range
  logic [NUM_PORTS-1:0]       cal_failed;      // ports failed since the last start
  logic [NUM_PORTS-1:0]       eq_done;
  logic [NUM_PORTS-1:0]       eq_cancel;
  logic [NUM_PORTS-1:0]       eq_pending;
  logic [NUM_PORTS-1:0]       eq_parity_error;
  logic [EQ_STEPS_W-1:0]      eq_steps      [NUM_PORTS];
  logic [31:0]                eq_end        [NUM_PORTS];
  logic [NUM_PORTS-1:0]       eq_stopped;
  logic [NUM_PORTS-1:0]       eq_range;
  logic [NUM_PORTS-1:0]       eq_carry_wait;

  // ===========================================================================
  // Slow control
  // ===========================================================================

  logic                       sc_timeout;      // pulse
  logic                       sc_link_down;    // pulse
  logic                       sc_reject;       // pulse: completed at once with an error
  logic                       sc_stale_reply;  // pulse: reply with an old tag or generation
  logic [11:0]                sc_pool_free;
  logic [11:0]                sc_dom_cells  [NUM_DOMAINS];
  logic [NUM_DOMAINS-1:0]     sc_dom_replies;  // pulse: reply sent upstream

  // ===========================================================================
  // Upsets of triplicated state, one-cycle pulses
  // ===========================================================================

  // Receive and transmit lane state of lane p (index NUM_PORTS is upstream)
  logic [NUM_LANES-1:0]       lane_upset;
  logic [NUM_LANES-1:0]       lane_upset_fatal;
  logic [NUM_PORTS-1:0]       sc_fwd_upset;
  logic [NUM_PORTS-1:0]       sc_fwd_upset_fatal;
  logic [NUM_PORTS-1:0]       sc_merge_upset;
  logic [NUM_PORTS-1:0]       sc_merge_upset_fatal;
  logic                       time_upset;
  logic                       time_upset_fatal;
  logic                       cal_upset;
  logic                       cal_upset_fatal;
  logic                       dom_upset;
  logic                       dom_upset_fatal;

  modport lanes  (
    output lane_state, lane_cap_fall, lane_cap_late, lane_cap_hold, lane_crc_err, lane_hdr_err,
    output lane_relock, lane_lost, lane_cap_switch,
    output lane_upset, lane_upset_fatal
  );
  modport time_src (
    output time_state, time_count, time_mismatch, tq_fill, tq_reject, tq_late,
    output tq_fired, phase_moved,
    output time_upset, time_upset_fatal
  );
  modport dom (
    output dom_throttling, dom_clear, dom_wait, dom_qfull, port_autofence, port_fenced,
    output dom_upset, dom_upset_fatal
  );
  modport agg (
    output agg_almost_full, agg_error, agg_max_fill, agg_throttled, up_crc_cmd_drop
  );
  modport cal (
    output cal_busy, cal_done, cal_rtt, cal_oneway, cal_oneway_frac, cal_error, cal_failed,
    output cal_upset, cal_upset_fatal
  );
  modport eq (
    output eq_done, eq_cancel, eq_pending, eq_parity_error,
    output eq_steps, eq_end, eq_stopped, eq_range, eq_carry_wait
  );
  modport sc_fwd (
    output sc_timeout, sc_link_down, sc_reject,
    output sc_fwd_upset, sc_fwd_upset_fatal
  );
  modport sc_merge (
    output sc_stale_reply, sc_pool_free, sc_dom_cells, sc_dom_replies,
    output sc_merge_upset, sc_merge_upset_fatal
  );
  modport regs (
    input  lane_state, lane_cap_fall, lane_cap_late, lane_cap_hold, lane_crc_err, lane_hdr_err,
    input  lane_relock, lane_lost, lane_cap_switch,
    input  time_state, time_count, time_mismatch, tq_fill, tq_reject, tq_late,
    input  tq_fired, phase_moved,
    input  dom_throttling, dom_clear, dom_wait, dom_qfull, port_autofence, port_fenced,
    input  agg_almost_full, agg_error, agg_max_fill, agg_throttled, up_crc_cmd_drop,
    input  cal_busy, cal_done, cal_rtt, cal_oneway, cal_oneway_frac, cal_error, cal_failed,
    input  eq_done, eq_cancel, eq_pending, eq_parity_error,
    input  eq_steps, eq_end, eq_stopped, eq_range, eq_carry_wait,
    input  sc_timeout, sc_link_down, sc_reject, sc_stale_reply, sc_pool_free,
    input  sc_dom_cells, sc_dom_replies,
    input  lane_upset, lane_upset_fatal, sc_fwd_upset, sc_fwd_upset_fatal,
    input  sc_merge_upset, sc_merge_upset_fatal, time_upset, time_upset_fatal,
    input  cal_upset, cal_upset_fatal, dom_upset, dom_upset_fatal
  );

endinterface
