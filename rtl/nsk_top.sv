// =============================================================================
// nsk_top.sv : timing and fast-control hub, top level
// =============================================================================

module nsk_top
  import nsk_pkg::*;
#(
`ifdef NSK_SMALL_BUILD
  parameter int NUM_PORTS    = SMALL_NUM_PORTS,
  parameter int NUM_DOMAINS  = SMALL_NUM_DOMAINS,
  parameter int REPLY_WORDS  = SMALL_REPLY_WORDS,
  parameter int REPLY_WINDOW = SMALL_REPLY_WINDOW
`else
  parameter int NUM_PORTS    = LARGE_NUM_PORTS,
  parameter int NUM_DOMAINS  = LARGE_NUM_DOMAINS,
  parameter int REPLY_WORDS  = LARGE_REPLY_WORDS,
  parameter int REPLY_WINDOW = LARGE_REPLY_WINDOW
`endif
) (
  // Clocks and resets
  input  logic                            clk_core,
  input  logic                            rst_core_n,
  input  logic                            clk_helper,
  input  logic                            rst_helper_n,

  // Upstream SerDes
  input  logic                            up_rx_clk,
  input  logic                            up_rx_lock,
  input  logic [WORD_W-1:0]               up_rx_word,
  output logic                            up_rx_bitslip,
  output logic [WORD_W-1:0]               up_tx_word,
  output logic [FINE_W-1:0]               up_tx_fine,

  // Downstream SerDes
  input  logic [NUM_PORTS-1:0]            dn_rx_clk,
  input  logic [NUM_PORTS-1:0]            dn_rx_lock,
  input  logic [NUM_PORTS-1:0][WORD_W-1:0] dn_rx_word,
  output logic [NUM_PORTS-1:0]            dn_rx_bitslip,
  output logic [NUM_PORTS-1:0][WORD_W-1:0] dn_tx_word,
  output logic [NUM_PORTS-1:0][FINE_W-1:0] dn_tx_fine,

  // APB4 slave on clk_core
  input  logic                            PSEL,
  input  logic                            PENABLE,
  input  logic                            PWRITE,
  input  logic [REG_ADDR_W-1:0]           PADDR,
  input  logic [31:0]                     PWDATA,
  input  logic [3:0]                      PSTRB,
  input  logic [2:0]                      PPROT,
  output logic [31:0]                     PRDATA,
  output logic                            PREADY,
  output logic                            PSLVERR,

  output logic                            irq
);

  localparam int NUM_LANES = NUM_PORTS + 1;
  localparam int UP_LANE   = NUM_PORTS;
  localparam int CELL_W    = $clog2(REPLY_WORDS / 2);

  // ===========================================================================
  // Interfaces between units
  // ===========================================================================

  nsk_cfg_if      #(.NUM_PORTS(NUM_PORTS), .NUM_DOMAINS(NUM_DOMAINS)) cfg ();
  nsk_stat_if     #(.NUM_PORTS(NUM_PORTS), .NUM_DOMAINS(NUM_DOMAINS)) stat ();
  nsk_phase_if    #(.NUM_LANES(NUM_LANES))                             phases ();
  nsk_lane_rx_if                                                       up_rx ();
  nsk_lane_tx_if                                                       up_tx ();
  nsk_dn_rx_if    #(.NUM_PORTS(NUM_PORTS))                             dn_rx ();
  nsk_time_if     #(.NUM_LANES(NUM_LANES))                             ftime ();
  nsk_member_if   #(.NUM_PORTS(NUM_PORTS))                             member ();
  nsk_domcmd_if   #(.NUM_DOMAINS(NUM_DOMAINS))                         domcmd ();
  nsk_agg_if      #(.NUM_DOMAINS(NUM_DOMAINS))                         agg ();
  nsk_slot_if     #(.NUM_PORTS(NUM_PORTS))                             slot ();
  nsk_eq_if       #(.NUM_PORTS(NUM_PORTS))                             eq ();
  nsk_echo_if     #(.NUM_PORTS(NUM_PORTS))                             echo ();
  nsk_scdn_if     #(.NUM_PORTS(NUM_PORTS))                             scdn ();
  nsk_credit_if   #(.NUM_PORTS(NUM_PORTS))                             credit ();
  nsk_upreply_if                                                       upreply ();
  nsk_inband_if                                                        inband ();
  nsk_sc_alloc_if #(.NUM_PORTS(NUM_PORTS))                             alloc ();

  // ===========================================================================
  // Reset tree
  // ===========================================================================

  // Every unit takes its reset from its own leaf register, RESET_DELAY core
  // cycles after the pin, so that no reset net is driven from the pin.
  localparam int RESET_DELAY   = 3;
  localparam int BRANCH_LEAVES = 8;

  // Leaf of each unit
  localparam int LEAF_RX       = 0;
  localparam int LEAF_TX       = NUM_PORTS;
  localparam int LEAF_UP_RX    = 2 * NUM_PORTS;
  localparam int LEAF_UP_TX    = LEAF_UP_RX + 1;
  localparam int LEAF_DDMTD    = LEAF_UP_RX + 2;
  localparam int LEAF_CAL      = LEAF_UP_RX + 3;
  localparam int LEAF_TIME     = LEAF_UP_RX + 4;
  localparam int LEAF_FC_ARB   = LEAF_UP_RX + 5;
  localparam int LEAF_DOM      = LEAF_UP_RX + 6;
  localparam int LEAF_AGG      = LEAF_UP_RX + 7;
  localparam int LEAF_SC_FWD   = LEAF_UP_RX + 8;
  localparam int LEAF_SC_MERGE = LEAF_UP_RX + 9;
  localparam int LEAF_REGS     = LEAF_UP_RX + 10;
  localparam int NUM_LEAVES    = LEAF_UP_RX + 11;
  localparam int NUM_BRANCHES  = (NUM_LEAVES + BRANCH_LEAVES - 1) / BRANCH_LEAVES;

  // Output enables, one per transmit lane and one for the APB port
  localparam int APB_ENABLE    = NUM_LANES;
  localparam int NUM_ENABLES   = NUM_LANES + 1;

  logic                    rst_root_n;
  logic [NUM_BRANCHES-1:0] rst_branch_n;
  logic [NUM_BRANCHES-1:0] rst_branch_d;
  logic [  NUM_LEAVES-1:0] rst_leaf_n;
  logic [  NUM_LEAVES-1:0] rst_leaf_d;
  logic [ NUM_ENABLES-1:0] out_enable;
  logic [ NUM_ENABLES-1:0] out_enable_d;

  nsk_reset_reg #(
    .WIDTH(1)
  ) u_rst_root (
    .clk(clk_core),
    .d  (rst_core_n),
    .q  (rst_root_n)
  );

  assign rst_branch_d = {NUM_BRANCHES{rst_root_n}};

  nsk_reset_reg #(
    .WIDTH(NUM_BRANCHES)
  ) u_rst_branch (
    .clk(clk_core),
    .d  (rst_branch_d),
    .q  (rst_branch_n)
  );

  for (genvar leaf = 0; leaf < NUM_LEAVES; leaf++) begin : g_leaf
    assign rst_leaf_d[leaf] = rst_branch_n[leaf / BRANCH_LEAVES];
  end

  nsk_reset_reg #(
    .WIDTH(NUM_LEAVES)
  ) u_rst_leaf (
    .clk(clk_core),
    .d  (rst_leaf_d),
    .q  (rst_leaf_n)
  );

  // The units see the pin RESET_DELAY cycles late, so the outputs are held
  // quiet from the first low edge of the pin until the leaves rise, a cycle
  // in which the units still hold their reset values. No transfer is taken
  // and no word leaves while a unit runs towards its reset or is in it.
  for (genvar enable = 0; enable < NUM_ENABLES; enable++) begin : g_enable
    assign out_enable_d[enable] = rst_core_n && rst_root_n && rst_branch_n[enable % NUM_BRANCHES];
  end

  nsk_reset_reg #(
    .WIDTH(NUM_ENABLES)
  ) u_out_enable (
    .clk(clk_core),
    .d  (out_enable_d),
    .q  (out_enable)
  );

  // Helper domain, the same depth in helper cycles
  logic [RESET_DELAY-1:0] rst_helper_q;

  nsk_reset_reg #(
    .WIDTH(1)
  ) u_helper_root (
    .clk(clk_helper),
    .d  (rst_helper_n),
    .q  (rst_helper_q[0])
  );

  for (genvar level = 1; level < RESET_DELAY; level++) begin : g_helper
    nsk_reset_reg #(
      .WIDTH(1)
    ) u_helper_level (
      .clk(clk_helper),
      .d  (rst_helper_q[level-1]),
      .q  (rst_helper_q[level])
    );
  end

  // ===========================================================================
  // Frame grid copies, one per transmit lane
  // ===========================================================================

  nsk_time_if #(.NUM_LANES(1)) lane_time[NUM_LANES] ();

  // Frame grid from each lane's own phase copy
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_time
    assign lane_time[lane].phase       = ftime.lane_phase[lane];
    assign lane_time[lane].lane_phase  = ftime.lane_phase[lane];
    assign lane_time[lane].sel         = ftime.sel;
    assign lane_time[lane].frame_count = ftime.frame_count;
    assign lane_time[lane].reload      = ftime.reload;
    assign lane_time[lane].msg_valid   = ftime.msg_valid;
    assign lane_time[lane].msg         = ftime.msg;
    assign lane_time[lane].timed_valid = ftime.timed_valid;
    assign lane_time[lane].timed_cmd   = ftime.timed_cmd;
    assign lane_time[lane].timed_taken = ftime.timed_taken;
    assign lane_time[lane].timed_late  = ftime.timed_late;
  end

  // ===========================================================================
  // Upstream lane
  // ===========================================================================

  logic [WORD_W-1:0] up_tx_word_lane;
  logic [FINE_W-1:0] up_tx_fine_lane;

  // The upstream lane takes no step, and its transmit lane holds take low
  nsk_step_if up_step ();

  nsk_rx_lane #(
    .LANE     (UP_LANE),
    .NUM_PORTS(NUM_PORTS),
    .UPLINK   (1'b1)
  ) u_up_rx (
    .clk_core  (clk_core),
    .rst_core_n(rst_leaf_n[LEAF_UP_RX]),
    .rx_clk    (up_rx_clk),
    .rx_lock   (up_rx_lock),
    .rx_word   (up_rx_word),
    .rx_bitslip(up_rx_bitslip),
    .cfg       (cfg),
    .phase     (phases),
    .step      (up_step),
    .rx        (up_rx)
  );

  nsk_tx_lane #(
    .LANE     (UP_LANE),
    .NUM_PORTS(NUM_PORTS),
    .UPLINK   (1'b1)
  ) u_up_tx (
    .clk_core  (clk_core),
    .rst_core_n(rst_leaf_n[LEAF_UP_TX]),
    .tx_word   (up_tx_word_lane),
    .tx_fine   (up_tx_fine_lane),
    .ftime     (lane_time[UP_LANE]),
    .tx        (up_tx),
    .step      (up_step)
  );

  assign up_rx.tx_fine = '0;
  assign up_tx_word    = out_enable[UP_LANE] ? up_tx_word_lane : '0;
  assign up_tx_fine    = out_enable[UP_LANE] ? up_tx_fine_lane : '0;

  assign stat.lane_state[UP_LANE]      = up_rx.state;
  assign stat.lane_cap_fall[UP_LANE]   = up_rx.cap_fall;
  assign stat.lane_cap_late[UP_LANE]   = up_rx.cap_late;
  assign stat.lane_cap_hold[UP_LANE]   = up_rx.cap_hold;
  assign stat.lane_crc_err[UP_LANE]    = up_rx.crc_err;
  assign stat.lane_hdr_err[UP_LANE]    = up_rx.hdr_err;
  assign stat.lane_relock[UP_LANE]     = up_rx.relock;
  assign stat.lane_lost[UP_LANE]       = up_rx.lost;
  assign stat.lane_cap_switch[UP_LANE] = up_rx.cap_switch;
  assign stat.lane_upset[UP_LANE]       = up_rx.upset || up_tx.upset;
  assign stat.lane_upset_fatal[UP_LANE] = up_rx.upset_fatal || up_tx.upset_fatal;

  // ===========================================================================
  // Downstream lanes
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port

    nsk_lane_rx_if rx ();
    nsk_lane_tx_if tx ();
    nsk_step_if    step ();

    logic [WORD_W-1:0] tx_word_lane;
    logic [FINE_W-1:0] tx_fine_lane;

    nsk_rx_lane #(
      .LANE     (p),
      .NUM_PORTS(NUM_PORTS),
      .UPLINK   (1'b0)
    ) u_rx (
      .clk_core  (clk_core),
      .rst_core_n(rst_leaf_n[LEAF_RX + p]),
      .rx_clk    (dn_rx_clk[p]),
      .rx_lock   (dn_rx_lock[p]),
      .rx_word   (dn_rx_word[p]),
      .rx_bitslip(dn_rx_bitslip[p]),
      .cfg       (cfg),
      .phase     (phases),
      .step      (step),
      .rx        (rx)
    );

    nsk_tx_lane #(
      .LANE     (p),
      .NUM_PORTS(NUM_PORTS),
      .UPLINK   (1'b0)
    ) u_tx (
      .clk_core  (clk_core),
      .rst_core_n(rst_leaf_n[LEAF_TX + p]),
      .tx_word   (tx_word_lane),
      .tx_fine   (tx_fine_lane),
      .ftime     (lane_time[p]),
      .tx        (tx),
      .step      (step)
    );

    assign dn_tx_word[p] = out_enable[p] ? tx_word_lane : '0;
    assign dn_tx_fine[p] = out_enable[p] ? tx_fine_lane : '0;

    // Received frames
    assign rx.tx_fine          = tx.applied_fine;
    assign dn_rx.up[p]         = rx.up;
    assign dn_rx.sof[p]        = rx.sof;
    assign dn_rx.eof[p]        = rx.eof;
    assign dn_rx.crc_ok[p]     = rx.crc_ok;
    assign dn_rx.frame[p]      = rx.up_fields;
    assign dn_rx.cap_offset[p] = rx.cap_offset;
    assign dn_rx.crc_err[p]    = rx.crc_err;
    assign dn_rx.hdr_err[p]    = rx.hdr_err;
    assign dn_rx.relock[p]     = rx.relock;
    assign dn_rx.lost[p]       = rx.lost;

    assign stat.lane_state[p]      = rx.state;
    assign stat.lane_cap_fall[p]   = rx.cap_fall;
    assign stat.lane_cap_late[p]   = rx.cap_late;
    assign stat.lane_cap_hold[p]   = rx.cap_hold;
    assign stat.lane_crc_err[p]    = rx.crc_err;
    assign stat.lane_hdr_err[p]    = rx.hdr_err;
    assign stat.lane_relock[p]     = rx.relock;
    assign stat.lane_lost[p]       = rx.lost;
    assign stat.lane_cap_switch[p] = rx.cap_switch;
    assign stat.lane_upset[p]       = rx.upset || tx.upset;
    assign stat.lane_upset_fatal[p] = rx.upset_fatal || tx.upset_fatal;

    // Frame contents
    assign tx.valid       = slot.valid;
    assign tx.frame_count = slot.frame_count;
    assign tx.fc          = slot.fc[p];
    assign tx.shared      = slot.shared[p];
    assign tx.credit      = credit.count[p];
    assign tx.dmask       = member.dmask[p];
    assign tx.throttled   = '0;
    assign tx.fill        = '0;
    assign tx.fill_dom    = '0;
    assign tx.up_shared   = '0;
    assign tx.almost_full = '0;
    assign tx.error       = '0;

    // Scheduled updates
    assign tx.eq_push   = eq.push && (eq.push_port == PORT_IDX_W'(p));
    assign tx.eq_frame  = eq.frame[LANE_COUNT_W-1:0];
    assign tx.eq_depth  = eq.depth;
    assign tx.eq_parity = eq.parity;
    assign tx.eq_fine   = eq.fine;
    assign tx.eq_size   = cfg.glb.eq_size;
    assign tx.eq_spacing = cfg.glb.eq_spacing;

    // Lane status
    assign slot.drop_window[p]   = tx.drop_window;
    assign echo.launch[p]        = tx.launch;
    assign echo.launch_fine[p]   = tx.launch_fine;
    assign eq.applied_depth[p]   = tx.applied_depth;
    assign eq.applied_parity[p]  = tx.applied_parity;
    assign eq.applied_fine[p]    = tx.applied_fine;
    assign eq.done[p]            = tx.eq_done;
    assign eq.cancel[p]          = tx.eq_cancel;
    assign eq.step[p]            = step.take;
    assign stat.eq_done[p]         = tx.eq_done;
    assign stat.eq_cancel[p]       = tx.eq_cancel;
    assign stat.eq_pending[p]      = tx.eq_pending;
    assign stat.eq_parity_error[p] = tx.parity_error;
    assign stat.eq_steps[p]        = tx.eq_steps;
    assign stat.eq_end[p]          = tx.eq_end;
    assign stat.eq_stopped[p]      = tx.eq_stopped;
    assign stat.eq_range[p]        = tx.eq_range;
    assign stat.eq_carry_wait[p]   = tx.eq_carry_wait;

  end

  // ===========================================================================
  // Phase measurement and calibration
  // ===========================================================================

  nsk_ddmtd #(
    .NUM_LANES(NUM_LANES)
  ) u_ddmtd (
    .clk_core    (clk_core),
    .rst_core_n  (rst_leaf_n[LEAF_DDMTD]),
    .clk_helper  (clk_helper),
    .rst_helper_n(rst_helper_q[RESET_DELAY-1]),
    .rx_clk      ({up_rx_clk, dn_rx_clk}),
    .cfg         (cfg),
    .phase       (phases)
  );

  nsk_cal #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
  ) u_cal (
    .clk_core  (clk_core),
    .rst_core_n(rst_leaf_n[LEAF_CAL]),
    .cfg       (cfg),
    .phase     (phases),
    .dn_rx     (dn_rx),
    .ftime     (ftime),
    .member    (member),
    .echo      (echo),
    .eq        (eq),
    .stat      (stat)
  );

  // ===========================================================================
  // Time, commands and status
  // ===========================================================================

  nsk_time #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
  ) u_time (
    .clk_core  (clk_core),
    .rst_core_n(rst_leaf_n[LEAF_TIME]),
    .cfg       (cfg),
    .up_rx     (up_rx),
    .ftime     (ftime),
    .stat      (stat)
  );

  nsk_fc_arb #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
  ) u_fc_arb (
    .clk_core  (clk_core),
    .rst_core_n(rst_leaf_n[LEAF_FC_ARB]),
    .cfg       (cfg),
    .up_rx     (up_rx),
    .ftime     (ftime),
    .domcmd    (domcmd),
    .member    (member),
    .echo      (echo),
    .scdn      (scdn),
    .slot      (slot)
  );

  nsk_dom #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
  ) u_dom (
    .clk_core  (clk_core),
    .rst_core_n(rst_leaf_n[LEAF_DOM]),
    .cfg       (cfg),
    .up_rx     (up_rx),
    .dn_rx     (dn_rx),
    .ftime     (ftime),
    .agg       (agg),
    .member    (member),
    .domcmd    (domcmd),
    .stat      (stat)
  );

  nsk_agg #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
  ) u_agg (
    .clk_core  (clk_core),
    .rst_core_n(rst_leaf_n[LEAF_AGG]),
    .cfg       (cfg),
    .up_rx     (up_rx),
    .dn_rx     (dn_rx),
    .ftime     (ftime),
    .member    (member),
    .agg       (agg),
    .upreply   (upreply),
    .up_tx     (up_tx),
    .stat      (stat)
  );

  // ===========================================================================
  // Slow control
  // ===========================================================================

  nsk_sc_fwd #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS),
    .CELL_W     (CELL_W)
  ) u_sc_fwd (
    .clk_core  (clk_core),
    .rst_core_n(rst_leaf_n[LEAF_SC_FWD]),
    .cfg       (cfg),
    .up_rx     (up_rx),
    .dn_rx     (dn_rx),
    .ftime     (ftime),
    .member    (member),
    .scdn      (scdn),
    .alloc     (alloc),
    .inband    (inband),
    .stat      (stat)
  );

  nsk_sc_merge #(
    .NUM_PORTS   (NUM_PORTS),
    .NUM_DOMAINS (NUM_DOMAINS),
    .REPLY_WORDS (REPLY_WORDS),
    .REPLY_WINDOW(REPLY_WINDOW),
    .CELL_W      (CELL_W)
  ) u_sc_merge (
    .clk_core  (clk_core),
    .rst_core_n(rst_leaf_n[LEAF_SC_MERGE]),
    .cfg       (cfg),
    .up_rx     (up_rx),
    .dn_rx     (dn_rx),
    .alloc     (alloc),
    .scdn      (scdn),
    .upreply   (upreply),
    .credit    (credit),
    .stat      (stat)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic regs_ready;
  logic regs_error;
  logic regs_irq;

  nsk_regs #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_DOMAINS(NUM_DOMAINS)
  ) u_regs (
    .clk_core  (clk_core),
    .rst_core_n(rst_leaf_n[LEAF_REGS]),
    .PSEL      (PSEL),
    .PENABLE   (PENABLE),
    .PWRITE    (PWRITE),
    .PADDR     (PADDR),
    .PWDATA    (PWDATA),
    .PSTRB     (PSTRB),
    .PPROT     (PPROT),
    .PRDATA    (PRDATA),
    .PREADY    (regs_ready),
    .PSLVERR   (regs_error),
    .irq       (regs_irq),
    .cfg       (cfg),
    .stat      (stat),
    .phase     (phases),
    .eq        (eq),
    .ftime     (ftime),
    .inband    (inband)
  );


  assign PREADY  = regs_ready && out_enable[APB_ENABLE];
  assign PSLVERR = regs_error && out_enable[APB_ENABLE];
  assign irq     = regs_irq && out_enable[APB_ENABLE];

endmodule
