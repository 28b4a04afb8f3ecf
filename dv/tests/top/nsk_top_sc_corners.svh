// =============================================================================
// nsk_top_sc_corners.svh : bad operations, quotas, pool and full buffer
// =============================================================================

class nsk_top_sc_corners extends nsk_top_base;

  localparam logic [11:0] POOL_CELLS = 12'h094;
  localparam logic [11:0] SC_STATUS  = 12'h09C;
  localparam int          HUB_ROUTE  = 63;
  localparam int          MAX_QUOTA  = 16;
  localparam int          SMALL_POOL = 4;
  localparam int          MIN_CELLS  = 16;
  localparam int          TAGS       = 16;
  localparam int          WINDOW     = 32;
  localparam int          HOLD       = 4000;
  localparam int          FILL       = 3000;
  localparam int          LOADED     = 2;
  localparam logic [11:0] DOM_BLOCK  = 12'h100;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_corners");
  endfunction

  task wait_idle(string what);
    longint waited;
    int     open;
    waited = 0;
    do begin
      env.wait_cycles(16);
      waited += 16;
      open = 0;
      for (int d = 0; d < env.num_domains; d++) open += sc_outstanding(d);
    end while (open > 0 && waited < 60000);
    void'(check(open == 0, $sformatf("%s: %0d requests still open", what, open)));
  endtask

  // Only operations 1 to 3 are defined
  task bad_operations();
    int operations[4] = '{5, 8, 12, 15};
    foreach (operations[i]) begin
      void'(check(sc_request(HUB_ROUTE, HUB_ROUTE, i % env.num_domains, operations[i], 32'(REG_ID), 32'h0) >= 0,
                  $sformatf("request with operation %0d sent", operations[i])));
    end
    wait_idle("undefined operations");
  endtask

  // Every pool entry outstanding on one port with a quota of 16. The
  // parent holds one reserved tag per domain, so the reads rotate over the
  // domains, and those outside the port's mask take shared tags.
  task full_quota();
    int port;
    int domain;
    port   = 1;
    domain = port % env.num_domains;
    write_reg(port_addr(port, TOP_PORT_CTRL), {11'b0, 5'(MAX_QUOTA), 8'(1 << domain), 6'b0, 1'b0, 1'b1});
    env.endpoints[port].reply_delay = 300;
    for (int n = 0; n < MAX_QUOTA; n++) begin
      void'(check(sc_request(port, HUB_ROUTE, n % env.num_domains, OP_READ, 32'h0040_0000 + 32'(n), 32'h0) >= 0,
                  $sformatf("read %0d to port %0d sent", n, port)));
    end
    wait_idle("reads at a quota of 16");
    env.endpoints[port].reply_delay = 4;
    set_port(port, 1, 0, 8'(1 << domain));
  endtask

  // Block reads of every domain against a pool of four cells, so that a
  // domain past its minimum is refused until cells come back
  task small_pool();
    logic [31:0] cells;
    logic [31:0] status;
    int          port;
    read_reg(POOL_CELLS, cells);
    write_reg(POOL_CELLS, 32'(SMALL_POOL));
    env.wait_cycles(8);
    read_reg(SC_STATUS, status);
    void'(check(status[11:0] == 12'(SMALL_POOL), $sformatf("POOL_FREE %0d with an idle pool", status[11:0])));
    for (int round = 0; round < 3; round++) begin
      for (int d = 0; d < env.num_domains; d++) begin
        port = d + env.num_domains * round;
        if (port >= env.num_ports) port = d;
        void'(check(sc_request(port, HUB_ROUTE, d, OP_READ_BLOCK, 32'h0050_0000 + 32'h100 * 32'(port), 32'd15) >= 0,
                    $sformatf("block read of domain %0d sent", d)));
      end
    end
    wait_idle("block reads with a small pool");
    env.wait_cycles(8);
    read_reg(SC_STATUS, status);
    void'(check(status[11:0] == 12'(SMALL_POOL), $sformatf("POOL_FREE %0d after the block reads", status[11:0])));
    write_reg(POOL_CELLS, cells);
  endtask

  // Every reply cell written and held behind a stalled uplink. The parent
  // keeps its staging entries for HOLD frames, so the hub runs out of credit
  // after the first WINDOW replies and the block reads, written within FILL
  // cycles, stay in the buffer. The reader still loads its reply register
  // and the send register without credit, so up to LOADED cells come back.
  task full_buffer();
    logic [31:0] cells;
    logic [31:0] status;
    int          total;
    int          left;
    int          words;
    int          domain;
    int          open;
    int          free_delay;
    read_reg(POOL_CELLS, cells);
    total = int'(cells[11:0]) + MIN_CELLS * env.num_domains;
    if (total > TAGS * MIN_CELLS) begin
      note($sformatf("%s: %0d reply cells exceed %0d block reads, buffer not filled", name, total, TAGS));
      return;
    end

    // Spend the credit window. It is wider than the parent's 16 tags, so
    // each read waits for a free tag.
    free_delay             = env.parent.free_delay;
    env.parent.free_delay  = HOLD;
    for (int n = 0; n < WINDOW; n++) begin
      int waited;
      waited = 0;
      while (sc_request(HUB_ROUTE, HUB_ROUTE, n % env.num_domains, OP_READ, 32'(REG_ID), 32'h0) < 0 &&
             waited < 4000) begin
        env.wait_cycles(8);
        waited += 8;
      end
      void'(check(waited < 4000, $sformatf("credit read %0d sent", n)));
    end
    wait_idle("reads that spend the credit window");

    // Block reads that reserve every cell. The domain registers are the
    // only 16 mapped words in a row, so no read ends early on a hole.
    left = total;
    for (int n = 0; n < TAGS && left > 0; n++) begin
      words  = left < MIN_CELLS ? left : MIN_CELLS;
      domain = n % env.num_domains;
      left  -= words;
      void'(check(sc_request(HUB_ROUTE, HUB_ROUTE, domain, OP_READ_BLOCK, 32'(DOM_BLOCK), 32'(words - 1)) >= 0,
                  $sformatf("block read %0d of %0d words sent", n, words)));
    end
    env.parent.free_delay = free_delay;
    env.wait_cycles(FILL);

    // Nothing can have left yet
    read_reg(SC_STATUS, status);
    void'(check(status[11:0] <= 12'(LOADED), $sformatf("POOL_FREE %0d with every cell held or loaded, at most %0d",
                                                        status[11:0], LOADED)));
    open = 0;
    for (int d = 0; d < env.num_domains; d++) open += sc_outstanding(d);
    void'(check(open == (total + MIN_CELLS - 1) / MIN_CELLS,
                $sformatf("%0d block reads open behind the stalled uplink", open)));

    wait_idle("block reads behind a stalled uplink");
    env.wait_cycles(8);
    read_reg(SC_STATUS, status);
    void'(check(status[11:0] == cells[11:0], $sformatf("POOL_FREE %0d after the buffer drained", status[11:0])));
  endtask

  virtual task run();
    bit ok;
    bring_up(ok);
    if (!ok) return;
    bench.check_endpoint_time = 0;
    bench.expect_commands     = 0;
    bad_operations();
    full_quota();
    small_pool();
    full_buffer();
    finish_checks();
  endtask

endclass
