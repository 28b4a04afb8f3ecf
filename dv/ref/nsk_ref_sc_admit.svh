// =============================================================================
// nsk_ref_sc_admit.svh : slow-control heads that can never be admitted
// =============================================================================

// Settings in force, as written, and the rule that ends a head at once with
// ST_BAD_ROUTE when no setting can ever admit it. A head that only waits for
// tags or cells in use is not impossible.
class nsk_ref_sc_admit;

  localparam int OP_READ_BLOCK    = 3;
  localparam int QUOTA_RESET      = 4;
  localparam int MIN_CELLS_RESET  = 16;

  int         num_ports;
  int         num_domains;
  logic [7:0] dmask[];
  int         quota[];
  int         min_cells[MAX_DOMAINS];
  int         pool_cells;

  function new(int ports, int domains, int pool = 188);
    num_ports   = ports;
    num_domains = domains;
    dmask       = new[num_ports];
    quota       = new[num_ports];
    for (int p = 0; p < num_ports; p++) begin
      dmask[p] = 8'(1 << (p % num_domains));
      quota[p] = QUOTA_RESET;
    end
    for (int d = 0; d < MAX_DOMAINS; d++) min_cells[d] = MIN_CELLS_RESET;
    pool_cells = pool;
  endfunction

  // Shared link tags of a port: the quota (0 counts as 1) less the domains
  // of the mask, or none
  function int shared_tags(int port);
    int tags;
    tags = (quota[port] == 0 ? 1 : quota[port]) - $countones(dmask[port] & 8'((1 << num_domains) - 1));
    return tags < 0 ? 0 : tags;
  endfunction

  function int cells_needed(int op, logic [31:0] data);
    return op == OP_READ_BLOCK ? int'(data[3:0]) + 1 : 1;
  endfunction

  function bit impossible(int hop0, int domain, int op, logic [31:0] data);
    if (cells_needed(op, data) > min_cells[domain] + pool_cells) return 1'b1;
    if (hop0 >= num_ports) return 1'b0;
    return !dmask[hop0][domain] && shared_tags(hop0) == 0;
  endfunction

endclass
