// =============================================================================
// nsk_sc_alloc_if.sv : reply cells between the forwarder and the merger
// =============================================================================

interface nsk_sc_alloc_if #(
  parameter int CELL_W = 10
) ();
  import nsk_pkg::*;

  // Admission: reserve and allocate one cell for a domain
  logic                 alloc_valid;
  logic [DOM_IDX_W-1:0] alloc_domain;
  logic                 alloc_ready;     // same cycle: a cell is granted
  logic [CELL_W-1:0]    alloc_cell;

  // Pre-write of the upstream tag and generation into the allocated cell
  logic                 prewrite_valid;
  logic [CELL_W-1:0]    prewrite_cell;
  logic [TAG_W-1:0]     prewrite_tag;
  logic [GEN_W-1:0]     prewrite_gen;
  logic                 prewrite_ready;

  // Completion by the hub itself (timeout, link down, port down, bad route,
  // register access). The cell joins its domain's reply list.
  logic                 complete_valid;
  logic [CELL_W-1:0]    complete_cell;
  sc_status_e           complete_status;
  logic [SC_DATA_W-1:0] complete_data;
  logic                 complete_ready;

  // Reply from a downstream port: tag lookup in the per-port tag table.
  // A hit frees the tag and returns the cell.
  logic                 lookup_valid;
  logic [PORT_IDX_W-1:0] lookup_port;
  logic [TAG_W-1:0]     lookup_tag;
  logic [GEN_W-1:0]     lookup_gen;
  logic                 lookup_last;     // final word of the request
  logic                 lookup_hit;      // same cycle
  logic [CELL_W-1:0]    lookup_cell;

  modport fwd (
    output alloc_valid, alloc_domain, input  alloc_ready, alloc_cell,
    output prewrite_valid, prewrite_cell, prewrite_tag, prewrite_gen,
    input  prewrite_ready,
    output complete_valid, complete_cell, complete_status, complete_data,
    input  complete_ready,
    input  lookup_valid, lookup_port, lookup_tag, lookup_gen, lookup_last,
    output lookup_hit, lookup_cell
  );

  modport merge (
    input  alloc_valid, alloc_domain, output alloc_ready, alloc_cell,
    input  prewrite_valid, prewrite_cell, prewrite_tag, prewrite_gen,
    output prewrite_ready,
    input  complete_valid, complete_cell, complete_status, complete_data,
    output complete_ready,
    output lookup_valid, lookup_port, lookup_tag, lookup_gen, lookup_last,
    input  lookup_hit, lookup_cell
  );

endinterface
