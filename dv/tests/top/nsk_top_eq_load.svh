// =============================================================================
// nsk_top_eq_load.svh : series under full slow-control load and commands
// =============================================================================

class nsk_top_eq_load extends nsk_top_eq_series;

  localparam int          BLOCK_WORDS     = 16;
  localparam int          CARRY_PORT      = 4;
  localparam int          LOAD_FREE_DELAY = 150;
  localparam int          LOAD_POOL_CELLS = 4;
  localparam real         LONG_FIBER_M    = 100.0;
  localparam logic [11:0] TOP_POOL_CELLS  = 12'h094;

  longint blocks_sent;
  longint singles_sent;

  function new(nsk_tb_env environment);
    super.new(environment, "top_eq_load");
    blocks_sent  = 0;
    singles_sent = 0;
  endfunction

  // Block reads of 16 words to the ports in a series, which wait for
  // credit at the far end, and single reads to every port, as fast as the
  // parent has tags
  task load(logic [63:0] block_ports);
    int port;
    int id;
    while (traffic_on) begin
      env.wait_cycles(4);
      port = $urandom_range(env.num_ports - 1, 0);
      if (block_ports[port] && $urandom_range(3, 0) != 0) begin
        id = sc_request(port, 63, port % env.num_domains, OP_READ_BLOCK, 32'($urandom) & ~32'h3,
                        32'(BLOCK_WORDS - 1));
        if (id >= 0) blocks_sent++;
      end else begin
        id = sc_request(port, 63, port % env.num_domains, OP_READ, 32'($urandom), 32'h0);
        if (id >= 0) singles_sent++;
      end
    end
  endtask

  task drain_requests(string what);
    int open;
    int waited;
    waited = 0;
    do begin
      env.wait_cycles(100);
      waited += 100;
      open = 0;
      for (int d = 0; d < env.num_domains; d++) open += sc_outstanding(d);
    end while (open > 0 && waited < 40000);
    void'(check(open == 0, $sformatf("every request ended %s, %0d open", what, open)));
  endtask

  virtual task run();
    bit          ok;
    logic [63:0] ports;
    longint      at_frame;
    int          most;
    longint      waits;
    int          free_delay;
    logic [31:0] cells;
    longint      tag_frames_sent;
    longint      waits_up;

    // Ports 0 to 3 share a staging group, whose drain of one reply per
    // frame is below their four block-read streams. At 100 m about 25 of
    // the 32 credits of a port are on the fibers, so a short backlog in
    // the staging leaves the endpoint without credit.
    ports = 64'hF;
    for (int p = 0; p < 4; p++) begin
      tx_fiber[p].set_length(LONG_FIBER_M, 0.0);
      rx_fiber[p].set_length(LONG_FIBER_M, 0.0);
    end
    series_bring_up(ok);
    if (!ok) return;
    bench.check_upstream = 1;
    eq_step(3, 128);

    // A command to every domain in every frame, and the load
    env.parent.tag_mask   = 8'hFF;
    env.parent.tag_frames = 1;
    free_delay = env.parent.free_delay;

    foreach (env.endpoints[p]) env.endpoints[p].no_credit_frames = 0;
    tag_frames_sent = env.parent.tag;
    traffic_on = 1;
    fork
      load(ports);
    join_none

    // Series up and down on four ports, with no carry. The walk up runs
    // with the reply buffer at its reset size, so that several block reads
    // of a port are in flight at once.
    at_frame = group_frame(4);
    for (int p = 0; p < 4; p++) eq_move(p, at_frame, bench.hub.eq[p], 64 + 40 * p);
    follow_series(ports, "series under load up");
    waits_up = 0;
    for (int p = 0; p < 4; p++) waits_up += env.endpoints[p].no_credit_frames;

    // The walk down with a pool of four shared cells and a parent that
    // frees its reply staging late. The pool is lowered only once every
    // request has ended, because no rule covers a pool smaller than its
    // cells in use.
    traffic_on = 0;
    drain_requests("before POOL_CELLS was lowered");
    read_reg(TOP_POOL_CELLS, cells);
    write_reg(TOP_POOL_CELLS, 32'(LOAD_POOL_CELLS));
    env.parent.free_delay = LOAD_FREE_DELAY;
    traffic_on = 1;
    fork
      load(ports);
    join_none
    at_frame = group_frame(4);
    for (int p = 0; p < 4; p++) eq_move(p, at_frame, bench.hub.eq[p], -(64 + 40 * p));
    follow_series(ports, "series under load down");

    // A downward carry under commands in every frame stops the series
    write_reg(TOP_IRQ_STATUS, 32'(1) << TOP_IRQ_EQ_CANCEL);
    at_frame = bench.hub.count + 100;
    eq_request(CARRY_PORT, at_frame, 0, 1, 249);
    wait_frame(at_frame + 70);
    void'(check(bench.hub.eq_stopped[CARRY_PORT] && bench.hub.lost_frames[CARRY_PORT].size() == 0,
                "model stopped the series at its carry under commands in every frame"));
    check_port_eq(CARRY_PORT, "carry stopped under commands");
    check_irq_bit(TOP_IRQ_EQ_CANCEL, 1, "EQ_CANCEL after the stopped carry");

    waits  = 0;
    for (int p = 0; p < 4; p++) waits += env.endpoints[p].no_credit_frames;
    tag_frames_sent = env.parent.tag - tag_frames_sent;
    traffic_on = 0;
    env.parent.tag_frames = 0;
    env.parent.free_delay = free_delay;
    drain_requests("after the load");
    env.wait_cycles(2000);
    write_reg(TOP_POOL_CELLS, cells);
    most = 0;
    foreach (env.endpoints[p]) if (env.endpoints[p].most_in_flight > most) most = env.endpoints[p].most_in_flight;
    note($sformatf("%s: %0d block reads and %0d single reads sent, %0d frames without credit at ports 0 to 3 (%0d in the walk up), at most %0d replies in flight",
                   name, blocks_sent, singles_sent, waits, waits_up, most));
    void'(check(blocks_sent > 0 && singles_sent > 0, "block and single reads sent during the series"));
    void'(check(waits > 0, $sformatf("replies of the ports in a series waited %0d frames for credit", waits)));
    void'(check(tag_frames_sent > 0, $sformatf("%0d frames of the parent tagged with a command to every domain", tag_frames_sent)));
    void'(check(bench.sb.upstream_checked > 0,
                $sformatf("%0d upstream frames checked for almost-full and error", bench.sb.upstream_checked)));
    finish_series();
  endtask

endclass
