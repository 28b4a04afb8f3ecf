// =============================================================================
// nsk_cal_ports.sv : calibration flags, step bases and echo windows
// =============================================================================

module nsk_cal_ports
  import nsk_pkg::*;
  import nsk_cal_pkg::*;
#(
    parameter int NUM_PORTS = nsk_pkg::LARGE_NUM_PORTS,
    parameter int PORT_W    = $clog2(NUM_PORTS)
) (
    input logic clk_core,
    input logic rst_core_n,

    // Sequencer
    input cal_state_e               state,
    input logic       [ PORT_W-1:0] port,
    input logic       [TIMER_W-1:0] timer,
    input logic                     echo_end,
    input logic                     push_go,
    input logic                     echo_bad,
    input logic                     delay_ok,

    // Software
    input logic                  cal_start,
    input logic [ NUM_PORTS-1:0] cal_ports,
    input logic [ NUM_PORTS-1:0] fail_start,
    input logic                  sw_push,
    input logic [PORT_IDX_W-1:0] sw_port,

    // Lanes
    input logic [NUM_PORTS-1:0] eq_done,
    input logic [NUM_PORTS-1:0] eq_cancel,
    input logic [NUM_PORTS-1:0] eq_step,
    input logic [   FINE_W-1:0] applied_fine[NUM_PORTS],
    input logic [NUM_PORTS-1:0] phase_update,

    // Flags
    output logic [NUM_PORTS-1:0] selected,
    output logic [NUM_PORTS-1:0] wait_done,
    output logic [NUM_PORTS-1:0] settled,
    output logic [   FINE_W-1:0] base_fine  [NUM_PORTS],
    output logic                 echo_lost,
    output logic [NUM_PORTS-1:0] fail,
    output logic [NUM_PORTS-1:0] failed,
    output logic                 upset,
    output logic                 upset_fatal
);

  logic [1:0] settle_count[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_settled
    assign settled[p] = !selected[p] || settle_count[p] == 2'(SETTLE_UPDATES);
  end

  // ===========================================================================
  // Per-port bookkeeping
  // ===========================================================================

  logic                 echo_timeout;
  logic                 echo_timeout_next;
  logic [NUM_PORTS-1:0] selected_next;
  logic [NUM_PORTS-1:0] wait_done_next;
  logic [NUM_PORTS-1:0] fail_next;

  assign echo_timeout_next = echo_end;

  assign echo_lost = echo_timeout;

  // Later steps override earlier ones, as in the order of the sequencer
  always_comb begin
    selected_next  = selected;
    wait_done_next = wait_done;
    fail_next      = '0;

    // Start
    if (state == CAL_IDLE && cal_start) begin
      selected_next = cal_ports & ~fail_start;
      fail_next     = fail_start;
    end

    // Updates in flight
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (push_go && port == PORT_W'(p)) begin
        wait_done_next[p] = 1'b1;
      end else if (eq_done[p] || eq_cancel[p]) begin
        wait_done_next[p] = 1'b0;
      end
      if (selected[p] && wait_done[p] && eq_cancel[p]) begin
        selected_next[p] = 1'b0;
        fail_next[p]     = 1'b1;
      end

      // A software request replaces the calibration's without a cancel
      if (selected[p] && wait_done[p] && sw_push && sw_port == PORT_IDX_W'(p)) begin
        selected_next[p]  = 1'b0;
        fail_next[p]      = 1'b1;
        wait_done_next[p] = 1'b0;
      end
    end

    // The echo window of a port whose arrival does not settle
    if (state == CAL_SETTLE && timer == SETTLE_TIMEOUT) begin
      selected_next = selected & settled;
      fail_next     = selected & ~settled;
    end

    // One echo
    if (state == CAL_ACCUM && (echo_lost || echo_bad)) begin
      selected_next[port] = 1'b0;
      fail_next[port]     = 1'b1;
    end

    // Result out of range
    if (state == CAL_FINISH_PUSH && !delay_ok) begin
      selected_next[port] = 1'b0;
      fail_next[port]     = 1'b1;
    end

    if (state == CAL_DONE) begin
      selected_next = '0;
    end
  end

  // Voted flags
  logic [2:0] flag_mismatch;
  logic [2:0] flag_fatal;

  nsk_tmr_reg #(
      .WIDTH      (NUM_PORTS),
      .RESET_VALUE('0)
  ) u_selected (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .load         (1'b1),
      .d            (selected_next),
      .q            (selected),
      .mismatch     (flag_mismatch[0]),
      .uncorrectable(flag_fatal[0])
  );

  nsk_tmr_reg #(
      .WIDTH      (NUM_PORTS),
      .RESET_VALUE('0)
  ) u_wait_done (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .load         (1'b1),
      .d            (wait_done_next),
      .q            (wait_done),
      .mismatch     (flag_mismatch[1]),
      .uncorrectable(flag_fatal[1])
  );

  nsk_tmr_reg #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_echo_timeout (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .load         (1'b1),
      .d            (echo_timeout_next),
      .q            (echo_timeout),
      .mismatch     (flag_mismatch[2]),
      .uncorrectable(flag_fatal[2])
  );

  assign upset       = |flag_mismatch;
  assign upset_fatal = |flag_fatal;

  // Failures, step bases and settle counts
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      fail <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        settle_count[p] <= '0;
        base_fine[p]    <= '0;
      end
    end else begin
      fail <= fail_next;

      // Steps start at the applied code, or at 240 so that all sixteen
      // stay below 256
      if (state == CAL_IDLE && cal_start) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (applied_fine[p] > FINE_W'(FINE_TOP)) begin
            base_fine[p] <= FINE_W'(FINE_TOP);
          end else begin
            base_fine[p] <= applied_fine[p];
          end
        end
      end

      for (int p = 0; p < NUM_PORTS; p++) begin
        if (eq_step[p]) begin
          settle_count[p] <= '0;
        end else if (phase_update[p] && settle_count[p] != 2'(SETTLE_UPDATES)) begin
          settle_count[p] <= settle_count[p] + 2'(1);
        end
      end
    end
  end

  // Ports failed since the last start
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      failed <= '0;
    end else if (state == CAL_IDLE && cal_start) begin
      failed <= fail_next;
    end else begin
      failed <= failed | fail_next;
    end
  end

endmodule
