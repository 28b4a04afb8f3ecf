// =============================================================================
// nsk_sc_admit.svh : heads that no setting in force can admit
// =============================================================================

`ifndef NSK_SC_ADMIT_SVH
`define NSK_SC_ADMIT_SVH

class nsk_sc_admit extends nsk_sc_base;

  localparam logic [11:0] POOL_CELLS  = 12'h094;
  localparam logic [11:0] DOM_BLOCK   = 12'h100;
  localparam int          DOM_STRIDE  = 'h20;

  // The completion must come long before any timer could end the request
  localparam longint      END_CYCLES  = 400;
  localparam int          HOLD_FRAMES = 1500;
  localparam int          WAIT_CYCLES = 600;

  // 0 shared tag, 1 reply cells, 2 quota written while the head waits
  int                     kind;
  nsk_ref_pkg::nsk_ref_sc_admit admit;

  function new(nsk_tb_env environment, string test_name, int admit_kind);
    super.new(environment, test_name);
    kind  = admit_kind;
    admit = new(env.num_ports, env.num_domains);
  endfunction

  // ===========================================================================
  // Settings, written to the hub and to the admission model
  // ===========================================================================

  task port_setting(int port, logic [7:0] dmask, int quota);
    write_reg(lane_reg(port, env.num_ports, CAL_PORT_CTRL), {11'h0, 5'(quota), dmask, 6'h0, 1'b0, 1'b1});
    admit.dmask[port] = dmask;
    admit.quota[port] = quota;
  endtask

  task min_cells(int domain, int cells);
    write_reg(DOM_BLOCK + 12'(DOM_STRIDE * domain), {6'b0, 10'(cells), 8'h00, 4'd1, 3'b0, 1'b1});
    admit.min_cells[domain] = cells;
  endtask

  task pool_cells(int cells);
    write_reg(POOL_CELLS, 32'(cells));
    admit.pool_cells = cells;
  endtask

  // ===========================================================================
  // Requests
  // ===========================================================================

  // A read routed by the admission model: an impossible head is completed
  // by the hub with ST_BAD_ROUTE, any other gets the endpoint's answer
  task read_for(int port, int domain, logic [31:0] addr, output nsk_sc_expect item);
    item = new(-1, $sformatf("read of domain %0d to port %0d", domain, port));
    if (admit.impossible(port, domain, OP_READ, 32'h0)) item.add(SC_ST_BAD_ROUTE, 32'h0, 0);
    else item.add(SC_ST_OK, endpoint_value(port, addr), 1);
    send(port, SC_HOP_HUB, domain, OP_READ, addr, 32'h0, item);
  endtask

  task block_for(int port, int domain, logic [31:0] addr, int words, output nsk_sc_expect item);
    item = new(-1, $sformatf("block read of %0d words of domain %0d to port %0d", words, domain, port));
    if (admit.impossible(port, domain, OP_READ_BLOCK, 32'(words - 1))) begin
      item.add(SC_ST_BAD_ROUTE, 32'h0, 0);
    end else begin
      for (int word = 0; word < words; word++) begin
        item.add(word == words - 1 ? SC_ST_OK : SC_ST_OK_MORE,
                 endpoint_value(port, nsk_ref_pkg::nsk_ref_sc::block_address(addr, word)), 1);
      end
    end
    send(port, SC_HOP_HUB, domain, OP_READ_BLOCK, addr, 32'(words - 1), item);
  endtask

  // A waiting request that a write has made impossible now expects only
  // the hub's ST_BAD_ROUTE, in the test and in the reference model
  function void expect_bad_route(nsk_sc_expect item);
    item.status.delete();
    item.data.delete();
    item.data_known.delete();
    item.add(SC_ST_BAD_ROUTE, 32'h0, 0);
    item.sent_status = item.status;
    item.sent_data   = item.data;
    item.sent_known  = item.data_known;
    item.model_request.status.delete();
    item.model_request.data.delete();
    item.model_request.data_valid.delete();
    item.model_request.add_reply(SC_ST_BAD_ROUTE, 32'h0, 0);
  endfunction

  // Waits for the final reply of one request, from the cycle given
  task wait_end(nsk_sc_expect item, longint from, longint limit, string what);
    while (!item.done && core_cycle - from < limit) env.wait_cycles(2);
    if (check(item.done, $sformatf("%s ended within %0d cycles", what, limit))) begin
      void'(check(item.final_status == SC_ST_BAD_ROUTE,
                  $sformatf("%s ended with status %0d", what, item.final_status)));
      note($sformatf("%s: %s ended %0d cycles after it could no longer be admitted", name, what,
                     core_cycle - from));
    end
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================

  // Port 1 serves domain 1 with a quota of 1, so it has no shared tag and
  // a request of domain 2 to it can never take one
  task shared_tag();
    nsk_sc_expect lost;
    nsk_sc_expect item;
    port_setting(1, 8'h02, 1);
    void'(check(admit.impossible(1, 2, OP_READ, 0), "admission model: no shared tag on port 1"));
    read_for(1, 2, 32'h0061_0000, lost);
    read_for(2, 2, 32'h0062_0000, item);
    read_for(3, 3, 32'h0063_0000, item);
    wait_end(lost, lost.issued, END_CYCLES, "read of domain 2 to port 1");
    wait_all(4000, "reads behind the impossible head");
  endtask

  // Domain 2 has 8 reserved cells and the pool 4, so a block read of 16
  // words can never reserve its cells
  task reply_cells();
    nsk_sc_expect lost;
    nsk_sc_expect item;
    min_cells(2, 8);
    pool_cells(4);
    void'(check(admit.impossible(2, 2, OP_READ_BLOCK, 32'd15), "admission model: 16 cells beyond 8 + 4"));
    void'(check(!admit.impossible(2, 2, OP_READ_BLOCK, 32'd11), "admission model: 12 cells within 8 + 4"));
    block_for(2, 2, 32'h0072_0000, 16, lost);
    read_for(6, 2, 32'h0076_0000, item);
    read_for(3, 3, 32'h0073_0000, item);
    wait_end(lost, lost.issued, END_CYCLES, "block read of 16 words of domain 2");
    wait_all(4000, "reads behind the impossible head");
    block_for(6, 2, 32'h0086_0000, 12, item);
    wait_all(4000, "block read of 12 words");
  endtask

  // Port 1 has one shared tag, held by a slow read of domain 3, so a read
  // of domain 2 waits for it. A quota of 1 then leaves no shared tag.
  task quota_write();
    nsk_sc_expect holder;
    nsk_sc_expect lost;
    nsk_sc_expect item;
    longint       written;
    port_setting(1, 8'h02, 2);
    env.endpoints[1].reply_delay = HOLD_FRAMES;
    read_for(1, 3, 32'h0091_0000, holder);
    env.wait_cycles(200);
    read_for(1, 2, 32'h0092_0000, lost);
    env.wait_cycles(WAIT_CYCLES);
    void'(check(!lost.done, "read of domain 2 waits while the shared tag of port 1 is in use"));
    void'(check(!holder.done, "read of domain 3 still holds the shared tag"));

    port_setting(1, 8'h02, 1);
    written = core_cycle;
    void'(check(admit.impossible(1, 2, OP_READ, 0), "admission model: no shared tag after the quota write"));
    expect_bad_route(lost);
    wait_end(lost, written, END_CYCLES, "waiting read of domain 2 to port 1");
    read_for(2, 2, 32'h0094_0000, item);
    read_for(3, 3, 32'h0095_0000, item);
    wait_all(4000, "reads of domains 2 and 3 after the quota write");
    wait_all(3 * HOLD_FRAMES, "read of domain 3 that held the shared tag");
    void'(check(holder.done && holder.final_status == SC_ST_OK,
                $sformatf("read of domain 3 ended with status %0d", holder.final_status)));
    env.endpoints[1].reply_delay = 4;
  endtask

  virtual task run();
    bit          ok;
    logic [31:0] rejects_before;
    logic [31:0] rejects_after;
    bring_up(ok);
    if (!ok) return;
    read_reg(SC_REG_REJECTS, rejects_before);
    case (kind)
      0:       shared_tag();
      1:       reply_cells();
      default: quota_write();
    endcase
    read_reg(SC_REG_REJECTS, rejects_after);
    void'(check(rejects_after[15:0] - rejects_before[15:0] == 16'd1,
                $sformatf("SC_REJECTS stepped from %0d to %0d", rejects_before[15:0], rejects_after[15:0])));
    check_parent();
    final_report();
  endtask

endclass

`endif
