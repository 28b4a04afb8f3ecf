// =============================================================================
// nsk_sc_follow_pair.svh : reply pairs across failed frames in a follow window
// =============================================================================

class nsk_sc_follow_pair extends nsk_sc_base;

  localparam logic [11:0] REG_COUNT_LO    = 12'h028;
  localparam logic [11:0] REG_COUNT_HI    = 12'h02C;
  localparam logic [11:0] REG_EQ_PORT     = 12'h080;
  localparam logic [11:0] REG_EQ_FRAME_LO = 12'h084;
  localparam logic [11:0] REG_EQ_FRAME_HI = 12'h088;
  localparam logic [11:0] REG_EQ_SETTING  = 12'h08C;
  localparam logic [11:0] REG_EQ_STEP     = 12'h0B4;
  localparam int          PORT_EQ         = 'h14;
  localparam int          PORT_CRC_ERRS   = 'h20;
  localparam int          PORT_LOSTS      = 'h2C;
  localparam int          PORT_EQ_STEPS   = 'h34;

  localparam int          PORT            = 1;
  localparam int          BLOCK_WORDS     = 16;
  localparam int          SERIES_CODES    = 40;
  localparam int          SERIES_SPACING  = 128;
  localparam int          TIMEOUT_CYCLES  = 3000;
  localparam int          ROUND_TIMEOUT   = 12000;

  bit                     series;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_follow_pair");
  endfunction

  function logic [11:0] port_reg(int offset);
    return lane_reg(PORT, env.num_ports, offset);
  endfunction

  task steps_left(output int steps);
    logic [31:0] value;
    read_reg(port_reg(PORT_EQ_STEPS), value);
    steps = int'(value[8:0]);
  endtask

  // ===========================================================================
  // Series of SIZE 1 steps on the port, which keeps its follow window open
  // ===========================================================================

  task start_series(output bit ok);
    logic [31:0] count_lo;
    logic [31:0] count_hi;
    logic [31:0] setting;
    longint      at_frame;
    longint      waited;
    int          steps;
    read_reg(port_reg(PORT_EQ), setting);
    if (!check(setting == 32'h0, $sformatf("port %0d PORT_EQ %08h before the series", PORT, setting))) begin
      ok = 0;
      return;
    end
    write_reg(REG_EQ_STEP, {16'(SERIES_SPACING), 14'b0, 2'd1});
    read_reg(REG_COUNT_LO, count_lo);
    read_reg(REG_COUNT_HI, count_hi);
    at_frame = {count_hi[15:0], count_lo} + 200;
    write_reg(REG_EQ_PORT, 32'(PORT));
    write_reg(REG_EQ_FRAME_LO, at_frame[31:0]);
    write_reg(REG_EQ_FRAME_HI, {16'h0, at_frame[47:32]});
    write_reg(REG_EQ_SETTING, {1'b1, 7'b0, 8'(SERIES_CODES), 16'h0});

    // The window opens with the first step
    waited = 0;
    steps  = SERIES_CODES;
    while ((steps == 0 || steps >= SERIES_CODES) && waited < 4000) begin
      env.wait_cycles(50);
      waited += 50;
      steps_left(steps);
    end
    ok = check(steps > 0 && steps < SERIES_CODES,
               $sformatf("port %0d series running with %0d of %0d steps left", PORT, steps, SERIES_CODES));
  endtask

  // ===========================================================================
  // One block read whose reply k loses its body and reply k + 1 its head
  // ===========================================================================

  task broken_pair(int k, int round);
    nsk_sc_expect item;
    logic [31:0]  addr;
    logic [31:0]  value;
    longint       started;
    int           steps;
    int           crc_before;
    int           losts_before;
    int           kinds;
    int           words;
    bit           loss_seen;
    bit           is_head[$];
    bit           passed[$];
    addr = 32'h0300_0000 + 32'h1000 * 32'(round);

    read_reg(port_reg(PORT_CRC_ERRS), value);
    crc_before = int'(value[7:0]);
    read_reg(port_reg(PORT_LOSTS), value);
    losts_before = int'(value[7:0]);
    if (series) begin
      steps_left(steps);
      void'(check(steps > 0, $sformatf("round %0d: series of port %0d still running", round, PORT)));
    end

    // The words staged before the loss, then the hub's own status
    for (int reply = 0; reply < BLOCK_WORDS; reply++) begin
      is_head.push_back(1);
      passed.push_back(reply != k + 1);
      is_head.push_back(0);
      passed.push_back(reply != k);
    end
    words = nsk_ref_pkg::nsk_ref_sc::staged_before_loss(is_head, passed, loss_seen);
    started = env.endpoints[PORT].replies_started;
    kinds   = env.endpoints[PORT].broken_kinds.size();
    env.endpoints[PORT].break_body   = started + longint'(k) + 1;
    env.endpoints[PORT].break_frames = 2;
    item = new(-1, $sformatf("block read of port %0d at %08h, reply %0d body and reply %0d head broken", PORT,
                             addr, k, k + 1));
    for (int word = 0; word < words; word++)
      item.add(SC_ST_OK_MORE, endpoint_value(PORT, nsk_ref_pkg::nsk_ref_sc::block_address(addr, word)), 1);
    item.add(loss_seen ? SC_ST_LINK_DOWN : SC_ST_TIMEOUT, 32'h0, 0);
    send(PORT, SC_HOP_HUB, PORT % env.num_domains, OP_READ_BLOCK, addr, 32'(BLOCK_WORDS - 1), item);
    wait_all(ROUND_TIMEOUT, $sformatf("round %0d", round));
    note($sformatf("%s: round %0d, k = %0d, %0d replies, final status %0d", name, round, k, item.replies,
                   item.final_status));
    void'(check(words == k && loss_seen, $sformatf("round %0d: model stages %0d words before the loss", round, words)));
    void'(check(item.replies == k + 1 && item.final_status == SC_ST_LINK_DOWN,
                $sformatf("round %0d: %0d words then ST_LINK_DOWN, seen %0d replies ending with status %0d", round,
                          k, item.replies, item.final_status)));

    // The two broken frames were the body of reply k and the head of k + 1
    void'(check(env.endpoints[PORT].broken_kinds.size() == kinds + 2 &&
                is_reply_body(3'(env.endpoints[PORT].broken_kinds[kinds])) &&
                env.endpoints[PORT].broken_kinds[kinds + 1] == UP_REPLY_HEAD,
                $sformatf("round %0d: endpoint broke a reply body and the next reply head", round)));

    // The lane counted both and stayed up
    read_reg(port_reg(PORT_CRC_ERRS), value);
    void'(check(int'(value[7:0]) - crc_before == 2, $sformatf("round %0d: PORT_CRC_ERRS stepped by %0d, expected 2",
                                                              round, int'(value[7:0]) - crc_before)));
    read_reg(port_reg(PORT_LOSTS), value);
    void'(check(int'(value[7:0]) == losts_before, $sformatf("round %0d: PORT_LOSTS %0d, was %0d", round,
                                                           value[7:0], losts_before)));
    read_reg(port_reg(PORT_STATUS), value);
    void'(check(value[2:0] == 3'(LANE_UP_STATE), $sformatf("round %0d: port %0d PORT_STATUS %08h", round, PORT,
                                                          value)));
    if (series) begin
      steps_left(steps);
      void'(check(steps > 0, $sformatf("round %0d: series still running after the read", round)));
    end

    // The port answers again after its credit reset
    read_port(PORT, addr + 32'h800, item);
    wait_all(ROUND_TIMEOUT, $sformatf("read after round %0d", round));
  endtask

  virtual task run();
    bit ok;
    int pairs[] = '{0, 6, 14};
    bring_up(ok);
    if (!ok) return;
    write_reg(SC_REG_TIMEOUT, 32'(TIMEOUT_CYCLES));
    env.parent.timeout_frames = 4 * TIMEOUT_CYCLES;
    env.parent.keep_words     = 1;

    // With +series=0 the same reads run outside a follow window
    series = plusarg_int("series", 1) != 0;
    if (series) begin
      start_series(ok);
      if (!ok) return;
    end
    foreach (pairs[round]) broken_pair(pairs[round], round);
    final_report();
    check_parent();
  endtask

endclass
