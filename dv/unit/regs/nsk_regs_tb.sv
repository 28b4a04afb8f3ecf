// =============================================================================
// nsk_regs_tb.sv : unit testbench of the register block
// =============================================================================

module nsk_regs_tb;
  import nsk_pkg::*;

`ifdef NSK_SMALL_BUILD
  localparam int NUM_PORTS = 11;
  localparam int NUM_DOMAINS = 4;
  localparam int POOL_RESET = 188;
  localparam string BUILD = "small";
`else
  localparam int NUM_PORTS = 47;
  localparam int NUM_DOMAINS = 8;
  localparam int POOL_RESET = 888;
  localparam string BUILD = "large";
`endif

  localparam int NUM_LANES = NUM_PORTS + 1;
  localparam int WATCHDOG_CYCLES = 600_000;

  // ===========================================================================
  // Addresses from the register map
  // ===========================================================================

  localparam int A_ID = 'h000;
  localparam int A_BUILD = 'h004;
  localparam int A_IRQ_STATUS = 'h008;
  localparam int A_IRQ_ENABLE = 'h00C;
  localparam int A_LINK_CTRL = 'h010;
  localparam int A_FC_CTRL = 'h014;
  localparam int A_FENCE_THRESH = 'h018;
  localparam int A_VOTE_REPAIRS = 'h01C;
  localparam int A_TIME_CTRL = 'h020;
  localparam int A_TIME_STATUS = 'h024;
  localparam int A_TIME_COUNT_LO = 'h028;
  localparam int A_TIME_COUNT_HI = 'h02C;
  localparam int A_TIME_MISMATCHES = 'h030;
  localparam int A_UPSET_STATUS = 'h034;
  localparam int A_VOTE_FATALS = 'h038;
  localparam int A_TQ_FIRE_LO = 'h040;
  localparam int A_TQ_FIRE_HI = 'h044;
  localparam int A_TQ_CMD = 'h048;
  localparam int A_TQ_STATUS = 'h04C;
  localparam int A_TQ_REJECTS = 'h050;
  localparam int A_TQ_LATES = 'h054;
  localparam int A_TQ_FIRED = 'h058;
  localparam int A_DDMTD_OFFSET = 'h060;
  localparam int A_CAL_CTRL = 'h064;
  localparam int A_CAL_STATUS = 'h068;
  localparam int A_CAL_TARGET = 'h06C;
  localparam int A_CAL_PORTS_LO = 'h070;
  localparam int A_CAL_PORTS_HI = 'h074;
  localparam int A_EQ_PORT = 'h080;
  localparam int A_EQ_FRAME_LO = 'h084;
  localparam int A_EQ_FRAME_HI = 'h088;
  localparam int A_EQ_SETTING = 'h08C;
  localparam int A_POOL_CELLS = 'h094;
  localparam int A_SC_TIMEOUT = 'h098;
  localparam int A_SC_STATUS = 'h09C;
  localparam int A_SC_TIMEOUTS = 'h0A0;
  localparam int A_SC_LINK_DOWNS = 'h0A4;
  localparam int A_SC_REJECTS = 'h0A8;
  localparam int A_SC_STALE = 'h0AC;
  localparam int A_UP_CMD_DROPS = 'h0B0;
  localparam int A_EQ_STEP = 'h0B4;
  localparam int A_UP_BASE = 'h0C0;

  // Offsets inside a domain block
  localparam int D_CTRL = 'h00;
  localparam int D_THRESH = 'h04;
  localparam int D_HOLDOFF = 'h08;
  localparam int D_STATUS = 'h0C;
  localparam int D_WAITS = 'h10;
  localparam int D_CLEARS = 'h14;
  localparam int D_DROPS = 'h18;
  localparam int D_REPLIES = 'h1C;

  // Offsets inside a port block
  localparam int P_CTRL = 'h00;
  localparam int P_ASYM = 'h04;
  localparam int P_CMD = 'h08;
  localparam int P_STATUS = 'h0C;
  localparam int P_PHASE = 'h10;
  localparam int P_EQ = 'h14;
  localparam int P_RTT = 'h18;
  localparam int P_ONEWAY = 'h1C;
  localparam int P_CRC_ERRS = 'h20;
  localparam int P_HDR_ERRS = 'h24;
  localparam int P_RELOCKS = 'h28;
  localparam int P_LOSTS = 'h2C;
  localparam int P_EQ_END = 'h30;
  localparam int P_EQ_STEPS = 'h34;

  function automatic int dom_base(input int d);
    return 'h100 + 'h20 * d;
  endfunction

  // Lane NUM_PORTS is the upstream block
  function automatic int lane_base(input int l);
    return (l == NUM_PORTS) ? A_UP_BASE : 'h200 + 'h40 * l;
  endfunction

  // ===========================================================================
  // Clock, reset and the block
  // ===========================================================================

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        PSEL = 1'b0;
  logic        PENABLE = 1'b0;
  logic        PWRITE = 1'b0;
  logic [11:0] PADDR = '0;
  logic [31:0] PWDATA = '0;
  logic [ 3:0] PSTRB = '0;
  logic [ 2:0] PPROT = '0;
  logic [31:0] PRDATA;
  logic        PREADY;
  logic        PSLVERR;
  logic        irq;

  always #6.25 clk = ~clk;

  nsk_cfg_if #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) cfg ();
  nsk_stat_if #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) stat ();
  nsk_phase_if #(.NUM_LANES(NUM_LANES)) phases ();
  nsk_eq_if #(.NUM_PORTS(NUM_PORTS)) eq ();
  nsk_time_if ftime ();
  nsk_inband_if inband ();

  nsk_regs #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) dut (
      .clk_core  (clk),
      .rst_core_n(rst_n),
      .PSEL      (PSEL),
      .PENABLE   (PENABLE),
      .PWRITE    (PWRITE),
      .PADDR     (PADDR),
      .PWDATA    (PWDATA),
      .PSTRB     (PSTRB),
      .PPROT     (PPROT),
      .PRDATA    (PRDATA),
      .PREADY    (PREADY),
      .PSLVERR   (PSLVERR),
      .irq       (irq),
      .cfg       (cfg),
      .stat      (stat),
      .phase     (phases),
      .eq        (eq),
      .ftime     (ftime),
      .inband    (inband)
  );

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL %s watchdog after %0d cycles", BUILD, cycle);
      $display("SUMMARY %s 0 1", BUILD);
      $fatal(1, "watchdog");
    end
  end

  // ===========================================================================
  // Register model
  // ===========================================================================

  // Expected contents and writable bits of every mapped address. Counters
  // and interrupt status follow the events the testbench drives.
  logic [31:0] exp_val  [int];
  logic [31:0] rw_mask  [int];
  bit          is_count [int];
  logic [15:0] count_max[int];

  function automatic void add(input int addr, input logic [31:0] reset, input logic [31:0] mask);
    exp_val[addr]  = reset;
    rw_mask[addr]  = mask;
    is_count[addr] = 1'b0;
  endfunction

  function automatic void add_count(input int addr, input int width = 16);
    add(addr, '0, '0);
    is_count[addr]  = 1'b1;
    count_max[addr] = 16'((1 << width) - 1);
  endfunction

  function automatic logic [31:0] ports_lo();
    return (NUM_PORTS >= 32) ? 32'hFFFF_FFFF : 32'((64'd1 << NUM_PORTS) - 1);
  endfunction

  function automatic logic [31:0] ports_hi();
    return (NUM_PORTS > 32) ? 32'((64'd1 << (NUM_PORTS - 32)) - 1) : 32'd0;
  endfunction

  function automatic void model_reset();
    exp_val.delete();
    rw_mask.delete();
    is_count.delete();
    count_max.delete();

    // Global
    add(A_ID, 32'h4E53_4B01, '0);
    add(A_BUILD, {16'd0, 8'(NUM_DOMAINS), 8'(NUM_PORTS)}, '0);
    add(A_IRQ_STATUS, '0, '0);
    add(A_IRQ_ENABLE, '0, 32'h0000_7FFF);
    add(A_LINK_CTRL, 32'h0000_0408, 32'h0000_FFFF);
    add(A_FC_CTRL, 32'h0000_0001, 32'h0000_0003);
    add(A_FENCE_THRESH, '0, 32'h0000_FFFF);
    add_count(A_VOTE_REPAIRS);
    add(A_TIME_CTRL, 32'h0000_0002, 32'h0000_0006);
    add(A_TIME_STATUS, '0, '0);
    add(A_TIME_COUNT_LO, '0, '0);
    add(A_TIME_COUNT_HI, '0, '0);
    add_count(A_TIME_MISMATCHES);
    add(A_UPSET_STATUS, '0, '0);
    add_count(A_VOTE_FATALS);
    add(A_TQ_FIRE_LO, '0, 32'hFFFF_FFFF);
    add(A_TQ_FIRE_HI, '0, 32'h0000_FFFF);
    add(A_TQ_CMD, '0, 32'h0000_FFFF);
    add(A_TQ_STATUS, '0, '0);
    add_count(A_TQ_REJECTS);
    add_count(A_TQ_LATES);
    add_count(A_TQ_FIRED);
    add(A_DDMTD_OFFSET, '0, 32'h0000_FFFF);
    add(A_CAL_CTRL, '0, '0);
    add(A_CAL_STATUS, '0, '0);
    add(A_CAL_TARGET, 32'h0000_4000, 32'h0FFF_FFFF);
    add(A_CAL_PORTS_LO, ports_lo(), ports_lo());
    add(A_CAL_PORTS_HI, ports_hi(), ports_hi());
    add(A_EQ_PORT, '0, 32'h0000_003F);
    add(A_EQ_FRAME_LO, '0, 32'hFFFF_FFFF);
    add(A_EQ_FRAME_HI, '0, 32'h0000_FFFF);
    add(A_EQ_SETTING, '0, 32'h00FF_013F);
    add(A_POOL_CELLS, 32'(POOL_RESET), 32'h0000_0FFF);
    add(A_SC_TIMEOUT, 32'd8000, 32'h000F_FFFF);
    add(A_SC_STATUS, '0, '0);
    add_count(A_SC_TIMEOUTS);
    add_count(A_SC_LINK_DOWNS);
    add_count(A_SC_REJECTS);
    add_count(A_SC_STALE);
    add_count(A_UP_CMD_DROPS);
    add(A_EQ_STEP, 32'h0400_0002, 32'hFFFF_0003);

    // Domains
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      add(dom_base(d) + D_CTRL, 32'h0010_0011, 32'h03FF_00F1);
      add(dom_base(d) + D_THRESH, 32'h00F0_80C0, 32'h00FF_FFFF);
      add(dom_base(d) + D_HOLDOFF, 32'd64, 32'h0000_FFFF);
      add(dom_base(d) + D_STATUS, '0, '0);
      add_count(dom_base(d) + D_WAITS);
      add_count(dom_base(d) + D_CLEARS);
      add_count(dom_base(d) + D_DROPS);
      add_count(dom_base(d) + D_REPLIES);
    end

    // Lanes
    for (int l = 0; l <= NUM_PORTS; l++) begin
      int b = lane_base(l);
      if (l == NUM_PORTS) begin
        add(b + P_CTRL, '0, 32'h0300_0000);
      end else begin
        add(b + P_CTRL, 32'h0004_0001 | (32'd1 << (8 + l % NUM_DOMAINS)),
            32'h031F_0003 | (32'((1 << NUM_DOMAINS) - 1) << 8));
        add(b + P_ASYM, '0, 32'h0000_FFFF);
        add(b + P_EQ, '0, '0);
        add(b + P_EQ_END, '0, '0);
        add(b + P_EQ_STEPS, '0, '0);
        add(b + P_RTT, '0, '0);
        add(b + P_ONEWAY, '0, '0);
      end
      add(b + P_CMD, '0, '0);
      add(b + P_STATUS, '0, '0);
      add(b + P_PHASE, '0, '0);
      add_count(b + P_CRC_ERRS, 8);
      add_count(b + P_HDR_ERRS, 8);
      add_count(b + P_RELOCKS, 8);
      add_count(b + P_LOSTS, 8);
    end
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Effect of one write on the model
  function automatic void model_write(input int addr, input logic [31:0] data,
                                      input logic [3:0] strb);
    logic [31:0] m;
    if (!exp_val.exists(addr)) return;
    m = rw_mask[addr] & byte_mask(strb);
    if (is_count[addr]) begin
      // Replies register: only the count in [31:16] is cleared
      exp_val[addr] = '0;
    end else if (addr == A_IRQ_STATUS || addr == A_UPSET_STATUS) begin
      exp_val[addr] = exp_val[addr] & ~(data & byte_mask(strb));
    end else begin
      exp_val[addr] = (exp_val[addr] & ~m) | (data & m);
    end

    // LOSS_BAD below 3 is stored as 3, SIZE 0 as 1 and SPACING below 128
    // as 128
    if (addr == A_LINK_CTRL && exp_val[addr][15:8] < 8'd3) exp_val[addr][15:8] = 8'd3;
    if (addr == A_EQ_STEP && exp_val[addr][1:0] == 2'd0) exp_val[addr][1:0] = 2'd1;
    if (addr == A_EQ_STEP && exp_val[addr][31:16] < 16'd128) exp_val[addr][31:16] = 16'd128;
  endfunction

  // One event on a counter, in bits [15:0] or [31:16] for domain replies
  function automatic void model_count(input int addr, input bit high = 1'b0);
    if (high) begin
      if (exp_val[addr][31:16] != 16'hFFFF) exp_val[addr][31:16]++;
    end else begin
      if (exp_val[addr][15:0] != count_max[addr]) exp_val[addr][15:0]++;
    end
  endfunction

  // ===========================================================================
  // Results
  // ===========================================================================

  int    passed = 0;
  int    failed = 0;
  int    errors = 0;
  string test_name;

  task automatic begin_test(input string name);
    test_name = name;
    errors = 0;
    $display("INFO %s start %s at cycle %0d", BUILD, name, cycle);
  endtask

  task automatic end_test();
    if (errors == 0) begin
      passed++;
      $display("PASS %s %s", BUILD, test_name);
    end else begin
      failed++;
      $display("FAIL %s %s (%0d errors)", BUILD, test_name, errors);
    end
  endtask

  task automatic error(input string text);
    errors++;
    if (errors <= 10) $display("ERROR %s %s: %s (cycle %0d)", BUILD, test_name, text, cycle);
  endtask

  // ===========================================================================
  // APB master
  // ===========================================================================

  // Drives one transfer from the next falling edge and checks the two wait
  // states. Inputs change at falling edges, so the block samples them at the
  // following rising edge.
  task automatic apb(input bit write, input int addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int waits = 0;
    @(negedge clk);
    PSEL = 1'b1;
    PENABLE = 1'b0;
    PWRITE = write;
    PADDR = 12'(addr);
    PWDATA = data;
    PSTRB = write ? strb : 4'h0;
    @(negedge clk);
    PENABLE = 1'b1;
    while (!PREADY) begin
      @(negedge clk);
      waits++;
      if (waits > 8) begin
        error($sformatf("no PREADY for 0x%03x", addr));
        break;
      end
    end
    if (waits != 2) error($sformatf("%0d wait states at 0x%03x", waits, addr));
    rdata = PRDATA;
    err   = PSLVERR;
    @(negedge clk);
    PSEL = 1'b0;
    PENABLE = 1'b0;
  endtask

  task automatic apb_write(input int addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit          err;
    apb(1'b1, addr, data, strb, rdata, err);
    if (err != !exp_val.exists(addr)) error($sformatf("PSLVERR %0d on write 0x%03x", err, addr));
    model_write(addr, data, strb);
  endtask

  task automatic apb_check(input int addr, input string what = "");
    logic [31:0] rdata;
    bit          err;
    apb(1'b0, addr, '0, '0, rdata, err);
    if (err) error($sformatf("PSLVERR on read 0x%03x", addr));
    if (rdata !== exp_val[addr]) begin
      error($sformatf("read 0x%03x %s got %08x expected %08x", addr, what, rdata, exp_val[addr]));
    end
  endtask

  task automatic check_all(input string what);
    foreach (exp_val[addr]) apb_check(addr, what);
  endtask

  // ===========================================================================
  // In-band master
  // ===========================================================================

  task automatic ib(input bit write, input int addr, input logic [31:0] data,
                    output logic [31:0] rdata, output bit err, output int latency);
    @(negedge clk);
    inband.req_valid = 1'b1;
    inband.req.write = write;
    inband.req.addr  = 12'(addr);
    inband.req.wdata = data;
    while (!inband.req_ready) @(negedge clk);
    @(negedge clk);
    inband.req_valid = 1'b0;
    latency = 1;
    while (!inband.resp_valid && latency < 20) begin
      @(negedge clk);
      latency++;
    end
    if (!inband.resp_valid) error("no in-band response");
    rdata = inband.resp.rdata;
    err   = inband.resp.error;
  endtask

  // ===========================================================================
  // Command pulse monitors
  // ===========================================================================

  int                         sync_pulses = 0;
  int                         tq_pulses = 0;
  int                         cal_pulses = 0;
  int                         eq_pulses = 0;
  int                         reselect_pulses [NUM_LANES];
  timed_cmd_t                 tq_seen;
  logic       [NUM_PORTS-1:0] cal_ports_seen;
  logic       [         68:0] eq_seen;

  initial foreach (reselect_pulses[l]) reselect_pulses[l] = 0;

  always @(negedge clk) begin
    if (cfg.time_sync) sync_pulses++;
    if (cfg.tq_push) begin
      tq_pulses++;
      tq_seen = cfg.tq_entry;
    end
    if (cfg.cal_start) begin
      cal_pulses++;
      cal_ports_seen = cfg.cal_ports;
    end
    if (cfg.eq_push) begin
      eq_pulses++;
      eq_seen = {cfg.eq_port, cfg.eq_frame, cfg.eq_depth, cfg.eq_parity, cfg.eq_fine};
    end
    for (int l = 0; l <= NUM_PORTS; l++) if (cfg.cap_reselect[l]) reselect_pulses[l]++;
  end

  // ===========================================================================
  // Status inputs
  // ===========================================================================

  task automatic clear_inputs();
    for (int l = 0; l <= NUM_PORTS; l++) begin
      stat.lane_state[l] = LANE_DOWN;
      phases.phase[l] = '0;
    end
    stat.lane_cap_fall = '0;
    stat.lane_cap_late = '0;
    stat.lane_cap_hold = '0;
    stat.lane_crc_err = '0;
    stat.lane_hdr_err = '0;
    stat.lane_relock = '0;
    stat.lane_lost = '0;
    stat.lane_cap_switch = '0;
    stat.time_state = TIME_IDLE;
    stat.time_count = '0;
    stat.time_mismatch = 1'b0;
    stat.tq_fill = '0;
    stat.tq_reject = 1'b0;
    stat.tq_late = 1'b0;
    stat.tq_fired = 1'b0;
    stat.phase_moved = 1'b0;
    stat.dom_throttling = '0;
    stat.dom_clear = '0;
    stat.dom_wait = '0;
    stat.dom_qfull = '0;
    stat.port_autofence = '0;
    stat.port_fenced = '0;
    stat.agg_almost_full = '0;
    stat.agg_error = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      stat.agg_max_fill[d]  = '0;
      stat.agg_throttled[d] = '0;
      stat.sc_dom_cells[d]  = '0;
    end
    stat.up_crc_cmd_drop = 1'b0;
    stat.cal_busy = 1'b0;
    stat.cal_done = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      stat.cal_rtt[p] = '0;
      stat.cal_oneway[p] = '0;
      stat.cal_oneway_frac[p] = '0;
      eq.applied_depth[p] = '0;
      eq.applied_fine[p] = '0;
    end
    stat.cal_error = '0;
    stat.cal_failed = '0;
    stat.eq_done = '0;
    stat.eq_cancel = '0;
    stat.eq_pending = '0;
    stat.eq_parity_error = '0;
    stat.eq_stopped = '0;
    stat.eq_range = '0;
    stat.eq_carry_wait = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      stat.eq_steps[p] = '0;
      stat.eq_end[p]   = '0;
    end
    stat.sc_timeout = 1'b0;
    stat.sc_link_down = 1'b0;
    stat.sc_reject = 1'b0;
    stat.sc_stale_reply = 1'b0;
    stat.sc_pool_free = '0;
    stat.sc_dom_replies = '0;
    quiet_upsets();
    phases.valid = '0;
    phases.update = '0;
    eq.applied_parity = '0;
    eq.push = 1'b0;
    eq.push_port = '0;
    eq.frame = '0;
    eq.depth = '0;
    eq.parity = 1'b0;
    eq.fine = '0;
    eq.done = '0;
    eq.cancel = '0;
    ftime.phase = 1'b0;
    ftime.sel = 1'b0;
    ftime.frame_count = '0;
    ftime.msg_valid = 1'b0;
    ftime.msg = '0;
    ftime.timed_valid = 1'b0;
    ftime.timed_cmd = '0;
    ftime.timed_taken = 1'b0;
    ftime.timed_late = 1'b0;
    inband.req_valid = 1'b0;
    inband.req = '0;
  endtask

  task automatic quiet_upsets();
    stat.lane_upset = '0;
    stat.lane_upset_fatal = '0;
    stat.sc_fwd_upset = '0;
    stat.sc_fwd_upset_fatal = '0;
    stat.sc_merge_upset = '0;
    stat.sc_merge_upset_fatal = '0;
    stat.time_upset = 1'b0;
    stat.time_upset_fatal = 1'b0;
    stat.cal_upset = 1'b0;
    stat.cal_upset_fatal = 1'b0;
    stat.dom_upset = 1'b0;
    stat.dom_upset_fatal = 1'b0;
  endtask

  // Effect of the upset pulses of one cycle on the model. Groups are global
  // (time, calibration), domain and port (lanes and slow control), and a
  // pulse with its fatal line high counts as uncorrectable only.
  function automatic logic [1:0] model_upsets();
    logic [2:0] corrected;
    logic [2:0] fatal;
    corrected = '0;
    fatal = '0;
    corrected[0] = (stat.time_upset && !stat.time_upset_fatal) ||
        (stat.cal_upset && !stat.cal_upset_fatal);
    fatal[0] = stat.time_upset_fatal || stat.cal_upset_fatal;
    corrected[1] = stat.dom_upset && !stat.dom_upset_fatal;
    fatal[1] = stat.dom_upset_fatal;
    for (int l = 0; l <= NUM_PORTS; l++) begin
      if (stat.lane_upset[l] && !stat.lane_upset_fatal[l]) corrected[2] = 1'b1;
      if (stat.lane_upset_fatal[l]) fatal[2] = 1'b1;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (stat.sc_fwd_upset[p] && !stat.sc_fwd_upset_fatal[p]) corrected[2] = 1'b1;
      if (stat.sc_merge_upset[p] && !stat.sc_merge_upset_fatal[p]) corrected[2] = 1'b1;
      if (stat.sc_fwd_upset_fatal[p] || stat.sc_merge_upset_fatal[p]) fatal[2] = 1'b1;
    end
    if (|corrected) model_count(A_VOTE_REPAIRS);
    if (|fatal) model_count(A_VOTE_FATALS);
    exp_val[A_UPSET_STATUS] |= {21'd0, fatal, 5'd0, corrected};
    return {|fatal, |corrected};
  endfunction

  // Random events, each with probability 1/4 or less, while event_cycles
  // runs down, and their effect on the counters and interrupt status of the
  // model. One block for all callers keeps the compiled testbench small.
  int event_cycles = 0;

  always @(negedge clk) begin
    logic [31:0] irq_set;
    if (event_cycles > 0) begin
      event_cycles--;
      irq_set = '0;
      stat.time_mismatch = ($urandom % 4) == 0;
      stat.tq_reject = ($urandom % 4) == 0;
      stat.tq_late = ($urandom % 4) == 0;
      stat.tq_fired = ($urandom % 4) == 0;
      stat.phase_moved = ($urandom % 4) == 0;
      stat.cal_done = ($urandom % 4) == 0;
      stat.sc_timeout = ($urandom % 4) == 0;
      stat.sc_link_down = ($urandom % 4) == 0;
      stat.sc_reject = ($urandom % 4) == 0;
      stat.sc_stale_reply = ($urandom % 4) == 0;
      stat.up_crc_cmd_drop = ($urandom % 4) == 0;
      for (int l = 0; l <= NUM_PORTS; l++) begin
        stat.lane_crc_err[l] = ($urandom % 4) == 0;
        stat.lane_hdr_err[l] = ($urandom % 4) == 0;
        stat.lane_relock[l] = ($urandom % 4) == 0;
        stat.lane_lost[l] = ($urandom % 16) == 0;
        stat.lane_cap_switch[l] = ($urandom % 16) == 0;
        if (stat.lane_crc_err[l]) model_count(lane_base(l) + P_CRC_ERRS);
        if (stat.lane_hdr_err[l]) model_count(lane_base(l) + P_HDR_ERRS);
        if (stat.lane_relock[l]) model_count(lane_base(l) + P_RELOCKS);
        if (stat.lane_lost[l]) model_count(lane_base(l) + P_LOSTS);
        stat.lane_upset[l] = ($urandom % 64) == 0;
        stat.lane_upset_fatal[l] = ($urandom % 256) == 0;
      end
      stat.time_upset = ($urandom % 32) == 0;
      stat.time_upset_fatal = ($urandom % 128) == 0;
      stat.cal_upset = ($urandom % 32) == 0;
      stat.cal_upset_fatal = ($urandom % 128) == 0;
      stat.dom_upset = ($urandom % 32) == 0;
      stat.dom_upset_fatal = ($urandom % 128) == 0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        stat.port_autofence[p] = ($urandom % 32) == 0;
        stat.eq_cancel[p] = ($urandom % 32) == 0;
        stat.eq_parity_error[p] = ($urandom % 32) == 0;
        stat.cal_error[p] = ($urandom % 32) == 0;
        stat.eq_done[p] = ($urandom % 32) == 0;
        stat.sc_fwd_upset[p] = ($urandom % 128) == 0;
        stat.sc_fwd_upset_fatal[p] = ($urandom % 512) == 0;
        stat.sc_merge_upset[p] = ($urandom % 128) == 0;
        stat.sc_merge_upset_fatal[p] = ($urandom % 512) == 0;
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        stat.dom_wait[d] = ($urandom % 4) == 0;
        stat.dom_clear[d] = ($urandom % 4) == 0;
        stat.dom_qfull[d] = ($urandom % 4) == 0;
        stat.sc_dom_replies[d] = ($urandom % 4) == 0;
        if (stat.dom_wait[d]) model_count(dom_base(d) + D_WAITS);
        if (stat.dom_clear[d]) model_count(dom_base(d) + D_CLEARS);
        if (stat.dom_qfull[d]) model_count(dom_base(d) + D_DROPS);
        if (stat.sc_dom_replies[d]) model_count(dom_base(d) + D_REPLIES, 1'b1);
      end
      if (stat.time_mismatch) model_count(A_TIME_MISMATCHES);
      if (stat.tq_reject) model_count(A_TQ_REJECTS);
      if (stat.tq_late) model_count(A_TQ_LATES);
      if (stat.tq_fired) model_count(A_TQ_FIRED);
      if (stat.sc_timeout) model_count(A_SC_TIMEOUTS);
      if (stat.sc_link_down) model_count(A_SC_LINK_DOWNS);
      if (stat.sc_reject) model_count(A_SC_REJECTS);
      if (stat.sc_stale_reply) model_count(A_SC_STALE);
      if (stat.up_crc_cmd_drop) model_count(A_UP_CMD_DROPS);

      // Interrupt bits in the order of the register map
      irq_set[0] = stat.time_mismatch;
      irq_set[1] = stat.tq_late;
      irq_set[2] = stat.tq_reject;
      irq_set[3] = stat.phase_moved;
      irq_set[4] = |stat.lane_lost;
      irq_set[5] = |stat.port_autofence;
      irq_set[6] = |stat.eq_cancel;
      irq_set[7] = |stat.eq_parity_error;
      irq_set[8] = stat.cal_done;
      irq_set[9] = |stat.cal_error;
      irq_set[10] = stat.sc_timeout;
      irq_set[11] = |stat.lane_cap_switch;
      irq_set[12] = |stat.eq_done;
      {irq_set[14], irq_set[13]} = model_upsets();
      exp_val[A_IRQ_STATUS] |= irq_set;
    end
  end

  task automatic random_events(input int cycles);
    @(negedge clk);
    event_cycles = cycles;
    wait (event_cycles == 0);
  endtask

  task automatic quiet_events();
    @(negedge clk);
    stat.time_mismatch = 1'b0;
    stat.tq_reject = 1'b0;
    stat.tq_late = 1'b0;
    stat.tq_fired = 1'b0;
    stat.phase_moved = 1'b0;
    stat.cal_done = 1'b0;
    stat.sc_timeout = 1'b0;
    stat.sc_link_down = 1'b0;
    stat.sc_reject = 1'b0;
    stat.sc_stale_reply = 1'b0;
    stat.up_crc_cmd_drop = 1'b0;
    stat.lane_crc_err = '0;
    stat.lane_hdr_err = '0;
    stat.lane_relock = '0;
    stat.lane_lost = '0;
    stat.lane_cap_switch = '0;
    stat.port_autofence = '0;
    stat.eq_cancel = '0;
    stat.eq_parity_error = '0;
    stat.cal_error = '0;
    stat.eq_done = '0;
    stat.dom_wait = '0;
    stat.dom_clear = '0;
    stat.dom_qfull = '0;
    stat.sc_dom_replies = '0;
    quiet_upsets();
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_values();
    begin_test("reset_values");
    check_all("after reset");
    end_test();
  endtask

  task automatic test_unmapped();
    logic [31:0] rdata;
    bit          err;
    int          checked = 0;
    begin_test("unmapped_pslverr");
    for (int addr = 0; addr < 'h1000; addr += 4) begin
      if (exp_val.exists(addr)) continue;
      apb(1'b0, addr, '0, '0, rdata, err);
      if (!err || rdata !== '0) error($sformatf("read 0x%03x err %0d data %08x", addr, err, rdata));
      apb(1'b1, addr, $urandom, 4'hF, rdata, err);
      if (!err) error($sformatf("no PSLVERR on write 0x%03x", addr));
      checked++;
    end

    // Misaligned addresses next to mapped registers
    for (int n = 0; n < 32; n++) begin
      int addr = (($urandom % 'h400) * 4) | (1 + $urandom % 3);
      apb(1'b1, addr, $urandom, 4'hF, rdata, err);
      if (!err) error($sformatf("no PSLVERR on misaligned write 0x%03x", addr));
      apb(1'b0, addr, '0, '0, rdata, err);
      if (!err || rdata !== '0) error($sformatf("misaligned read 0x%03x", addr));
    end
    $display("INFO %s %0d unmapped addresses", BUILD, checked);
    check_all("after unmapped writes");
    end_test();
  endtask

  task automatic test_write_read();
    begin_test("write_read_full_word");
    foreach (exp_val[addr]) begin
      if (addr == A_IRQ_STATUS) continue;
      apb_write(addr, $urandom, 4'hF);
    end
    check_all("after full-word writes");
    end_test();

    begin_test("pstrb_byte_writes");
    for (int pass = 0; pass < 3; pass++) begin
      foreach (exp_val[addr]) begin
        if (addr == A_IRQ_STATUS) continue;
        apb_write(addr, $urandom, 4'($urandom));
      end
    end
    check_all("after byte writes");
    end_test();
  endtask

  // LOSS_BAD of 0 to 2 reads and acts as 3, over APB and in-band, and a
  // write of LOCK_GOOD alone keeps the stored LOSS_BAD
  task automatic test_loss_bad_floor();
    logic [31:0] rdata;
    bit          err;
    int          latency;
    begin_test("loss_bad_floor");
    for (int value = 0; value < 5; value++) begin
      apb_write(A_LINK_CTRL, {16'h0, 8'(value), 8'h2A});
      apb_check(A_LINK_CTRL, $sformatf("after LOSS_BAD %0d", value));
      if (cfg.glb.loss_bad !== ((value < 3) ? 8'd3 : 8'(value)))
        error($sformatf("loss_bad %0d after a write of %0d", cfg.glb.loss_bad, value));
      if (cfg.glb.lock_good !== 8'h2A) error("lock_good changed with LOSS_BAD");
    end
    ib(1'b1, A_LINK_CTRL, 32'h0000_0133, rdata, err, latency);
    model_write(A_LINK_CTRL, 32'h0000_0133, 4'hF);
    apb_check(A_LINK_CTRL, "after an in-band LOSS_BAD of 1");
    if (cfg.glb.loss_bad !== 8'd3) error("in-band LOSS_BAD of 1 not stored as 3");
    apb_write(A_LINK_CTRL, 32'h0000_0508);
    apb_write(A_LINK_CTRL, 32'h0000_0009, 4'h1);
    apb_check(A_LINK_CTRL, "after a LOCK_GOOD byte write");
    if (cfg.glb.loss_bad !== 8'd5) error("byte write of LOCK_GOOD moved LOSS_BAD");
    apb_write(A_LINK_CTRL, 32'h0000_0408);
    check_all("after the LOSS_BAD floor");
    end_test();
  endtask

  task automatic test_cfg_outputs();
    logic [63:0] ports;
    begin_test("cfg_outputs");
    @(negedge clk);
    if (cfg.glb.lock_good !== exp_val[A_LINK_CTRL][7:0]) error("lock_good");
    if (cfg.glb.loss_bad !== exp_val[A_LINK_CTRL][15:8]) error("loss_bad");
    if (cfg.glb.pos_limit !== exp_val[A_FC_CTRL][1:0]) error("pos_limit");
    if (cfg.glb.time_auto_sync !== exp_val[A_TIME_CTRL][1]) error("time_auto_sync");
    if (cfg.glb.time_auto_resync !== exp_val[A_TIME_CTRL][2]) error("time_auto_resync");
    if (cfg.glb.fence_thresh !== exp_val[A_FENCE_THRESH][15:0]) error("fence_thresh");
    if (cfg.glb.ddmtd_offset !== exp_val[A_DDMTD_OFFSET][15:0]) error("ddmtd_offset");
    if (cfg.glb.cal_target !== exp_val[A_CAL_TARGET][23:0]) error("cal_target");
    if (cfg.glb.sc_timeout !== exp_val[A_SC_TIMEOUT][19:0]) error("sc_timeout");
    if (cfg.glb.pool_cells !== exp_val[A_POOL_CELLS][11:0]) error("pool_cells");
    ports = {exp_val[A_CAL_PORTS_HI], exp_val[A_CAL_PORTS_LO]};
    if (cfg.cal_ports !== ports[NUM_PORTS-1:0]) error("cal_ports");
    if (cfg.up_cap_force !== exp_val[A_UP_BASE+P_CTRL][24]) error("up_cap_force");
    if (cfg.up_cap_force_fall !== exp_val[A_UP_BASE+P_CTRL][25]) error("up_cap_force_fall");
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [31:0] ctrl = exp_val[lane_base(p)+P_CTRL];
      if (cfg.port[p].enable !== ctrl[0]) error($sformatf("port %0d enable", p));
      if (cfg.port[p].fence !== ctrl[1]) error($sformatf("port %0d fence", p));
      if (cfg.port[p].dmask !== ctrl[15:8]) error($sformatf("port %0d dmask", p));
      if (cfg.port[p].quota !== ctrl[20:16]) error($sformatf("port %0d quota", p));
      if (cfg.port[p].cap_force !== ctrl[24]) error($sformatf("port %0d cap_force", p));
      if (cfg.port[p].cap_force_fall !== ctrl[25]) error($sformatf("port %0d cap_fall", p));
      if (cfg.port[p].asym !== exp_val[lane_base(p)+P_ASYM][15:0]) begin
        error($sformatf("port %0d asym", p));
      end
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      logic [31:0] ctrl = exp_val[dom_base(d)+D_CTRL];
      logic [31:0] thresh = exp_val[dom_base(d)+D_THRESH];
      if (cfg.dom[d].bcast_accept !== ctrl[0]) error($sformatf("dom %0d bcast", d));
      if (cfg.dom[d].weight !== ctrl[7:4]) error($sformatf("dom %0d weight", d));
      if (cfg.dom[d].min_cells !== ctrl[25:16]) error($sformatf("dom %0d min_cells", d));
      if (cfg.dom[d].throttle_on !== thresh[7:0]) error($sformatf("dom %0d throttle_on", d));
      if (cfg.dom[d].throttle_off !== thresh[15:8]) error($sformatf("dom %0d throttle_off", d));
      if (cfg.dom[d].clear_level !== thresh[23:16]) error($sformatf("dom %0d clear_level", d));
      if (cfg.dom[d].clear_holdoff !== exp_val[dom_base(d)+D_HOLDOFF][15:0]) begin
        error($sformatf("dom %0d holdoff", d));
      end
    end
    end_test();
  endtask

  task automatic test_reset_cfg();
    begin_test("reset_cfg_outputs");
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (cfg.port[p].enable !== 1'b1) error($sformatf("port %0d not enabled", p));
      if (cfg.port[p].dmask !== dmask_t'(1 << (p % NUM_DOMAINS))) begin
        error($sformatf("port %0d domain mask %02x", p, cfg.port[p].dmask));
      end
      if (cfg.port[p].quota !== 5'd4) error($sformatf("port %0d quota", p));
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (cfg.dom[d].bcast_accept !== 1'b1) error($sformatf("dom %0d broadcast", d));
      if (cfg.dom[d].weight !== 4'd1) error($sformatf("dom %0d weight", d));
      if (cfg.dom[d].throttle_on == 8'd0 || cfg.dom[d].clear_level == 8'd0) begin
        error($sformatf("dom %0d thresholds fire at fill 0", d));
      end
    end
    if (cfg.glb.pos_limit !== 2'd1) error("pos_limit");
    if (cfg.glb.lock_good !== 8'd8 || cfg.glb.loss_bad !== 8'd4) error("lock thresholds");
    if (cfg.glb.time_auto_sync !== 1'b1) error("auto sync");
    if (cfg.glb.sc_timeout !== 20'd8000) error("sc timeout");
    if (cfg.glb.cal_target !== 24'd16384) error("cal target");
    end_test();
  endtask

  task automatic test_pulses();
    int previous;
    logic [47:0] fire;
    logic [15:0] command;
    logic [63:0] ports;
    begin_test("command_pulses");

    // Time sync
    previous = sync_pulses;
    apb_write(A_TIME_CTRL, exp_val[A_TIME_CTRL] | 32'h1);
    repeat (2) @(negedge clk);
    if (sync_pulses != previous + 1) error("time_sync pulse");
    apb_write(A_TIME_CTRL, exp_val[A_TIME_CTRL] & ~32'h1);
    repeat (2) @(negedge clk);
    if (sync_pulses != previous + 1) error("time_sync without SYNC");

    // Timed insert, pushed by the command write
    fire = 48'({$urandom, $urandom});
    command = 16'($urandom);
    previous = tq_pulses;
    apb_write(A_TQ_FIRE_LO, fire[31:0]);
    apb_write(A_TQ_FIRE_HI, 32'(fire[47:32]));
    if (tq_pulses != previous) error("tq_push before the command write");
    apb_write(A_TQ_CMD, 32'(command), 4'b0011);
    repeat (2) @(negedge clk);
    if (tq_pulses != previous + 1) error("tq_push count");
    if (tq_seen.fire_frame !== fire || tq_seen.cmd !== command) begin
      error($sformatf("tq entry %h", tq_seen));
    end
    apb_write(A_TQ_CMD, 32'h0, 4'h0);
    repeat (2) @(negedge clk);
    if (tq_pulses != previous + 2) error("tq_push on a write without strobes");

    // Calibration start
    previous = cal_pulses;
    apb_write(A_CAL_PORTS_LO, $urandom);
    apb_write(A_CAL_CTRL, 32'h1);
    repeat (2) @(negedge clk);
    if (cal_pulses != previous + 1) error("cal_start pulse");
    ports = {exp_val[A_CAL_PORTS_HI], exp_val[A_CAL_PORTS_LO]};
    if (cal_ports_seen !== ports[NUM_PORTS-1:0]) begin
      error("cal ports");
    end

    // Equalization update
    previous = eq_pulses;
    apb_write(A_EQ_PORT, NUM_PORTS - 1);
    apb_write(A_EQ_FRAME_LO, $urandom);
    apb_write(A_EQ_FRAME_HI, $urandom);
    apb_write(A_EQ_SETTING, 32'h0012_0105);
    repeat (2) @(negedge clk);
    if (eq_pulses != previous) error("eq_push without PUSH");
    apb_write(A_EQ_SETTING, 32'h80AB_002A, 4'b0111);
    repeat (2) @(negedge clk);
    if (eq_pulses != previous) error("eq_push with PUSH outside the strobes");
    apb_write(A_EQ_SETTING, 32'h8000_0000, 4'b1000);
    repeat (2) @(negedge clk);
    if (eq_pulses != previous + 1) error("eq_push pulse");
    if (eq_seen !== {6'(NUM_PORTS - 1), exp_val[A_EQ_FRAME_HI][15:0],
                     exp_val[A_EQ_FRAME_LO], 6'h2A, 1'b0, 8'hAB}) begin
      error($sformatf("eq update %h", eq_seen));
    end

    // Capture re-select of one port and of the upstream lane
    for (int n = 0; n < 4; n++) begin
      int l = (n == 3) ? NUM_PORTS : $urandom % NUM_PORTS;
      int others = 0;
      int counts_before[NUM_LANES] = reselect_pulses;
      apb_write(lane_base(l) + P_CMD, 32'h1);
      repeat (2) @(negedge clk);
      for (int k = 0; k <= NUM_PORTS; k++) begin
        if (k == l && reselect_pulses[k] != counts_before[k] + 1) error("cap_reselect pulse");
        if (k != l && reselect_pulses[k] != counts_before[k]) others++;
      end
      if (others != 0) error("cap_reselect on another lane");
    end
    end_test();
  endtask

  task automatic test_inband();
    logic [31:0] rdata;
    bit          err;
    int          latency;
    begin_test("inband_access");
    for (int n = 0; n < 200; n++) begin
      int keys [$];
      int addr;
      foreach (exp_val[a]) keys.push_back(a);
      addr = keys[$urandom%keys.size()];
      if (addr == A_IRQ_STATUS || addr == A_TIME_COUNT_HI) continue;
      if ($urandom % 2 == 1) begin
        logic [31:0] data = $urandom;
        ib(1'b1, addr, data, rdata, err, latency);
        model_write(addr, data, 4'hF);
      end else begin
        ib(1'b0, addr, '0, rdata, err, latency);
        if (rdata !== exp_val[addr]) begin
          error($sformatf("in-band read 0x%03x got %08x expected %08x", addr, rdata, exp_val[addr]
                ));
        end
      end
      if (err) error($sformatf("in-band error at 0x%03x", addr));
      if (latency != 3) error($sformatf("in-band latency %0d", latency));
    end
    ib(1'b0, 'hFFC, '0, rdata, err, latency);
    if (!err) error("no in-band error on an unmapped read");
    if (NUM_DOMAINS < 8) begin
      ib(1'b1, dom_base(NUM_DOMAINS) + D_CTRL, '1, rdata, err, latency);
      if (!err) error("no in-band error on an absent domain");
    end
    ib(1'b1, A_LINK_CTRL + 2, '1, rdata, err, latency);
    if (!err) error("no in-band error on a misaligned write");
    check_all("after in-band accesses");
    end_test();
  endtask

  // APB access phase in cycle c, in-band request accepted in cycle c-1
  task automatic same_cycle(input bit apb_write_op, input logic [31:0] apb_data,
                            input bit ib_write_op, input logic [31:0] ib_data,
                            output logic [31:0] apb_rdata, output logic [31:0] ib_rdata,
                            output int ib_latency);
    int n = 0;
    bit apb_done = 1'b0;
    bit ib_done = 1'b0;
    while (!inband.req_ready) @(negedge clk);
    PSEL = 1'b1;
    PENABLE = 1'b0;
    PWRITE = apb_write_op;
    PADDR = 12'(A_TQ_FIRE_LO);
    PWDATA = apb_data;
    PSTRB = apb_write_op ? 4'hF : 4'h0;
    inband.req_valid = 1'b1;
    inband.req.write = ib_write_op;
    inband.req.addr = 12'(A_TQ_FIRE_LO);
    inband.req.wdata = ib_data;
    @(negedge clk);
    PENABLE = 1'b1;
    inband.req_valid = 1'b0;
    ib_latency = 0;
    while (!(apb_done && ib_done) && n < 12) begin
      n++;
      if (PREADY && !apb_done) begin
        apb_rdata = PRDATA;
        apb_done  = 1'b1;
      end
      if (inband.resp_valid) begin
        ib_rdata = inband.resp.rdata;
        ib_latency = n;
        ib_done = 1'b1;
      end
      @(negedge clk);
      if (apb_done) begin
        PSEL = 1'b0;
        PENABLE = 1'b0;
      end
    end
    if (!apb_done || !ib_done) error("same-cycle access did not complete");
  endtask

  task automatic test_same_cycle();
    logic [31:0] apb_rdata;
    logic [31:0] ib_rdata;
    logic [31:0] first;
    int          latency;
    begin_test("apb_and_inband_same_cycle");

    // Both write: the in-band value is left
    same_cycle(1'b1, 32'hA5A5_0001, 1'b1, 32'h5A5A_0002, apb_rdata, ib_rdata, latency);
    exp_val[A_TQ_FIRE_LO] = 32'h5A5A_0002;
    if (latency != 4) error($sformatf("in-band latency %0d behind APB", latency));
    apb_check(A_TQ_FIRE_LO, "after APB and in-band writes");

    // APB writes, in-band reads the new value
    same_cycle(1'b1, 32'h1234_5678, 1'b0, '0, apb_rdata, ib_rdata, latency);
    exp_val[A_TQ_FIRE_LO] = 32'h1234_5678;
    if (ib_rdata !== 32'h1234_5678) error($sformatf("in-band read %08x", ib_rdata));

    // APB reads the old value, in-band writes
    first = exp_val[A_TQ_FIRE_LO];
    same_cycle(1'b0, '0, 1'b1, 32'hCAFE_F00D, apb_rdata, ib_rdata, latency);
    exp_val[A_TQ_FIRE_LO] = 32'hCAFE_F00D;
    if (apb_rdata !== first) error($sformatf("APB read %08x", apb_rdata));
    apb_check(A_TQ_FIRE_LO, "after APB read and in-band write");
    end_test();
  endtask

  task automatic test_counters();
    logic [31:0] rdata;
    bit          err;
    begin_test("saturating_counters");
    random_events(300);
    quiet_events();
    check_all("after random events");

    // Clear every counter, then count again
    foreach (is_count[addr]) if (is_count[addr]) apb_write(addr, $urandom, 4'($urandom));
    check_all("after clearing");
    random_events(50);
    quiet_events();
    check_all("after more events");

    // Saturation of the upstream CRC counter
    @(negedge clk);
    stat.lane_crc_err[NUM_PORTS] = 1'b1;
    repeat (300) @(negedge clk);
    stat.lane_crc_err[NUM_PORTS]  = 1'b0;
    exp_val[A_UP_BASE+P_CRC_ERRS] = 32'h0000_00FF;
    apb_check(A_UP_BASE + P_CRC_ERRS, "saturated");

    // An event in the clearing cycle is counted after the clear. The event
    // is held over the whole transfer, so the clear edge and the edge after
    // the PREADY cycle both count.
    @(negedge clk);
    stat.lane_crc_err[NUM_PORTS] = 1'b1;
    apb(1'b1, A_UP_BASE + P_CRC_ERRS, '0, 4'hF, rdata, err);
    stat.lane_crc_err[NUM_PORTS]  = 1'b0;
    exp_val[A_UP_BASE+P_CRC_ERRS] = 32'd2;
    apb_check(A_UP_BASE + P_CRC_ERRS, "event in the clearing cycle");
    end_test();
  endtask

  task automatic test_irq();
    logic [31:0] status;
    begin_test("irq_w1c_and_mask");
    apb_write(A_IRQ_ENABLE, 32'h0);
    apb_write(A_IRQ_STATUS, 32'h7FFF);
    apb_check(A_IRQ_STATUS, "cleared");
    @(negedge clk);
    if (irq !== 1'b0) error("irq with nothing enabled");

    // Each source alone
    for (int bit_index = 0; bit_index < 13; bit_index++) begin
      int p = $urandom % NUM_PORTS;
      int l = $urandom % NUM_LANES;
      @(negedge clk);
      unique case (bit_index)
        0: stat.time_mismatch = 1'b1;
        1: stat.tq_late = 1'b1;
        2: stat.tq_reject = 1'b1;
        3: stat.phase_moved = 1'b1;
        4: stat.lane_lost[l] = 1'b1;
        5: stat.port_autofence[p] = 1'b1;
        6: stat.eq_cancel[p] = 1'b1;
        7: stat.eq_parity_error[p] = 1'b1;
        8: stat.cal_done = 1'b1;
        9: stat.cal_error[p] = 1'b1;
        10: stat.sc_timeout = 1'b1;
        11: stat.lane_cap_switch[l] = 1'b1;
        default: stat.eq_done[p] = 1'b1;
      endcase
      if (bit_index == 0) model_count(A_TIME_MISMATCHES);
      if (bit_index == 1) model_count(A_TQ_LATES);
      if (bit_index == 2) model_count(A_TQ_REJECTS);
      if (bit_index == 4) model_count(lane_base(l) + P_LOSTS);
      if (bit_index == 10) model_count(A_SC_TIMEOUTS);
      quiet_events();
      exp_val[A_IRQ_STATUS] = 32'(1) << bit_index;
      apb_check(A_IRQ_STATUS, $sformatf("source %0d", bit_index));
      if (irq !== 1'b0) error($sformatf("irq from disabled source %0d", bit_index));

      // Enabled: irq follows, and a W1C of the bit drops it
      apb_write(A_IRQ_ENABLE, 32'(1) << bit_index);
      if (irq !== 1'b1) error($sformatf("no irq from source %0d", bit_index));
      apb_write(A_IRQ_STATUS, ~(32'(1) << bit_index));
      if (irq !== 1'b1) error($sformatf("irq dropped by a write of zero, source %0d", bit_index));
      apb_write(A_IRQ_STATUS, 32'(1) << bit_index);
      @(negedge clk);
      if (irq !== 1'b0) error($sformatf("irq after clear, source %0d", bit_index));
      apb_write(A_IRQ_ENABLE, 32'h0);
    end

    // A new event in the clearing cycle keeps the bit
    apb_write(A_IRQ_ENABLE, 32'h1);
    @(negedge clk);
    stat.time_mismatch = 1'b1;
    model_count(A_TIME_MISMATCHES);
    @(negedge clk);
    stat.time_mismatch = 1'b0;
    exp_val[A_IRQ_STATUS] = 32'h1;
    fork
      apb_write(A_IRQ_STATUS, 32'h1);
      begin
        // Event in the cycle whose closing edge executes the clear
        repeat (3) @(negedge clk);
        stat.time_mismatch = 1'b1;
        @(negedge clk);
        stat.time_mismatch = 1'b0;
      end
    join
    model_count(A_TIME_MISMATCHES);
    exp_val[A_IRQ_STATUS] = 32'h1;
    apb_check(A_IRQ_STATUS, "event while clearing");
    if (irq !== 1'b1) error("irq lost with an event while clearing");
    apb_write(A_IRQ_STATUS, 32'h1);
    apb_write(A_IRQ_ENABLE, 32'h0);
    check_all("after interrupt test");
    end_test();
  endtask

  // ===========================================================================
  // Upsets
  // ===========================================================================

  // Voted registers of the block, from the field table of the register map:
  // 16 global, 4 per port, 1 upstream, 3 per domain
  localparam int NUM_VOTED = 16 + 4 * NUM_PORTS + 1 + 3 * NUM_DOMAINS;

  function automatic bit has_text(input string path, input string text);
    for (int start = 0; start + text.len() <= path.len(); start++) begin
      if (path.substr(start, start + text.len() - 1) == text) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Group bit of UPSET_STATUS from the register path
  function automatic int upset_group(input string path);
    if (has_text(path, ".u_glb.")) return 0;
    if (has_text(path, ".g_dom[")) return 1;
    return 2;
  endfunction

  function automatic int voted_index(input string suffix);
    int found[$];
    nsk_upset_pkg::registry::match(suffix, found);
    return (found.size() == 1) ? found[0] : -1;
  endfunction

  // Flips queued between a rising and a falling edge take effect at that
  // falling edge, and the counters follow two rising edges later
  task automatic upset_settle();
    repeat (4) @(negedge clk);
  endtask

  task automatic clear_upsets();
    apb_write(A_VOTE_REPAIRS, 32'h0);
    apb_write(A_VOTE_FATALS, 32'h0);
    apb_write(A_UPSET_STATUS, 32'h0000_0707);
    apb_write(A_IRQ_STATUS, 32'h7FFF);
  endtask

  task automatic test_single_upsets();
    int total;
    int first_count;
    int groups_seen [3];
    begin_test("tmr_single_upsets");
    total = nsk_upset_pkg::registry::size();
    if (total != NUM_VOTED) error($sformatf("%0d voted registers, expected %0d", total, NUM_VOTED));
    clear_upsets();
    first_count = nsk_upset_pkg::registry::single_injections;
    foreach (groups_seen[g]) groups_seen[g] = 0;

    // One flip of one copy of every voted register in turn
    for (int i = 0; i < total; i++) begin
      int group = upset_group(nsk_upset_pkg::registry::name(i));
      nsk_upset_pkg::copy_e copy = nsk_upset_pkg::copy_e'(i % 3);
      int bit_index = $urandom % nsk_upset_pkg::registry::width(i);
      @(posedge clk);
      #1;
      if (!nsk_upset_pkg::registry::flip(i, copy, bit_index)) error("flip refused");
      upset_settle();
      model_count(A_VOTE_REPAIRS);
      exp_val[A_UPSET_STATUS] = 32'(1) << group;
      groups_seen[group]++;
      apb_check(A_UPSET_STATUS, nsk_upset_pkg::registry::name(i));
      apb_check(A_VOTE_REPAIRS, nsk_upset_pkg::registry::name(i));
      apb_write(A_UPSET_STATUS, 32'h0000_0707);
    end
    if (nsk_upset_pkg::registry::single_injections - first_count != total) error("injection count");
    foreach (groups_seen[g])
      if (groups_seen[g] == 0) error($sformatf("no register in group %0d", g));

    // Interrupt: corrected bit only
    exp_val[A_IRQ_STATUS] = 32'h2000;
    apb_check(A_IRQ_STATUS, "after single upsets");
    apb_write(A_IRQ_ENABLE, 32'h2000);
    if (irq !== 1'b1) error("no irq from a corrected upset");
    apb_write(A_IRQ_STATUS, 32'h2000);
    apb_write(A_IRQ_ENABLE, 32'h0);
    check_all("after single upsets");
    end_test();
  endtask

  task automatic test_double_upsets();
    int thresh_index;
    int fence_index;
    int steer_index;
    dom_cfg_t dom_before;
    port_cfg_t port_before;
    begin_test("tmr_double_upsets");
    clear_upsets();
    thresh_index = voted_index($sformatf("g_dom[%0d].u_dom.u_thresh", NUM_DOMAINS - 1));
    fence_index  = voted_index("u_glb.u_settings.u_fence_thresh");
    steer_index  = voted_index("g_lane[0].u_port.g_down.u_steer");
    if (thresh_index < 0 || fence_index < 0 || steer_index < 0) error("register not found");

    // Different bits in two copies: uncorrectable, and the bitwise vote keeps the value
    dom_before = cfg.dom[NUM_DOMAINS-1];
    @(posedge clk);
    #1;
    void'(nsk_upset_pkg::registry::flip(thresh_index, nsk_upset_pkg::COPY_A, 0));
    void'(nsk_upset_pkg::registry::flip(thresh_index, nsk_upset_pkg::COPY_B, 9));
    upset_settle();
    if (cfg.dom[NUM_DOMAINS-1] !== dom_before) error("domain value changed by a double upset");
    model_count(A_VOTE_FATALS);
    exp_val[A_UPSET_STATUS] = 32'h0000_0200;
    apb_check(A_UPSET_STATUS, "domain double upset");
    apb_check(A_VOTE_FATALS, "domain double upset");
    apb_check(A_VOTE_REPAIRS, "domain double upset");
    exp_val[A_IRQ_STATUS] = 32'h4000;
    apb_check(A_IRQ_STATUS, "uncorrectable interrupt");
    apb_write(A_IRQ_ENABLE, 32'h4000);
    if (irq !== 1'b1) error("no irq from an uncorrectable upset");
    apb_write(A_IRQ_STATUS, 32'h4000);
    apb_write(A_IRQ_ENABLE, 32'h0);

    // All three copies differ in a global register
    @(posedge clk);
    #1;
    void'(nsk_upset_pkg::registry::flip(fence_index, nsk_upset_pkg::COPY_A, 1));
    void'(nsk_upset_pkg::registry::flip(fence_index, nsk_upset_pkg::COPY_B, 2));
    void'(nsk_upset_pkg::registry::flip(fence_index, nsk_upset_pkg::COPY_C, 3));
    upset_settle();
    model_count(A_VOTE_FATALS);
    exp_val[A_UPSET_STATUS] |= 32'h0000_0100;
    apb_check(A_UPSET_STATUS, "global triple upset");
    apb_check(A_VOTE_FATALS, "global triple upset");

    // One bit in two copies outvotes the third: the register takes the
    // flipped value and the event counts as corrected
    port_before = cfg.port[0];
    @(posedge clk);
    #1;
    void'(nsk_upset_pkg::registry::flip(steer_index, nsk_upset_pkg::COPY_B, 9));
    void'(nsk_upset_pkg::registry::flip(steer_index, nsk_upset_pkg::COPY_C, 9));
    upset_settle();
    if (cfg.port[0].enable !== !port_before.enable) error("two-copy flip of ENABLE not taken");
    model_count(A_VOTE_REPAIRS);
    exp_val[A_UPSET_STATUS] |= 32'h0000_0004;
    exp_val[lane_base(0)+P_CTRL] ^= 32'h1;
    apb_check(A_UPSET_STATUS, "port two-copy flip of one bit");
    apb_check(A_VOTE_REPAIRS, "port two-copy flip of one bit");
    apb_check(lane_base(0) + P_CTRL, "port two-copy flip of one bit");
    apb_write(lane_base(0) + P_CTRL, exp_val[lane_base(0)+P_CTRL] ^ 32'h1);

    exp_val[A_IRQ_STATUS] = 32'h6000;
    apb_check(A_IRQ_STATUS, "after double upsets");
    apb_write(A_IRQ_STATUS, 32'h6000);
    check_all("after double upsets");
    end_test();
  endtask

  // Upset pulses from the units, one line at a time and then together
  task automatic test_upset_pulses();
    logic [1:0] irq_bits;
    begin_test("upset_pulse_groups");
    clear_upsets();
    for (int source = 0; source < 12; source++) begin
      int l = $urandom % NUM_LANES;
      int p = $urandom % NUM_PORTS;
      @(negedge clk);
      unique case (source)
        0: stat.lane_upset[l] = 1'b1;
        1: stat.lane_upset_fatal[l] = 1'b1;
        2: stat.sc_fwd_upset[p] = 1'b1;
        3: stat.sc_fwd_upset_fatal[p] = 1'b1;
        4: stat.sc_merge_upset[p] = 1'b1;
        5: stat.sc_merge_upset_fatal[p] = 1'b1;
        6: stat.time_upset = 1'b1;
        7: stat.time_upset_fatal = 1'b1;
        8: stat.cal_upset = 1'b1;
        9: stat.cal_upset_fatal = 1'b1;
        10: stat.dom_upset = 1'b1;
        default: stat.dom_upset_fatal = 1'b1;
      endcase
      // Fatal pulses come with their upset line in the design
      if (source % 2 == 1) begin
        stat.lane_upset |= stat.lane_upset_fatal;
        stat.sc_fwd_upset |= stat.sc_fwd_upset_fatal;
        stat.sc_merge_upset |= stat.sc_merge_upset_fatal;
        stat.time_upset |= stat.time_upset_fatal;
        stat.cal_upset |= stat.cal_upset_fatal;
        stat.dom_upset |= stat.dom_upset_fatal;
      end
      exp_val[A_UPSET_STATUS] = '0;
      irq_bits = model_upsets();
      exp_val[A_IRQ_STATUS] = {17'd0, irq_bits, 13'd0};
      @(negedge clk);
      quiet_upsets();
      upset_settle();
      apb_check(A_UPSET_STATUS, $sformatf("source %0d", source));
      apb_check(A_VOTE_REPAIRS, $sformatf("source %0d", source));
      apb_check(A_VOTE_FATALS, $sformatf("source %0d", source));
      apb_check(A_IRQ_STATUS, $sformatf("source %0d", source));
      apb_write(A_UPSET_STATUS, 32'h0000_0707);
      apb_write(A_IRQ_STATUS, 32'h7FFF);
    end

    // Every corrected line in one cycle counts once
    @(negedge clk);
    stat.lane_upset = '1;
    stat.sc_fwd_upset = '1;
    stat.sc_merge_upset = '1;
    stat.time_upset = 1'b1;
    stat.cal_upset = 1'b1;
    stat.dom_upset = 1'b1;
    exp_val[A_UPSET_STATUS] = '0;
    void'(model_upsets());
    @(negedge clk);
    quiet_upsets();
    upset_settle();
    apb_check(A_UPSET_STATUS, "all lines in one cycle");
    apb_check(A_VOTE_REPAIRS, "all lines in one cycle");
    apb_write(A_UPSET_STATUS, 32'h0000_0707);
    apb_write(A_IRQ_STATUS, 32'h7FFF);
    exp_val[A_IRQ_STATUS] = '0;

    // A pulse held for several cycles counts every cycle, and the counter saturates
    @(negedge clk);
    stat.time_upset = 1'b1;
    repeat (70000) @(negedge clk);
    stat.time_upset = 1'b0;
    upset_settle();
    exp_val[A_VOTE_REPAIRS] = 32'h0000_FFFF;
    apb_check(A_VOTE_REPAIRS, "saturated");
    apb_write(A_VOTE_REPAIRS, 32'h0);
    apb_write(A_UPSET_STATUS, 32'h0000_0707);
    apb_write(A_IRQ_STATUS, 32'h7FFF);
    exp_val[A_UPSET_STATUS] = '0;
    check_all("after upset pulses");
    end_test();
  endtask

  task automatic test_status();
    logic [47:0] count;
    begin_test("status_registers");
    @(negedge clk);
    for (int l = 0; l <= NUM_PORTS; l++) begin
      stat.lane_state[l] = lane_state_e'($urandom % 5);
      stat.lane_cap_fall[l] = 1'($urandom);
      stat.lane_cap_late[l] = 1'($urandom);
      stat.lane_cap_hold[l] = 1'($urandom);
      phases.phase[l] = 16'($urandom);
      phases.valid[l] = 1'($urandom);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      stat.port_fenced[p] = 1'($urandom);
      stat.eq_pending[p] = 1'($urandom);
      eq.applied_depth[p] = 6'($urandom);
      eq.applied_parity[p] = 1'($urandom);
      eq.applied_fine[p] = 8'($urandom);
      stat.cal_rtt[p] = 24'($urandom);
      stat.cal_oneway[p] = 24'($urandom);
      stat.cal_oneway_frac[p] = 4'($urandom);
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      stat.agg_almost_full[d] = 1'($urandom);
      stat.agg_error[d] = 1'($urandom);
      stat.agg_max_fill[d] = 8'($urandom);
      stat.agg_throttled[d] = 6'($urandom);
      stat.dom_throttling[d] = 1'($urandom);
      stat.sc_dom_cells[d] = 12'($urandom);
    end
    stat.time_state = time_state_e'($urandom % 4);
    stat.tq_fill = 7'($urandom % 65);
    stat.cal_busy = 1'b1;
    stat.sc_pool_free = 12'($urandom);
    for (int p = 0; p < NUM_PORTS; p++) begin
      stat.eq_steps[p]      = 9'($urandom);
      stat.eq_end[p]        = $urandom;
      stat.eq_stopped[p]    = 1'($urandom);
      stat.eq_range[p]      = 1'($urandom);
      stat.eq_carry_wait[p] = 1'($urandom);
    end
    count = {16'($urandom), 32'hFFFF_FFFF};
    stat.time_count = count;

    // Expected values from the field tables
    for (int l = 0; l <= NUM_PORTS; l++) begin
      int b = lane_base(l);
      logic [31:0] status = 32'(stat.lane_state[l]) | (32'(stat.lane_cap_fall[l]) << 4) |
          (32'(stat.lane_cap_late[l]) << 5);
      if (l < NUM_PORTS) begin
        status |= (32'(stat.lane_cap_hold[l]) << 6) | (32'(stat.port_fenced[l]) << 8) |
            (32'(stat.eq_pending[l]) << 9);
        exp_val[b+P_EQ] = 32'(eq.applied_depth[l]) | (32'(eq.applied_parity[l]) << 8) |
            (32'(eq.applied_fine[l]) << 16);
        exp_val[b+P_RTT] = 32'(stat.cal_rtt[l]);
        exp_val[b+P_ONEWAY] = 32'(stat.cal_oneway[l]) | (32'(stat.cal_oneway_frac[l]) << 24);
        exp_val[b+P_EQ_END] = stat.eq_end[l];
        exp_val[b+P_EQ_STEPS] = 32'(stat.eq_steps[l]) | (32'(stat.eq_carry_wait[l]) << 16) |
            (32'(stat.eq_stopped[l]) << 17) | (32'(stat.eq_range[l]) << 18);
      end
      exp_val[b+P_STATUS] = status;
      exp_val[b+P_PHASE]  = 32'(phases.phase[l]) | (32'(phases.valid[l]) << 16);
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      int b = dom_base(d);
      exp_val[b+D_STATUS] = 32'(stat.agg_max_fill[d]) | (32'(stat.agg_throttled[d]) << 8) |
          (32'(stat.agg_almost_full[d]) << 16) | (32'(stat.agg_error[d]) << 17) |
          (32'(stat.dom_throttling[d]) << 18);
      exp_val[b+D_REPLIES] = {exp_val[b+D_REPLIES][31:16], 4'd0, stat.sc_dom_cells[d]};
    end
    exp_val[A_TIME_STATUS] = 32'(stat.time_state);
    exp_val[A_TQ_STATUS] = 32'(stat.tq_fill);
    // ERROR and the lowest failed port
    stat.cal_failed = '0;
    stat.cal_failed[NUM_PORTS-1] = 1'b1;
    stat.cal_failed[NUM_PORTS/2] = 1'b1;
    exp_val[A_CAL_STATUS] = 32'h3 | (32'(NUM_PORTS / 2) << 8);
    exp_val[A_SC_STATUS] = 32'(stat.sc_pool_free);
    exp_val[A_TIME_COUNT_LO] = count[31:0];
    exp_val[A_TIME_COUNT_HI] = 32'(count[47:32]);

    // Low word first: the high word is held across a carry
    apb_check(A_TIME_COUNT_LO, "frame count low");
    @(negedge clk);
    stat.time_count = count + 1;
    apb_check(A_TIME_COUNT_HI, "frame count high held from the low read");
    exp_val[A_TIME_COUNT_LO] = 32'(count[31:0] + 1);
    apb_check(A_TIME_COUNT_LO, "frame count low after the carry");
    exp_val[A_TIME_COUNT_HI] = 32'(count[47:32] + 1);
    check_all("with status inputs");
    end_test();

    // Back to quiet inputs for later tests
    clear_inputs();
    exp_val[A_TIME_COUNT_LO] = '0;
    apb_check(A_TIME_COUNT_LO, "after clearing inputs");
    exp_val[A_TIME_COUNT_HI] = '0;
    for (int l = 0; l <= NUM_PORTS; l++) begin
      int b = lane_base(l);
      exp_val[b+P_STATUS] = '0;
      exp_val[b+P_PHASE]  = '0;
      if (l < NUM_PORTS) begin
        exp_val[b+P_EQ] = '0;
        exp_val[b+P_RTT] = '0;
        exp_val[b+P_ONEWAY] = '0;
        exp_val[b+P_EQ_END] = '0;
        exp_val[b+P_EQ_STEPS] = '0;
      end
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      exp_val[dom_base(d)+D_STATUS] = '0;
      exp_val[dom_base(d)+D_REPLIES] &= 32'hFFFF_0000;
    end
    exp_val[A_TIME_STATUS] = '0;
    exp_val[A_TQ_STATUS]   = '0;
    exp_val[A_CAL_STATUS]  = '0;
    exp_val[A_SC_STATUS]   = '0;
  endtask

  // Reset in mid-operation with an APB write waiting, released so that the
  // access phase is present in the first cycle after release
  task automatic test_reset_first_cycle();
    int waits = 0;
    bit ready_in_reset = 1'b0;
    logic [31:0] rdata;
    bit err;
    int latency;
    begin_test("access_in_first_cycle_after_reset");
    @(negedge clk);
    rst_n = 1'b0;
    PSEL = 1'b1;
    PENABLE = 1'b0;
    PWRITE = 1'b1;
    PADDR = 12'(A_TQ_FIRE_LO);
    PWDATA = 32'h0000_1234;
    PSTRB = 4'hF;
    inband.req_valid = 1'b1;
    inband.req.write = 1'b0;
    inband.req.addr = 12'(A_ID);
    inband.req.wdata = '0;
    @(negedge clk);
    PENABLE = 1'b1;
    repeat (4) begin
      @(negedge clk);
      if (PREADY || inband.req_ready) ready_in_reset = 1'b1;
    end
    if (ready_in_reset) error("PREADY or req_ready high in reset");

    // Release in the middle of this cycle: it is the first cycle after reset
    rst_n = 1'b1;
    if (PREADY) error("PREADY in the first cycle after reset");
    if (inband.req_ready) error("req_ready in the first cycle after reset");
    while (!PREADY && waits < 8) begin
      @(negedge clk);
      waits++;
    end
    if (waits != 2) error($sformatf("first transfer after reset: %0d further cycles", waits));
    if (PSLVERR) error("PSLVERR on the first transfer");
    @(negedge clk);
    PSEL = 1'b0;
    PENABLE = 1'b0;

    // The waiting in-band read completes after the APB write
    latency = 0;
    while (!inband.resp_valid && latency < 10) begin
      if (inband.req_valid && inband.req_ready) begin
        @(negedge clk);
        inband.req_valid = 1'b0;
      end else begin
        @(negedge clk);
      end
      latency++;
    end
    inband.req_valid = 1'b0;
    if (!inband.resp_valid || inband.resp.rdata !== 32'h4E53_4B01)
      error("in-band read after reset");

    model_reset();
    exp_val[A_TQ_FIRE_LO] = 32'h0000_1234;
    check_all("after reset in mid-operation");
    ib(1'b0, A_TQ_FIRE_LO, '0, rdata, err, latency);
    if (rdata !== 32'h0000_1234) error("in-band read of the first write");
    end_test();
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  initial begin
    $display("INFO %s build, %0d ports, %0d domains", BUILD, NUM_PORTS, NUM_DOMAINS);
    clear_inputs();
    model_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    test_reset_values();
    test_reset_cfg();
    test_unmapped();
    test_write_read();
    test_loss_bad_floor();
    test_cfg_outputs();
    test_pulses();
    test_inband();
    test_same_cycle();
    test_status();
    test_counters();
    test_irq();
    test_single_upsets();
    test_double_upsets();
    test_upset_pulses();
    test_cfg_outputs();
    test_reset_first_cycle();
    test_reset_cfg();

    $display("SUMMARY %s %0d %0d", BUILD, passed, failed);
    $finish;
  end

endmodule
