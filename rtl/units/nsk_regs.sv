// =============================================================================
// nsk_regs.sv : APB4 and in-band register block
// =============================================================================

module nsk_regs
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
    input  logic                                        clk_core,
    input  logic                                        rst_core_n,
    input  logic                                        PSEL,
    input  logic                                        PENABLE,
    input  logic                                        PWRITE,
    input  logic              [nsk_pkg::REG_ADDR_W-1:0] PADDR,
    input  logic              [                   31:0] PWDATA,
    input  logic              [                    3:0] PSTRB,
    // PPROT is accepted and ignored, every register is open to every access
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              [                    2:0] PPROT,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              [                   31:0] PRDATA,
    output logic                                        PREADY,
    output logic                                        PSLVERR,
    output logic                                        irq,
           nsk_cfg_if.regs                              cfg,
           nsk_stat_if.regs                             stat,
           nsk_phase_if.user                            phase,
           nsk_eq_if.user                               eq,
           nsk_time_if.user                             ftime,
           nsk_inband_if.regs                           inband
);

  localparam int UP_LANE = NUM_PORTS;

  // The block has no REPLY_WORDS parameter, so NUM_DOMAINS tells the builds
  // apart. The pool gets the cells left after one tail cell and 16 reserved
  // cells per domain.
  localparam int          REPLY_CELLS     = (NUM_DOMAINS == SMALL_NUM_DOMAINS) ?
                                            SMALL_REPLY_WORDS / 2 : LARGE_REPLY_WORDS / 2;
  localparam logic [9:0] MIN_CELLS_RESET = 10'd16;
  localparam logic [11:0] POOL_RESET = 12'(REPLY_CELLS - NUM_DOMAINS * 17);

  // ===========================================================================
  // Access arbitration
  // ===========================================================================

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,
    APB_EXEC = 2'd1,
    APB_RESP = 2'd2
  } apb_state_e;

  apb_state_e                  apb_state;
  logic                        apb_take;
  logic                        ib_pending;
  logic                        ib_ready;
  reg_req_t                    ib_req;
  logic                        ib_take;

  logic                        acc_valid;
  logic                        acc_write;
  logic                        acc_from_apb;
  logic                        acc_misaligned;
  logic       [REG_ADDR_W-1:2] acc_addr;
  logic       [          31:0] acc_wdata;
  logic       [          31:0] acc_wmask;

  // An APB access phase wins over a waiting in-band request, so when both
  // reach one register the APB access takes effect first
  assign apb_take = PSEL && PENABLE && apb_state == APB_IDLE;
  assign ib_take = ib_pending && !apb_take;

  // The reset is synchronous, so a request accepted in the cycle in which
  // rst_core_n falls would be dropped at that edge. Gating ready with the
  // reset keeps the forwarder from handing one over.
  assign inband.req_ready = ib_ready && rst_core_n;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      apb_state      <= APB_IDLE;
      ib_pending     <= 1'b0;
      ib_ready       <= 1'b0;
      ib_req         <= '0;
      acc_valid      <= 1'b0;
      acc_write      <= 1'b0;
      acc_from_apb   <= 1'b0;
      acc_misaligned <= 1'b0;
      acc_addr       <= '0;
      acc_wdata      <= '0;
      acc_wmask      <= '0;
    end else begin

      // APB transfer
      unique case (apb_state)
        APB_IDLE: if (apb_take) apb_state <= APB_EXEC;
        APB_EXEC: apb_state <= APB_RESP;
        default:  apb_state <= APB_IDLE;
      endcase

      // In-band request holding register
      if (inband.req_valid && ib_ready) begin
        ib_pending <= 1'b1;
        ib_ready   <= 1'b0;
        ib_req     <= inband.req;
      end else if (ib_take) begin
        ib_pending <= 1'b0;
        ib_ready   <= 1'b1;
      end else begin
        ib_ready <= !ib_pending;
      end

      // Access register
      acc_valid    <= apb_take || ib_take;
      acc_from_apb <= apb_take;
      if (apb_take) begin
        acc_write <= PWRITE;
        acc_addr <= PADDR[REG_ADDR_W-1:2];
        acc_misaligned <= PADDR[1:0] != 2'b00;
        acc_wdata <= PWDATA;
        acc_wmask <= {{8{PSTRB[3]}}, {8{PSTRB[2]}}, {8{PSTRB[1]}}, {8{PSTRB[0]}}};
      end else if (ib_take) begin
        acc_write <= ib_req.write;
        acc_addr <= ib_req.addr[REG_ADDR_W-1:2];
        acc_misaligned <= ib_req.addr[1:0] != 2'b00;
        acc_wdata <= ib_req.wdata;
        acc_wmask <= '1;
      end
    end
  end

  // ===========================================================================
  // Address decode
  // ===========================================================================

  localparam logic [5:0] UP_BLOCK = 6'h03;
  localparam logic [5:0] PORT_FIRST = 6'h08;

  logic glb_sel;
  logic up_sel;
  logic dom_region;

  // A misaligned address selects no block and is treated as unmapped
  assign glb_sel    = !acc_misaligned && acc_addr[11:8] == 4'h0 && acc_addr[7:6] != 2'b11;
  assign up_sel     = !acc_misaligned && acc_addr[11:6] == UP_BLOCK;
  assign dom_region = !acc_misaligned && acc_addr[11:8] == 4'h1;

  // ===========================================================================
  // Global block
  // ===========================================================================

  logic [           31:0] glb_rdata;
  logic                   glb_mapped;
  logic [    NUM_PORTS:0] port_upset;
  logic [    NUM_PORTS:0] port_upset_fatal;
  logic [NUM_DOMAINS-1:0] dom_upset;
  logic [NUM_DOMAINS-1:0] dom_upset_fatal;

  nsk_regs_glb #(
      .NUM_PORTS       (NUM_PORTS),
      .NUM_DOMAINS     (NUM_DOMAINS),
      .RESET_POOL_CELLS(POOL_RESET)
  ) u_glb (
      .clk             (clk_core),
      .rst_n           (rst_core_n),
      .access          (acc_valid && glb_sel),
      .write           (acc_write),
      .index           (acc_addr[7:2]),
      .wdata           (acc_wdata),
      .wmask           (acc_wmask),
      .rdata           (glb_rdata),
      .mapped          (glb_mapped),
      .port_upset      (|port_upset),
      .port_upset_fatal(|port_upset_fatal),
      .dom_upset       (|dom_upset),
      .dom_upset_fatal (|dom_upset_fatal),
      .irq             (irq),
      .glb_cfg         (cfg.glb),
      .time_sync       (cfg.time_sync),
      .tq_push         (cfg.tq_push),
      .tq_entry        (cfg.tq_entry),
      .cal_start       (cfg.cal_start),
      .cal_ports       (cfg.cal_ports),
      .eq_push         (cfg.eq_push),
      .eq_port         (cfg.eq_port),
      .eq_frame        (cfg.eq_frame),
      .eq_depth        (cfg.eq_depth),
      .eq_parity       (cfg.eq_parity),
      .eq_fine         (cfg.eq_fine),
      .stat            (stat)
  );

  // ===========================================================================
  // Lane blocks
  // ===========================================================================

  logic [       31:0] lane_rdata        [NUM_PORTS+1];
  logic [NUM_PORTS:0] lane_mapped;
  logic [NUM_PORTS:0] lane_sel;
  logic               up_cap_force;
  logic               up_cap_force_fall;

  for (genvar p = 0; p <= NUM_PORTS; p++) begin : g_lane

    localparam logic UPLINK = p == UP_LANE;

    // The upstream lane uses only the capture fields of its block
    /* verilator lint_off UNUSEDSIGNAL */
    port_cfg_t lane_cfg;
    /* verilator lint_on UNUSEDSIGNAL */

    if (UPLINK) begin : g_up
      assign lane_sel[p]       = up_sel;
      assign up_cap_force      = lane_cfg.cap_force;
      assign up_cap_force_fall = lane_cfg.cap_force_fall;
    end else begin : g_down
      assign lane_sel[p] = !acc_misaligned && acc_addr[11:6] == PORT_FIRST + 6'(p);
      assign cfg.port[p] = lane_cfg;
    end

    nsk_regs_port #(
        .NUM_DOMAINS(NUM_DOMAINS),
        .UPLINK     (UPLINK),
        .RESET_DMASK(dmask_t'(1 << (p % NUM_DOMAINS)))
    ) u_port (
        .clk           (clk_core),
        .rst_n         (rst_core_n),
        .access        (acc_valid && lane_sel[p]),
        .write         (acc_write),
        .index         (acc_addr[5:2]),
        .wdata         (acc_wdata),
        .wmask         (acc_wmask),
        .rdata         (lane_rdata[p]),
        .mapped        (lane_mapped[p]),
        .port_cfg      (lane_cfg),
        .cap_reselect  (cfg.cap_reselect[p]),
        .upset         (port_upset[p]),
        .upset_fatal   (port_upset_fatal[p]),
        .lane_state    (stat.lane_state[p]),
        .cap_fall      (stat.lane_cap_fall[p]),
        .cap_late      (stat.lane_cap_late[p]),
        .cap_hold      (UPLINK ? 1'b0 : stat.lane_cap_hold[p]),
        .fenced        (UPLINK ? 1'b0 : stat.port_fenced[p%NUM_PORTS]),
        .eq_pending    (UPLINK ? 1'b0 : stat.eq_pending[p%NUM_PORTS]),
        .phase         (phase.phase[p]),
        .phase_valid   (phase.valid[p]),
        .applied_depth (UPLINK ? '0 : eq.applied_depth[p%NUM_PORTS]),
        .applied_parity(UPLINK ? 1'b0 : eq.applied_parity[p%NUM_PORTS]),
        .applied_fine  (UPLINK ? '0 : eq.applied_fine[p%NUM_PORTS]),
        .eq_steps      (UPLINK ? '0 : stat.eq_steps[p%NUM_PORTS]),
        .eq_end        (UPLINK ? '0 : stat.eq_end[p%NUM_PORTS]),
        .eq_stopped    (UPLINK ? 1'b0 : stat.eq_stopped[p%NUM_PORTS]),
        .eq_range      (UPLINK ? 1'b0 : stat.eq_range[p%NUM_PORTS]),
        .eq_carry_wait (UPLINK ? 1'b0 : stat.eq_carry_wait[p%NUM_PORTS]),
        .cal_rtt       (UPLINK ? '0 : stat.cal_rtt[p%NUM_PORTS]),
        .cal_oneway    (UPLINK ? '0 : stat.cal_oneway[p%NUM_PORTS]),
        .cal_oneway_frac(UPLINK ? '0 : stat.cal_oneway_frac[p%NUM_PORTS]),
        .crc_err       (stat.lane_crc_err[p]),
        .hdr_err       (stat.lane_hdr_err[p]),
        .relock        (stat.lane_relock[p]),
        .lost          (stat.lane_lost[p])
    );

  end

  assign cfg.up_cap_force      = up_cap_force;
  assign cfg.up_cap_force_fall = up_cap_force_fall;

  // ===========================================================================
  // Domain blocks
  // ===========================================================================

  logic [           31:0] dom_rdata  [NUM_DOMAINS];
  logic [NUM_DOMAINS-1:0] dom_mapped;
  logic [NUM_DOMAINS-1:0] dom_sel;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom

    assign dom_sel[d] = dom_region && acc_addr[7:5] == DOM_IDX_W'(d);

    nsk_regs_dom #(
        .RESET_MIN_CELLS(MIN_CELLS_RESET)
    ) u_dom (
        .clk        (clk_core),
        .rst_n      (rst_core_n),
        .access     (acc_valid && dom_sel[d]),
        .write      (acc_write),
        .index      (acc_addr[4:2]),
        .wdata      (acc_wdata),
        .wmask      (acc_wmask),
        .rdata      (dom_rdata[d]),
        .mapped     (dom_mapped[d]),
        .dom_cfg    (cfg.dom[d]),
        .upset      (dom_upset[d]),
        .upset_fatal(dom_upset_fatal[d]),
        .almost_full(stat.agg_almost_full[d]),
        .error      (stat.agg_error[d]),
        .max_fill   (stat.agg_max_fill[d]),
        .throttled  (stat.agg_throttled[d]),
        .throttling (stat.dom_throttling[d]),
        .cells      (stat.sc_dom_cells[d]),
        .wait_event (stat.dom_wait[d]),
        .clear_event(stat.dom_clear[d]),
        .drop_event (stat.dom_qfull[d]),
        .reply_event(stat.sc_dom_replies[d])
    );

  end

  // ===========================================================================
  // Read data and response
  // ===========================================================================

  logic [31:0] read_any;
  logic        mapped_any;
  logic [31:0] rdata_q;
  logic        error_q;
  logic        ib_resp_q;

  always_comb begin
    read_any   = glb_sel ? glb_rdata : '0;
    mapped_any = glb_sel && glb_mapped;
    for (int p = 0; p <= NUM_PORTS; p++) begin
      read_any   = read_any | (lane_sel[p] ? lane_rdata[p] : '0);
      mapped_any = mapped_any || (lane_sel[p] && lane_mapped[p]);
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      read_any   = read_any | (dom_sel[d] ? dom_rdata[d] : '0);
      mapped_any = mapped_any || (dom_sel[d] && dom_mapped[d]);
    end
  end

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      rdata_q   <= '0;
      error_q   <= 1'b0;
      ib_resp_q <= 1'b0;
    end else begin
      if (acc_valid) begin
        rdata_q <= acc_write ? '0 : read_any;
        error_q <= !mapped_any || acc_misaligned;
      end
      ib_resp_q <= acc_valid && !acc_from_apb;
    end
  end

  assign PRDATA            = rdata_q;
  assign PREADY            = apb_state == APB_RESP;
  assign PSLVERR           = apb_state == APB_RESP && error_q;
  assign inband.resp_valid = ib_resp_q;
  assign inband.resp.error = error_q;
  assign inband.resp.rdata = rdata_q;

endmodule
