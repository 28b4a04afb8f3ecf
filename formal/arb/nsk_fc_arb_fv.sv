// =============================================================================
// nsk_fc_arb_fv.sv : bounded wait of the product command arbiter
// =============================================================================

module nsk_fc_arb_fv
  import nsk_pkg::*;
#(
    parameter  int NUM_PORTS   = 2,
    parameter  int NUM_DOMAINS = 4,
    localparam int PTR_W       = $clog2(NUM_DOMAINS),
    localparam int WAIT_W      = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input glb_cfg_t                       glb,
    input dom_cfg_t                       dom        [NUM_DOMAINS],
    input logic                           up_up,
    input logic                           up_sof,
    input logic                           up_eof,
    input logic                           up_crc_ok,
    input dn_frame_t                      up_dn,
    input logic       [  NUM_DOMAINS-1:0] head_valid,
    input code_t                          head_code  [NUM_DOMAINS],
    input dmask_t                         throttle_on,
    input logic                           timed_valid,
    input cmd_t                           timed_cmd,
    input logic                           msg_valid,
    input logic       [ DN_PAYLOAD_W-1:0] msg,
    input logic       [FRAME_COUNT_W-1:0] frame_count,
    input dmask_t                         dmask      [  NUM_PORTS],
    input logic                           echo_valid,
    input logic       [   PORT_IDX_W-1:0] echo_port,
    input logic       [    ECHO_ID_W-1:0] echo_id,
    input logic       [    NUM_PORTS-1:0] sc_valid,
    input dn_shared_t                     sc_frame   [  NUM_PORTS],
    input logic       [    NUM_PORTS-1:0] drop_window
);

  // ===========================================================================
  // Interfaces
  // ===========================================================================

  nsk_cfg_if #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) cfg ();
  nsk_lane_rx_if up_rx ();
  nsk_time_if #(.NUM_LANES(NUM_PORTS + 1)) ftime ();
  nsk_domcmd_if #(.NUM_DOMAINS(NUM_DOMAINS)) domcmd ();
  nsk_member_if #(.NUM_PORTS(NUM_PORTS)) member ();
  nsk_echo_if #(.NUM_PORTS(NUM_PORTS)) echo ();
  nsk_scdn_if #(.NUM_PORTS(NUM_PORTS)) scdn ();
  nsk_slot_if #(.NUM_PORTS(NUM_PORTS)) slot ();

  assign cfg.glb = glb;
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_cfg_dom
    assign cfg.dom[d]          = dom[d];
    assign domcmd.head_code[d] = head_code[d];
  end

  assign up_rx.up           = up_up;
  assign up_rx.sof          = up_sof;
  assign up_rx.eof          = up_eof;
  assign up_rx.crc_ok       = up_crc_ok;
  assign up_rx.dn           = up_dn;

  assign domcmd.head_valid  = head_valid;
  assign domcmd.throttle_on = throttle_on;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign member.dmask[p] = dmask[p];
    assign scdn.frame[p]   = sc_frame[p];
  end

  assign echo.req_valid   = echo_valid;
  assign echo.req_port    = echo_port;
  assign echo.req_id      = echo_id;
  assign scdn.valid       = sc_valid;
  assign slot.drop_window = drop_window;

  // Frame phase as nsk_time makes it, with the extra phase-0 cycle after an
  // upstream word 0 in phase 1
  logic phase_q;
  logic hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= 1'b0;
      hold_q  <= 1'b0;
    end else begin
      phase_q <= hold_q ? 1'b0 : !phase_q;
      hold_q  <= up_up && up_sof && phase_q;
    end
  end

  assign ftime.phase       = phase_q;
  assign ftime.sel         = phase_q && rst_n;
  assign ftime.frame_count = frame_count;
  assign ftime.msg_valid   = msg_valid;
  assign ftime.msg         = msg;
  assign ftime.timed_valid = timed_valid;
  assign ftime.timed_cmd   = timed_cmd;

  // ===========================================================================
  // Arbiter as the hub instantiates it
  // ===========================================================================

  nsk_fc_arb #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_arb (
      .clk_core  (clk),
      .rst_core_n(rst_n),
      .cfg       (cfg),
      .up_rx     (up_rx),
      .ftime     (ftime),
      .domcmd    (domcmd),
      .member    (member),
      .echo      (echo),
      .scdn      (scdn),
      .slot      (slot)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic past_valid;

`ifdef FORMAL
  // The proof starts in reset
  logic f_first = 1'b1;

  always_ff @(posedge clk) f_first <= 1'b0;

  always_comb begin
    if (f_first) assume (!rst_n);
  end
`endif

  always_ff @(posedge clk) begin
    if (!rst_n) past_valid <= 1'b0;
    else past_valid <= 1'b1;
  end

  // A domain queue holds throttle off and FIFO clear only
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_env
    always_comb begin
      if (head_valid[d]) assume (head_code[d] != CODE_NONE);
    end
  end

  // ===========================================================================
  // Bounded wait
  // ===========================================================================

  // Only decisions in which upstream leaves position 0 or 1 free and the
  // limit is not zero are counted. In the others no local command can take
  // a position.
  logic              counted;
  logic [ PTR_W-1:0] rr_ptr;
  logic [WAIT_W-1:0] wait_count[NUM_DOMAINS];

  assign counted = u_arb.decide && (glb.pos_limit != '0)
                && (u_arb.up_cmd[0].mask == '0 || u_arb.up_cmd[1].mask == '0);
  assign rr_ptr = u_arb.rr_ptr_q;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_wait
    logic [PTR_W-1:0] distance;

    always_ff @(posedge clk) begin
      if (!rst_n || !head_valid[d] || domcmd.head_taken[d]) begin
        wait_count[d] <= '0;
      end else if (counted) begin
        wait_count[d] <= wait_count[d] + 1'b1;
      end
    end

    // Round-robin places from the pointer on, so every counted decision
    // that passes a waiting head moves the pointer at least one step closer
    assign distance = PTR_W'(d) - rr_ptr;

    always_comb begin
      if (rst_n && past_valid) begin
        assert (wait_count[d] < WAIT_W'(NUM_DOMAINS));
        if (head_valid[d]) assert (WAIT_W'(distance) + wait_count[d] < WAIT_W'(NUM_DOMAINS));

        // The domains are alike, so the longest wait is covered for domain 0
        // only to keep the cover task short
        if (d == 0) cover (wait_count[d] == WAIT_W'(NUM_DOMAINS - 1));
      end
    end
  end

  // ===========================================================================
  // Decision register and timed command
  // ===========================================================================

  // Every head taken and a timed command granted in a decision are in the
  // decision register after it, and the timed command is taken in the sel
  // cycle that follows
  logic  [NUM_DOMAINS-1:0] taken_q;
  code_t                   taken_code_q[NUM_DOMAINS];
  logic                    timed_q;
  cmd_t                    timed_cmd_q;

  always_ff @(posedge clk) begin
    taken_q      <= domcmd.head_taken;
    taken_code_q <= head_code;
    timed_q      <= u_arb.decide && u_arb.timed_grant;
    timed_cmd_q  <= timed_cmd;
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_decided
    always_comb begin
      if (rst_n && past_valid && taken_q[d]) begin
        assert ((u_arb.decision_q[0].code == taken_code_q[d] && u_arb.decision_q[0].mask[d])
             || (u_arb.decision_q[1].code == taken_code_q[d] && u_arb.decision_q[1].mask[d]));
      end
    end
  end

  always_comb begin
    if (rst_n && past_valid) begin
      assert (ftime.timed_taken == (ftime.sel && timed_q));
      if (timed_q) begin
        assert ((u_arb.decision_q[0].code == timed_cmd_q.code
                 && (timed_cmd_q.mask & ~u_arb.decision_q[0].mask) == '0)
             || (u_arb.decision_q[1].code == timed_cmd_q.code
                 && (timed_cmd_q.mask & ~u_arb.decision_q[1].mask) == '0));
      end
      cover (timed_q && u_arb.decision_q[0].code == timed_cmd_q.code && domcmd.head_taken == '0
             && taken_q != '0);
    end
  end

endmodule
