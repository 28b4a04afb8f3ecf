// =============================================================================
// nsk_cal.sv : round-trip calibration and equalization settings
// =============================================================================

// NUM_DOMAINS is part of the common unit parameter set and has no use here
/* verilator lint_off UNUSEDPARAM */
module nsk_cal
  import nsk_pkg::*;
  import nsk_cal_pkg::*;
#(
    parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
    input logic              clk_core,
    input logic              rst_core_n,
          nsk_cfg_if.unit    cfg,
          nsk_phase_if.user  phase,
          nsk_dn_rx_if.user  dn_rx,
          nsk_time_if.user   ftime,
          nsk_member_if.user member,
          nsk_echo_if.cal    echo,
          nsk_eq_if.cal      eq,
          nsk_stat_if.cal    stat
);
  /* verilator lint_on UNUSEDPARAM */

  localparam int PORT_W = $clog2(NUM_PORTS);

  // ===========================================================================
  // Step timer
  // ===========================================================================

  cal_state_e               state;
  logic       [TIMER_W-1:0] timer;
  logic       [TIMER_W-1:0] timer_next;
  logic                     state_change;

  always_comb begin
    timer_next = timer;
    if (state_change) begin
      timer_next = '0;
    end else if (timer != '1) begin
      timer_next = timer + TIMER_W'(1);
    end
  end

  // ===========================================================================
  // Per-port state
  // ===========================================================================

  logic [NUM_PORTS-1:0] selected;
  logic [NUM_PORTS-1:0] wait_done;
  logic [   FINE_W-1:0] base_fine [NUM_PORTS];
  logic [NUM_PORTS-1:0] fail;
  logic [NUM_PORTS-1:0] settled;

  logic [   PORT_W-1:0] port;
  logic [STEP_LOG2-1:0] step;
  logic                 last_port;

  assign last_port = port == PORT_W'(NUM_PORTS - 1);

  // ===========================================================================
  // Echo timing and settings
  // ===========================================================================

  logic                      reply_hit;
  logic signed [  ACC_W-1:0] round_trip;
  logic        [DELAY_W-1:0] delay;
  logic                      delay_ok;
  logic        [  RTT_W-1:0] rtt        [NUM_PORTS];
  logic        [  RTT_W-1:0] oneway     [NUM_PORTS];
  logic        [ FRAC_W-1:0] oneway_frac[NUM_PORTS];
  logic                      echo_lost;
  logic                      echo_bad;

  nsk_cal_echo #(
      .NUM_PORTS(NUM_PORTS)
  ) u_echo (
      .clk_core      (clk_core),
      .rst_core_n    (rst_core_n),
      .phase         (phase),
      .dn_rx         (dn_rx),
      .state         (state),
      .port          (port),
      .req_id        (echo.req_id),
      .launch        (echo.launch),
      .launch_fine_in(echo.launch_fine),
      .reply_hit     (reply_hit),
      .round_trip    (round_trip)
  );

  nsk_cal_settings #(
      .NUM_PORTS(NUM_PORTS)
  ) u_settings (
      .clk_core     (clk_core),
      .rst_core_n   (rst_core_n),
      .cfg          (cfg),
      .state        (state),
      .port         (port),
      .port_selected(selected[port]),
      .echo_lost    (echo_lost),
      .echo_bad     (echo_bad),
      .round_trip   (round_trip),
      .delay        (delay),
      .delay_ok     (delay_ok),
      .rtt          (rtt),
      .oneway       (oneway),
      .oneway_frac  (oneway_frac)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================

  cal_state_e                 state_next;
  logic                       push_want;
  logic                       push_go;
  logic       [  DELAY_W-1:0] push_delay;
  logic       [NUM_PORTS-1:0] fail_start;
  logic                       echo_discard;

  assign push_go = push_want && !cfg.eq_push;

  // An echo of a port that steps before its reply is captured is measured
  // again after the port's echo window
  assign echo_discard = (state == CAL_REQUEST || state == CAL_LAUNCH || state == CAL_REPLY) &&
                        selected[port] && eq.step[port];
  assign state_change = state != state_next || (state == CAL_REQUEST && !selected[port]);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_start
    assign fail_start[p] = cfg.cal_ports[p] && !(dn_rx.up[p] && member.active[p]);
  end

  // A step moves only the fine code, by one, through a scheduled update.
  // Depth and parity stay as applied, so the far end never realigns and no
  // frame is dropped before the final settings.
  always_comb begin
    state_next = state;
    push_want = 1'b0;
    push_delay = {eq.applied_depth[port], eq.applied_parity[port], base_fine[port] + FINE_W'(step)};

    unique case (state)
      CAL_IDLE: begin
        if (cfg.cal_start) begin
          state_next = CAL_PUSH;
        end
      end
      CAL_PUSH: begin
        push_want = selected[port];
        if ((push_go || !selected[port]) && last_port) begin
          state_next = CAL_APPLY;
        end
      end
      CAL_APPLY: begin
        if (wait_done == '0) begin
          state_next = CAL_SETTLE;
        end
      end
      CAL_SETTLE: begin
        if (settled == '1 || timer == SETTLE_TIMEOUT) begin
          state_next = CAL_REQUEST;
        end
      end
      CAL_REQUEST: begin
        if (echo_discard) begin
          state_next = CAL_SETTLE;
        end else if (!selected[port]) begin
          if (last_port) begin
            state_next = step == STEP_LOG2'(STEPS - 1) ? CAL_FINISH_CALC : CAL_PUSH;
          end
        end else if (timer == ECHO_TIMEOUT) begin
          state_next = CAL_ACCUM;
        end else if (echo.req_taken && echo.req_valid) begin
          state_next = CAL_LAUNCH;
        end
      end
      CAL_LAUNCH: begin
        if (echo_discard) begin
          state_next = CAL_SETTLE;
        end else if (timer == ECHO_TIMEOUT) begin
          state_next = CAL_ACCUM;
        end else if (echo.launch[port]) begin
          state_next = CAL_REPLY;
        end
      end
      CAL_REPLY: begin
        if (echo_discard) begin
          state_next = CAL_SETTLE;
        end else if (timer == ECHO_TIMEOUT) begin
          state_next = CAL_ACCUM;
        end else if (reply_hit) begin
          state_next = CAL_CONVERT;
        end
      end
      CAL_CONVERT: begin
        state_next = CAL_ACCUM;
      end
      CAL_ACCUM: begin
        if (last_port) begin
          state_next = step == STEP_LOG2'(STEPS - 1) ? CAL_FINISH_CALC : CAL_PUSH;
        end else begin
          state_next = CAL_REQUEST;
        end
      end
      CAL_FINISH_CALC: begin
        if (!selected[port] && last_port) begin
          state_next = CAL_FINAL_APPLY;
        end else if (selected[port]) begin
          state_next = CAL_FINISH_PUSH;
        end
      end
      CAL_FINISH_PUSH: begin
        push_want  = delay_ok;
        push_delay = delay;
        if (push_go || !delay_ok) begin
          state_next = last_port ? CAL_FINAL_APPLY : CAL_FINISH_CALC;
        end
      end
      CAL_FINAL_APPLY: begin
        if (wait_done == '0) begin
          state_next = CAL_DONE;
        end
      end
      CAL_DONE: begin
        state_next = CAL_IDLE;
      end
      default: begin
        state_next = CAL_IDLE;
      end
    endcase
  end

  // Port pointer and step
  logic [   PORT_W-1:0] port_next;
  logic [STEP_LOG2-1:0] step_next;

  always_comb begin
    port_next = port;
    step_next = step;

    unique case (state)
      CAL_IDLE: begin
        port_next = '0;
        step_next = '0;
      end
      CAL_PUSH: begin
        if (push_go || !selected[port]) begin
          port_next = last_port ? '0 : port + PORT_W'(1);
        end
      end
      CAL_REQUEST: begin
        if (!selected[port]) begin
          port_next = last_port ? '0 : port + PORT_W'(1);
          if (last_port) begin
            step_next = step + STEP_LOG2'(1);
          end
        end
      end
      CAL_ACCUM: begin
        port_next = last_port ? '0 : port + PORT_W'(1);
        if (last_port) begin
          step_next = step + STEP_LOG2'(1);
        end
      end
      CAL_FINISH_CALC: begin
        if (!selected[port]) begin
          port_next = last_port ? '0 : port + PORT_W'(1);
        end
      end
      CAL_FINISH_PUSH: begin
        if (push_go || !delay_ok) begin
          port_next = last_port ? '0 : port + PORT_W'(1);
        end
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Voted sequencer state
  // ===========================================================================

  typedef struct packed {
    cal_state_e           state;
    logic [PORT_W-1:0]    port;
    logic [STEP_LOG2-1:0] step;
    logic [TIMER_W-1:0]   timer;
  } sequencer_t;

  localparam sequencer_t SEQUENCER_RESET = '{state: CAL_IDLE, port: '0, step: '0, timer: '0};

  sequencer_t sequencer;
  sequencer_t sequencer_next;
  logic       sequencer_mismatch;
  logic       sequencer_fatal;

  assign sequencer_next = '{
          state: state_next,
          port: port_next,
          step: step_next,
          timer: timer_next
      };
  assign state = sequencer.state;
  assign port = sequencer.port;
  assign step = sequencer.step;
  assign timer = sequencer.timer;

  // State, port, step and step timer are voted together, so an upset of one
  // copy neither skips a port nor ends a step early
  nsk_tmr_reg #(
      .WIDTH      ($bits(sequencer_t)),
      .RESET_VALUE(SEQUENCER_RESET)
  ) u_sequencer (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .load         (1'b1),
      .d            (sequencer_next),
      .q            (sequencer),
      .mismatch     (sequencer_mismatch),
      .uncorrectable(sequencer_fatal)
  );

  // ===========================================================================
  // Echo request
  // ===========================================================================

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      echo.req_valid <= 1'b0;
      echo.req_id    <= '0;
    end else begin
      if (state == CAL_REQUEST && state_next == CAL_REQUEST && selected[port]) begin
        echo.req_valid <= 1'b1;
      end else begin
        echo.req_valid <= 1'b0;
      end
      if (state == CAL_ACCUM || echo_discard) begin
        echo.req_id <= echo.req_id + ECHO_ID_W'(1);
      end
    end
  end

  // The id steps only after an echo is finished or discarded, so a late
  // reply to a lost echo carries an old id and is ignored
  assign echo.req_port = PORT_IDX_W'(port);

  // ===========================================================================
  // Per-port bookkeeping
  // ===========================================================================

  logic                 echo_end;
  logic [NUM_PORTS-1:0] failed;
  logic                 ports_upset;
  logic                 ports_fatal;
  logic                 upset;
  logic                 upset_fatal;

  assign echo_bad = !echo_lost && round_trip < 0;
  assign echo_end = (state == CAL_REQUEST || state == CAL_LAUNCH || state == CAL_REPLY)
                 && state_next == CAL_ACCUM;

  nsk_cal_ports #(
      .NUM_PORTS(NUM_PORTS),
      .PORT_W   (PORT_W)
  ) u_ports (
      .clk_core    (clk_core),
      .rst_core_n  (rst_core_n),
      .state       (state),
      .port        (port),
      .timer       (timer),
      .echo_end    (echo_end),
      .push_go     (push_go),
      .echo_bad    (echo_bad),
      .delay_ok    (delay_ok),
      .cal_start   (cfg.cal_start),
      .cal_ports   (cfg.cal_ports),
      .fail_start  (fail_start),
      .sw_push     (cfg.eq_push),
      .sw_port     (cfg.eq_port),
      .eq_done     (eq.done),
      .eq_cancel   (eq.cancel),
      .eq_step     (eq.step),
      .applied_fine(eq.applied_fine),
      .phase_update(phase.update[NUM_PORTS-1:0]),
      .selected    (selected),
      .wait_done   (wait_done),
      .settled     (settled),
      .base_fine   (base_fine),
      .echo_lost   (echo_lost),
      .fail        (fail),
      .failed      (failed),
      .upset       (ports_upset),
      .upset_fatal (ports_fatal)
  );

  assign upset       = sequencer_mismatch || ports_upset;
  assign upset_fatal = sequencer_fatal || ports_fatal;

  // ===========================================================================
  // Results
  // ===========================================================================

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_result
    assign stat.cal_rtt[p]    = rtt[p];
    assign stat.cal_oneway[p] = oneway[p];
    assign stat.cal_oneway_frac[p] = oneway_frac[p];
  end

  assign stat.cal_error  = fail;

  assign stat.cal_failed = failed;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      stat.cal_busy        <= 1'b0;
      stat.cal_done        <= 1'b0;
      stat.cal_upset       <= 1'b0;
      stat.cal_upset_fatal <= 1'b0;
    end else begin
      stat.cal_busy        <= state_next != CAL_IDLE;
      stat.cal_done        <= state == CAL_DONE;
      stat.cal_upset       <= upset;
      stat.cal_upset_fatal <= upset_fatal;
    end
  end

  // ===========================================================================
  // Scheduled updates, software first
  // ===========================================================================

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      eq.push      <= 1'b0;
      eq.push_port <= '0;
      eq.frame     <= '0;
      eq.depth     <= '0;
      eq.parity    <= 1'b0;
      eq.fine      <= '0;
    end else begin
      eq.push <= cfg.eq_push || push_go;
      if (cfg.eq_push) begin
        eq.push_port <= cfg.eq_port;
        eq.frame     <= cfg.eq_frame;
        eq.depth     <= cfg.eq_depth;
        eq.parity    <= cfg.eq_parity;
        eq.fine      <= cfg.eq_fine;
      end else if (push_go) begin
        eq.push_port                   <= PORT_IDX_W'(port);
        eq.frame                       <= ftime.frame_count + FRAME_COUNT_W'(LEAD_FRAMES);
        {eq.depth, eq.parity, eq.fine} <= push_delay;
      end
    end
  end

endmodule
