// =============================================================================
// nsk_fc_arb_sim.sv : product arbiter wait checks run in simulation
// =============================================================================

module nsk_fc_arb_sim;
  import nsk_pkg::*;

  localparam int NUM_PORTS = 2;
  localparam int NUM_DOMAINS = 4;
  localparam int CYCLES = 40000;

  logic                         clk = 1'b0;
  logic                         rst_n;
  glb_cfg_t                     glb;
  dom_cfg_t                     dom         [NUM_DOMAINS];
  logic                         up_up;
  logic                         up_sof;
  logic                         up_eof;
  logic                         up_crc_ok;
  dn_frame_t                    up_dn;
  logic       [NUM_DOMAINS-1:0] head_valid;
  code_t                        head_code   [NUM_DOMAINS];
  dmask_t                       throttle_on;
  logic                         timed_valid;
  cmd_t                         timed_cmd;
  dmask_t                       dmask       [  NUM_PORTS];
  logic       [  NUM_PORTS-1:0] sc_valid;
  dn_shared_t                   sc_frame    [  NUM_PORTS];

  nsk_fc_arb_fv #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_fv (
      .clk        (clk),
      .rst_n      (rst_n),
      .glb        (glb),
      .dom        (dom),
      .up_up      (up_up),
      .up_sof     (up_sof),
      .up_eof     (up_eof),
      .up_crc_ok  (up_crc_ok),
      .up_dn      (up_dn),
      .head_valid (head_valid),
      .head_code  (head_code),
      .throttle_on(throttle_on),
      .timed_valid(timed_valid),
      .timed_cmd  (timed_cmd),
      .msg_valid  (1'b0),
      .msg        ('0),
      .frame_count('0),
      .dmask      (dmask),
      .echo_valid (1'b0),
      .echo_port  ('0),
      .echo_id    ('0),
      .sc_valid   (sc_valid),
      .sc_frame   (sc_frame),
      .drop_window('0)
  );

  always #5 clk = ~clk;

  // ===========================================================================
  // Counts
  // ===========================================================================

  int max_wait = 0;
  int timed_taken = 0;
  int heads_taken = 0;

  always @(posedge clk) begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (int'(u_fv.wait_count[d]) > max_wait) max_wait = int'(u_fv.wait_count[d]);
    end
    if (rst_n && u_fv.ftime.timed_taken) timed_taken++;
    if (rst_n) heads_taken += $countones(u_fv.domcmd.head_taken);
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic cmd_t random_cmd(input int percent);
    cmd_t cmd;
    cmd = '0;
    if (int'($urandom % 100) < percent) begin
      cmd.code = code_t'(1 + $urandom % 6);
      cmd.mask = dmask_t'($urandom);
    end
    return cmd;
  endfunction

  // Upstream frames end every second cycle, with a one-cycle gap now and
  // then that moves the frame phase
  logic in_frame = 1'b0;

  always @(negedge clk) begin
    up_sof <= 1'b0;
    up_eof <= 1'b0;
    if (rst_n) begin
      if (in_frame) begin
        up_eof   <= 1'b1;
        in_frame <= 1'b0;
      end else if ($urandom % 50 != 0) begin
        up_sof   <= 1'b1;
        in_frame <= 1'b1;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && in_frame) begin
      dn_frame_t frame;
      cmd_t      pos1;
      cmd_t      pos2;
      frame    = '0;
      frame.fc = random_cmd(40);
      pos1     = random_cmd(40);
      pos2     = random_cmd(30);
      if (pos1.code != CODE_NONE || pos2.code != CODE_NONE) begin
        frame.kind    = DN_KIND_CMDS;
        frame.payload = {pos1, pos2, {(DN_PAYLOAD_W - 2 * CMD_W) {1'b0}}};
      end
      up_dn     <= frame;
      up_crc_ok <= ($urandom % 20) != 0;
    end
  end

  // Queue heads stay until taken. The timed head changes only in a phase-0
  // cycle, so the head of a decision is still offered in its sel cycle.
  always @(negedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (!head_valid[d] || u_fv.domcmd.head_taken[d]) begin
          head_valid[d] = ($urandom % 3) == 0;
          head_code[d]  = ($urandom % 2 != 0) ? CODE_THROTTLE_OFF : CODE_FIFO_CLEAR;
        end
      end
      throttle_on = dmask_t'($urandom % 16);
      if (!u_fv.ftime.phase) begin
        timed_valid = ($urandom % 4) == 0;
        timed_cmd   = random_cmd(90);
      end
      if ($urandom % 500 == 0) glb.pos_limit = 2'($urandom);
    end
  end

  initial begin
    rst_n         = 1'b0;
    glb           = '0;
    glb.pos_limit = 2'd1;
    up_up         = 1'b1;
    up_crc_ok     = 1'b0;
    up_dn         = '0;
    head_valid    = '0;
    throttle_on   = '0;
    timed_valid   = 1'b0;
    timed_cmd     = '0;
    sc_valid      = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      dom[d]              = '0;
      dom[d].bcast_accept = d[0];
      head_code[d]        = CODE_NONE;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      dmask[p]    = dmask_t'(1 << p) | 8'b0100;
      sc_frame[p] = '0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    if (max_wait == 0 || timed_taken == 0 || heads_taken == 0) begin
      $display("FAIL nsk_fc_arb_sim: wait %0d, timed %0d, heads %0d", max_wait, timed_taken,
               heads_taken);
    end else begin
      $display(
          "PASS nsk_fc_arb_sim: longest wait %0d counted decisions, %0d heads and %0d timed commands taken",
          max_wait, heads_taken, timed_taken);
    end
    $finish;
  end

endmodule
