// =============================================================================
// nsk_sc_sim.sv : reply buffer and credit properties run in simulation
// =============================================================================

module nsk_sc_sim;
  import nsk_pkg::*;

  localparam int NUM_PORTS = 4;
  localparam int NUM_DOMAINS = 2;
  localparam int REPLY_WINDOW = 32;
  localparam int CYCLES = 200_000;
  localparam int RESET_GAP = 4000;

  logic                      clk_core = 1'b0;
  logic                      rst_core_n = 1'b0;

  logic                      up_eof = 1'b0;
  logic                      up_crc_ok = 1'b1;
  dn_frame_t                 up_dn = '0;
  logic      [NUM_PORTS-1:0] dn_eof = '0;
  logic      [NUM_PORTS-1:0] dn_crc_ok = '1;
  up_frame_t                 dn_frame                [NUM_PORTS];
  logic      [NUM_PORTS-1:0] dn_lost = '0;
  logic                      up_take = 1'b0;
  logic                      rsv_valid = 1'b0;
  logic                      rsv_domain = 1'b0;
  logic                      rsv_two = 1'b0;
  logic                      complete_valid = 1'b0;
  logic                      complete_domain = 1'b0;
  logic                      complete_release = 1'b0;
  logic                      complete_drop = 1'b0;
  logic                      lookup_hit = 1'b0;
  logic                      lookup_domain = 1'b0;
  logic                      lookup_release = 1'b0;
  logic                      lookup_drop = 1'b0;
  logic      [NUM_PORTS-1:0] reset_start = '0;
  logic      [NUM_PORTS-1:0] far_start = '0;
  logic      [NUM_PORTS-1:0] far_head = '0;
  logic      [NUM_PORTS-1:0] far_ack = '0;
  logic      [NUM_PORTS-1:0] far_dn_send = '0;
  logic      [NUM_PORTS-1:0] far_dn_reset = '0;
  logic      [NUM_PORTS-1:0] far_dn_arrive = '0;

  initial begin
    for (int p = 0; p < NUM_PORTS; p++) dn_frame[p] = '0;
  end

  nsk_sc_formal #(
      .NUM_PORTS   (NUM_PORTS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .REPLY_WINDOW(REPLY_WINDOW),
      .FAR_END     (1'b1)
  ) u_fv (
      .clk_core        (clk_core),
      .rst_core_n      (rst_core_n),
      .up_eof          (up_eof),
      .up_crc_ok       (up_crc_ok),
      .up_dn           (up_dn),
      .dn_eof          (dn_eof),
      .dn_crc_ok       (dn_crc_ok),
      .dn_frame        (dn_frame),
      .dn_lost         (dn_lost),
      .up_take         (up_take),
      .rsv_valid       (rsv_valid),
      .rsv_domain      (rsv_domain),
      .rsv_two         (rsv_two),
      .complete_valid  (complete_valid),
      .complete_domain (complete_domain),
      .complete_release(complete_release),
      .complete_drop   (complete_drop),
      .lookup_hit      (lookup_hit),
      .lookup_domain   (lookup_domain),
      .lookup_release  (lookup_release),
      .lookup_drop     (lookup_drop),
      .reset_start     (reset_start),
      .orphans_held    (1'b0),
      .far_start       (far_start),
      .far_head        (far_head),
      .far_ack         (far_ack),
      .far_dn_send     (far_dn_send),
      .far_dn_reset    (far_dn_reset),
      .far_dn_arrive   (far_dn_arrive),
      .far_kept_sent   ('0),
      .far_kept_grant  ('0),
      .far_kept_id     (1'b0)
  );

  always #5 clk_core = !clk_core;

  // ===========================================================================
  // Random environment within the harness assumptions
  // ===========================================================================

  function automatic logic chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  int cycle = 0;
  int pushes = 0;
  int acks = 0;
  int full_windows = 0;
  int writes = 0;
  int lost_heads = 0;

  // Inputs change on the falling edge, the properties sample on the rising
  // edge
  always @(negedge clk_core) begin
    logic [4:0] owed_complete;
    logic [4:0] owed_lookup;
    cycle++;
    rst_core_n <= cycle > 3;

    // Lanes: a frame ends every second cycle, ports on both phases
    up_eof <= cycle[0];
    up_dn.credit <= u_fv.u_merge.up_sent + CREDIT_W'(chance(90) ? 32 : $urandom_range(32));
    for (int p = 0; p < NUM_PORTS; p++) begin
      dn_eof[p]    <= cycle[0] == p[0];
      dn_crc_ok[p] <= chance(98);
      dn_lost[p]   <= $urandom_range(19_999) == 0;
      reset_start[p] <= cycle == 20 + p || $urandom_range(RESET_GAP - 1) == 0;
      far_start[p] <= chance(40);
      far_head[p] <= chance(70);
      far_ack[p] <= chance(70);
      far_dn_send[p] <= chance(60);
      far_dn_reset[p] <= chance(20);
      far_dn_arrive[p] <= chance(60);
    end
    up_take <= chance(80);

    // Forwarder: reserve, then complete or look up no more than it reserved
    rsv_valid  <= chance(50);
    rsv_domain <= chance(50);
    rsv_two    <= chance(30);
    complete_domain = chance(50);
    lookup_domain = !complete_domain;
    owed_complete = u_fv.owed[complete_domain];
    owed_lookup = u_fv.owed[lookup_domain];
    complete_release = owed_complete >= 5'd2 && chance(30);
    complete_valid <= owed_complete != '0 && chance(20);
    complete_drop  <= chance(10);
    lookup_release = owed_lookup >= 5'd2 && chance(30);
    lookup_hit  <= owed_lookup != '0 && chance(85);
    lookup_drop <= chance(10);
  end

  // ===========================================================================
  // Counts, so that a quiet run does not pass
  // ===========================================================================

  int port_lost[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_count
    initial port_lost[p] = 0;

    always @(posedge clk_core) begin
      if (rst_core_n && u_fv.g_far.g_port[p].head_now && !dn_crc_ok[p]) port_lost[p]++;
    end
  end

  always @(posedge clk_core) begin
    if (rst_core_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        pushes += int'(u_fv.u_merge.push[p]);
        acks += int'(u_fv.u_merge.u_receive.ack_taken[p]);
        full_windows += int'(u_fv.u_merge.push[p]
                             && 32'(u_fv.u_merge.stage_occ[p]) == REPLY_WINDOW - 1);
      end
      writes += int'(u_fv.u_merge.write_now);
    end
  end

  initial begin
    wait (cycle == CYCLES);
    foreach (port_lost[p]) lost_heads += port_lost[p];
    $display(
        "nsk_sc_sim: %0d cycles, %0d replies staged, %0d written, %0d acks, %0d windows filled, %0d heads lost",
        CYCLES, pushes, writes, acks, full_windows, lost_heads);
    if (pushes > 1000 && writes > 1000 && acks > 8 && full_windows > 0 && lost_heads > 0) begin
      $display("PASS nsk_sc_sim: every property held");
    end else begin
      $display("FAIL nsk_sc_sim: the run did not reach every case");
    end
    $finish;
  end

endmodule
