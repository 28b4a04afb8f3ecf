// =============================================================================
// nsk_cfg_if.sv : configuration and software commands from the registers
// =============================================================================

interface nsk_cfg_if #(
  parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
  parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) ();
  import nsk_pkg::*;

  // ===========================================================================
  // Static settings
  // ===========================================================================

  glb_cfg_t                       glb;
  port_cfg_t                      port [NUM_PORTS];
  dom_cfg_t                       dom  [NUM_DOMAINS];
  logic                           up_cap_force;
  logic                           up_cap_force_fall;

  // ===========================================================================
  // Command pulses, one core cycle each
  // ===========================================================================

  logic                           time_sync;      // arm a load from the next message
  logic                           tq_push;        // timed-command insert
  timed_cmd_t                     tq_entry;
  logic                           cal_start;      // calibrate the ports in cal_ports
  logic [NUM_PORTS-1:0]           cal_ports;
  logic                           eq_push;        // software equalization update
  logic [PORT_IDX_W-1:0]          eq_port;
  logic [FRAME_COUNT_W-1:0]       eq_frame;
  logic [EQ_DEPTH_W-1:0]          eq_depth;
  logic                           eq_parity;
  logic [FINE_W-1:0]              eq_fine;
  logic [NUM_PORTS:0]             cap_reselect;   // lane re-selects its capture path

  modport regs (
    output glb, port, dom, up_cap_force, up_cap_force_fall,
    output time_sync, tq_push, tq_entry, cal_start, cal_ports,
    output eq_push, eq_port, eq_frame, eq_depth, eq_parity, eq_fine,
    output cap_reselect
  );

  modport unit (
    input  glb, port, dom, up_cap_force, up_cap_force_fall,
    input  time_sync, tq_push, tq_entry, cal_start, cal_ports,
    input  eq_push, eq_port, eq_frame, eq_depth, eq_parity, eq_fine,
    input  cap_reselect
  );

endinterface
