// =============================================================================
// nsk_sc_alloc_if.sv : reply reservations, completions and tag lookups
// =============================================================================

interface nsk_sc_alloc_if #(
    parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS
) ();
  import nsk_pkg::*;

  localparam int WORDS_W = 5;

  // ===========================================================================
  // Reservation at admission, granted in the same cycle
  // ===========================================================================

  logic                        rsv_valid;
  logic       [ DOM_IDX_W-1:0] rsv_domain;
  logic       [   WORDS_W-1:0] rsv_cells;
  logic                        rsv_ready;

  // ===========================================================================
  // Completion by the hub, taken in the cycle complete_ready is high
  // ===========================================================================

  logic                        complete_valid;
  logic       [ DOM_IDX_W-1:0] complete_domain;
  logic       [     TAG_W-1:0] complete_tag;
  logic       [     GEN_W-1:0] complete_gen;
  sc_status_e                  complete_status;
  logic       [ SC_DATA_W-1:0] complete_data;
  logic       [   WORDS_W-1:0] complete_release;  // reserved cells no longer needed
  logic                        complete_drop;  // orphan: release only, no reply
  logic                        complete_ready;

  // ===========================================================================
  // Tag lookup of a staged reply, answered and applied in the same cycle
  // ===========================================================================

  logic                        lookup_valid;
  logic       [PORT_IDX_W-1:0] lookup_port;
  logic       [     TAG_W-1:0] lookup_tag;
  logic       [     GEN_W-1:0] lookup_gen;
  sc_status_e                  lookup_status;
  logic                        lookup_hit;
  logic       [ DOM_IDX_W-1:0] lookup_domain;
  logic       [     TAG_W-1:0] lookup_up_tag;
  logic       [     GEN_W-1:0] lookup_up_gen;
  sc_status_e                  lookup_up_status;
  logic       [   WORDS_W-1:0] lookup_release;
  logic                        lookup_drop;

  // ===========================================================================
  // Credit resets
  // ===========================================================================

  logic       [ NUM_PORTS-1:0] reset_start;  // pulse: relock or timeout on a port
  logic       [ NUM_PORTS-1:0] reset_busy;  // port waits for CREDIT_ACK
  logic       [ NUM_PORTS-1:0] reset_id;
  logic                        parent_reset;  // pulse: new CREDIT_RESET from upstream
  logic       [ NUM_PORTS-1:0] reply_lost;  // pulse: a reply on the port was lost
  logic       [ NUM_PORTS-1:0] fail_wait;  // the port fails once its staged replies are looked up

  // CREDIT_ACK to the parent waits while an orphan still holds a pool entry
  logic                        orphans_held;

  modport fwd(
      output rsv_valid, rsv_domain, rsv_cells,
      input rsv_ready,
      output complete_valid, complete_domain, complete_tag, complete_gen, complete_status,
      output complete_data, complete_release, complete_drop,
      input complete_ready,
      input lookup_valid, lookup_port, lookup_tag, lookup_gen, lookup_status,
      output lookup_hit, lookup_domain, lookup_up_tag, lookup_up_gen, lookup_up_status,
      output lookup_release, lookup_drop,
      output reset_start,
      input reset_busy, reset_id, parent_reset, reply_lost, fail_wait,
      output orphans_held
  );

  modport merge(
      input rsv_valid, rsv_domain, rsv_cells,
      output rsv_ready,
      input complete_valid, complete_domain, complete_tag, complete_gen, complete_status,
      input complete_data, complete_release, complete_drop,
      output complete_ready,
      output lookup_valid, lookup_port, lookup_tag, lookup_gen, lookup_status,
      input lookup_hit, lookup_domain, lookup_up_tag, lookup_up_gen, lookup_up_status,
      input lookup_release, lookup_drop,
      input reset_start,
      output reset_busy, reset_id, parent_reset, reply_lost, fail_wait,
      input orphans_held
  );

endinterface
