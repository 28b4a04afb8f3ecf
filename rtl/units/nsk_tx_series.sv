// =============================================================================
// nsk_tx_series.sv : scheduled update and series of equalization steps
// =============================================================================

module nsk_tx_series
  import nsk_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    // Frame grid and the slot being assembled
    input logic                     assemble,
    input logic                     slot_valid,
    input logic [ LANE_COUNT_W-1:0] slot_count,
    input logic                     slot_cmd,
    input logic                     slot_idle,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [FRAME_COUNT_W-1:0] sel_count,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     sel,
    input logic                     reload,

    // Request
    input logic                    push,
    input logic [LANE_COUNT_W-1:0] push_frame,
    input logic [  EQ_DEPTH_W-1:0] push_depth,
    input logic                    push_parity,
    input logic [      FINE_W-1:0] push_fine,
    input logic [   EQ_SIZE_W-1:0] push_size,
    input logic [EQ_SPACING_W-1:0] push_spacing,
    input logic [CAP_OFFSET_W-1:0] offset,

    // Read side of the slot being assembled
    output logic        [EQ_DEPTH_W-1:0] use_depth,
    output logic                         use_parity,
    output logic                         use_idle,
    output logic                         use_switch,
    output logic                         use_done,
    output step_slot_e                   use_step,
    output logic signed [           3:0] use_codes,
    output logic        [EQ_DEPTH_W-1:0] read_depth,
    output logic                         read_parity,

    // Status
    output logic                  drop_window,
    output logic                  cancel,
    output logic                  busy,
    output logic [EQ_STEPS_W-1:0] steps,
    output logic [          31:0] end_frame,
    output logic                  stopped,
    output logic                  range,
    output logic                  carry_wait,
    output logic                  upset,
    output logic                  upset_fatal
);

  localparam int REL_W = 8;
  localparam int DP_W = EQ_DEPTH_W + 1;
  localparam int SPAN_W = EQ_STEPS_W + EQ_SPACING_W;
  localparam int WAITED_W = $clog2(EQ_CARRY_WAIT + 1);
  localparam int LIMIT_W = EQ_WALK_W + 2;

  // ===========================================================================
  // Voted state
  // ===========================================================================

  typedef struct packed {
    logic                        valid;
    logic [LANE_COUNT_W-1:0]     frame;
    logic [EQ_DEPTH_W-1:0]       depth;
    logic signed [EQ_WALK_W-1:0] walk;
    logic [EQ_SIZE_W-1:0]        size;
    logic [EQ_SPACING_W-1:0]     spacing;
    logic [EQ_STEPS_W-1:0]       steps;
    logic [SPAN_W-1:0]           span;
    logic                        inc;
    logic                        dec;
    logic [EQ_DEPTH_W-1:0]       drop;
    logic                        replaced;
  } pending_t;

  // Depth change of frame A, from A's assembly until A is read at it
  typedef struct packed {
    logic                    valid;
    logic [LANE_COUNT_W-1:0] frame;
    logic [EQ_DEPTH_W-1:0]   depth;
    logic                    inc;
    logic                    done;
  } switch_t;

  // Setting after every assembled step, and the series running on it
  typedef struct packed {
    logic [DP_W-1:0]             dp;
    logic [FINE_W-1:0]           fine;
    logic                        on;
    logic signed [EQ_WALK_W-1:0] rest;
    logic [EQ_STEPS_W-1:0]       left;
    logic [EQ_SIZE_W-1:0]        size;
    logic [EQ_SPACING_W-1:0]     spacing;
    logic [EQ_SPACING_W-1:0]     wait_frames;
    logic                        waiting;
    logic [WAITED_W-1:0]         waited;
    logic [EQ_SPACING_W-1:0]     since;
    logic [31:0]                 end_frame;
    logic [31:0]                 last_frame;
    logic                        stepped;
    logic                        stopped;
    logic                        range;
  } series_t;

  // Step assembled and not yet read, and the read side's setting
  typedef struct packed {
    logic                  valid;
    logic [EQ_DEPTH_W-1:0] count;
    step_slot_e            kind;
    logic signed [3:0]     codes;
    logic                  last;
    logic                  at_switch;
    logic [DP_W-1:0]       read_dp;
  } flight_t;

  localparam series_t SERIES_RESET = '{since: '1, default: '0};

  pending_t pending;
  pending_t pending_next;
  switch_t  switch_q;
  switch_t  switch_next;
  series_t  series;
  series_t  series_next;
  flight_t  flight;
  flight_t  flight_next;

  logic     pending_upset;
  logic     pending_fatal;
  logic     switch_upset;
  logic     switch_fatal;
  logic     series_upset;
  logic     series_fatal;
  logic     flight_upset;
  logic     flight_fatal;

  // ===========================================================================
  // Request stage
  // ===========================================================================

  // The lead is counted in the request cycle, the depth choice is made in
  // the cycle after it, so a step of that cycle's frame is not taken
  typedef struct packed {
    logic                    valid;
    logic                    lead_ok;
    logic [LANE_COUNT_W-1:0] frame;
    logic [EQ_DEPTH_W-1:0]   depth;
    logic                    parity;
    logic [FINE_W-1:0]       fine;
    logic [EQ_SIZE_W-1:0]    size;
    logic [EQ_SPACING_W-1:0] spacing;
  } request_t;

  request_t                    request;
  logic     [LANE_COUNT_W-1:0] lead;

  assign lead = push_frame - sel_count[LANE_COUNT_W-1:0];

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      request <= '0;
    end else begin
      request.valid   <= push;
      request.lead_ok <= !lead[LANE_COUNT_W-1] && (lead >= LANE_COUNT_W'(EQ_LEAD_FRAMES));
      request.frame   <= push_frame;
      request.depth   <= push_depth;
      request.parity  <= push_parity;
      request.fine    <= push_fine;
      request.size    <= push_size;
      request.spacing <= push_spacing;
    end
  end

  // ===========================================================================
  // Depth choice
  // ===========================================================================

  // Walks of D' - 1, D' and D' + 1 from the setting after every assembled
  // step, with the predicted offset moved by the step still in flight
  logic signed [ EQ_WALK_W-1:0] walk_same;
  logic signed [ EQ_WALK_W-1:0] walk_lower;
  logic signed [ EQ_WALK_W-1:0] walk_higher;
  logic signed [   LIMIT_W-1:0] offset_now;
  logic                         ok_same;
  logic                         ok_lower;
  logic                         ok_higher;
  logic        [ EQ_WALK_W-1:0] size_same;
  logic        [ EQ_WALK_W-1:0] size_lower;
  logic        [ EQ_WALK_W-1:0] size_higher;
  logic                         choose_lower;
  logic                         choose_higher;
  logic                         choice_ok;
  logic signed [ EQ_WALK_W-1:0] walk_chosen;
  logic        [EQ_DEPTH_W-1:0] depth_chosen;

  function automatic logic [EQ_WALK_W-1:0] magnitude(input logic signed [EQ_WALK_W-1:0] value);
    return value < 0 ? EQ_WALK_W'(-value) : EQ_WALK_W'(value);
  endfunction

  // A walk to an earlier arrival raises the offset by its size
  function automatic logic walk_fits(input logic signed [EQ_WALK_W-1:0] walk,
                                     input logic signed [LIMIT_W-1:0] start);
    return (walk >= 0) || (start - LIMIT_W'(walk) <= LIMIT_W'(EQ_OFFSET_LIMIT));
  endfunction

  assign walk_same = EQ_WALK_W'(signed'({1'b0, request.parity, request.fine}))
                   - EQ_WALK_W'(signed'({1'b0, series.dp[0], series.fine}));
  assign walk_lower = walk_same + EQ_WALK_W'(512);
  assign walk_higher = walk_same - EQ_WALK_W'(512);
  assign offset_now = LIMIT_W'(signed'({1'b0, offset})) - (flight.valid ? LIMIT_W'(flight.codes) : '0);

  assign ok_same = walk_fits(walk_same, offset_now);
  assign ok_lower = (request.depth != '0) && walk_fits(walk_lower, offset_now);
  assign ok_higher = (request.depth != '1) && walk_fits(walk_higher, offset_now);
  assign size_same = magnitude(walk_same);
  assign size_lower = magnitude(walk_lower);
  assign size_higher = magnitude(walk_higher);

  // Shortest allowed walk, the later one of two of the same size. The lower
  // depth gives the later walk of its pair with the same setting.
  always_comb begin
    choose_lower  = ok_lower && (!ok_same || size_lower <= size_same) &&
                    (!ok_higher || size_lower <= size_higher);
    choose_higher = !choose_lower && ok_higher && (!ok_same || size_higher < size_same);
    choice_ok = ok_same || ok_lower || ok_higher;
    if (choose_lower) begin
      walk_chosen  = walk_lower;
      depth_chosen = request.depth - 1'b1;
    end else if (choose_higher) begin
      walk_chosen  = walk_higher;
      depth_chosen = request.depth + 1'b1;
    end else begin
      walk_chosen  = walk_same;
      depth_chosen = request.depth;
    end
  end

  // ===========================================================================
  // Steps and span of the pending update
  // ===========================================================================

  // Filled in the cycles after the request, long before frame A. Steps are
  // the walk over the size rounded up, with 683 / 2048 standing for 1 / 3.
  logic [ EQ_WALK_W-1:0] walk_size;
  logic [EQ_WALK_W+10:0] third;
  logic [EQ_STEPS_W-1:0] steps_needed;
  logic [    SPAN_W-1:0] span_needed;

  assign walk_size = magnitude(pending.walk);
  assign third = (EQ_WALK_W + 11)'(walk_size + 2'd2) * 11'd683;

  always_comb begin
    case (pending.size)
      2'd2:    steps_needed = EQ_STEPS_W'((walk_size + 1'b1) >> 1);
      2'd3:    steps_needed = EQ_STEPS_W'(third >> 11);
      default: steps_needed = EQ_STEPS_W'(walk_size);
    endcase
  end

  assign span_needed = (pending.steps == '0) ? '0 :
                       SPAN_W'(pending.steps - 1'b1) * SPAN_W'(pending.spacing);

  // ===========================================================================
  // Frame A and the switch
  // ===========================================================================

  logic [LANE_COUNT_W-1:0] next_count;
  logic [LANE_COUNT_W-1:0] asm_count;
  logic [            31:0] frame_full;
  logic [            31:0] sel_low;
  logic [LANE_COUNT_W-1:0] rel_pend_full;
  logic [       REL_W-1:0] rel_pend;
  logic                    near_pend;
  logic                    at_a;
  logic                    past_a;
  logic                    start_now;
  logic                    sw_valid;
  logic [LANE_COUNT_W-1:0] sw_frame;
  logic [  EQ_DEPTH_W-1:0] sw_depth;
  logic                    sw_inc;
  logic                    sw_done;
  logic [LANE_COUNT_W-1:0] rel_sw_full;
  logic [       REL_W-1:0] rel_sw;
  logic                    near_sw;
  logic                    do_switch;
  logic                    do_gap;
  logic                    past_switch;
  logic                    in_window;
  logic                    cancel_cmd;
  logic                    cancel_pend;
  logic                    cancel_switch;
  logic                    take_switch;
  logic                    take_gap;
  logic                    refused;
  logic                    cancel_d;

  assign next_count = slot_valid ? slot_count : asm_count + 1'b1;

  // Full count of the slot's frame, latched from its selector cycle
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      asm_count <= '0;
      sel_low   <= '0;
    end else begin
      if (assemble) asm_count <= next_count;
      if (sel) sel_low <= sel_count[31:0];
    end
  end

  assign frame_full = sel_low;

  assign rel_pend_full = next_count - pending.frame;
  assign rel_pend = rel_pend_full[REL_W-1:0];
  assign near_pend = (rel_pend_full[LANE_COUNT_W-1:REL_W-1] == '0) ||
                     (rel_pend_full[LANE_COUNT_W-1:REL_W-1] == '1);
  assign at_a = pending.valid && (rel_pend_full == '0);
  assign past_a = pending.valid && !rel_pend_full[LANE_COUNT_W-1] && (rel_pend_full != '0);

  // Frames of the drop window must carry no command for the port
  assign in_window = pending.valid && pending.dec && near_pend && rel_pend[REL_W-1] &&
                     ((-rel_pend) <= REL_W'(pending.drop));
  assign cancel_cmd = slot_valid && in_window && slot_cmd;
  assign cancel_pend = pending.valid && (reload || past_a || cancel_cmd);
  assign start_now = assemble && at_a && !reload && !request.valid;

  // The switch of this frame's A, or of an A already assembled
  assign sw_valid = switch_q.valid || start_now;
  assign sw_frame = switch_q.valid ? switch_q.frame : pending.frame;
  assign sw_depth = switch_q.valid ? switch_q.depth : pending.depth;
  assign sw_inc = switch_q.valid ? switch_q.inc : pending.inc;
  assign sw_done = switch_q.valid ? switch_q.done : (pending.walk == '0);

  assign rel_sw_full = next_count - sw_frame;
  assign rel_sw = rel_sw_full[REL_W-1:0];
  assign near_sw = (rel_sw_full[LANE_COUNT_W-1:REL_W-1] == '0);
  assign do_switch = sw_valid && near_sw && (rel_sw == REL_W'(sw_depth));
  assign do_gap = sw_valid && sw_inc && near_sw && (rel_sw >= REL_W'(read_depth)) &&
                  (rel_sw < REL_W'(sw_depth));
  assign past_switch = switch_q.valid && (!near_sw || (rel_sw > REL_W'(sw_depth)));
  assign cancel_switch = switch_q.valid && (reload || past_switch);

  assign take_switch = assemble && do_switch && !cancel_switch;
  assign take_gap = assemble && do_gap && !cancel_switch;

  // ===========================================================================
  // Step of the assembled frame
  // ===========================================================================

  series_t                        current;
  logic        [EQ_SPACING_W-1:0] first_wait;
  logic        [   EQ_WALK_W-1:0] rest_size;
  logic signed [             3:0] codes;
  logic signed [      FINE_W+1:0] fine_moved;
  logic                           carry_up;
  logic                           carry_down;
  logic                           frame_empty;
  logic                           step_due;
  logic                           step_take;
  logic                           step_stop;
  step_slot_e                     step_kind;
  logic                           next_down;

  // First step at A, or SPACING after the port's previous step
  assign first_wait = (EQ_SPACING_W'(series.since) + 1'b1 >= pending.spacing || series.since == '1) ?
                      '0 : pending.spacing - series.since - 1'b1;

  always_comb begin
    current = series;
    if (start_now) begin
      current.dp[DP_W-1:1] = pending.depth;
      current.on           = pending.walk != '0;
      current.rest         = pending.walk;
      current.left         = pending.steps;
      current.size         = pending.size;
      current.spacing      = pending.spacing;
      current.wait_frames  = first_wait;
      current.waiting      = 1'b0;
      current.waited       = '0;
      current.end_frame    = frame_full + 32'(first_wait) + 32'(pending.span);
    end
  end

  assign rest_size = magnitude(current.rest);
  assign codes = (rest_size < EQ_WALK_W'(current.size)) ?
                 (current.rest < 0 ? -4'(rest_size) : 4'(rest_size)) :
                 (current.rest < 0 ? -4'(current.size) : 4'(current.size));
  assign fine_moved = (FINE_W + 2)'(signed'({2'b0, current.fine})) + (FINE_W + 2)'(codes);
  assign carry_up = fine_moved > (FINE_W + 2)'(FINE_STEPS - 1);
  assign carry_down = fine_moved < 0;

  // An empty frame: nothing for the port, an idle shared slot and no time
  // message frame
  assign frame_empty = !slot_cmd && slot_idle && (next_count[TIME_MSG_LSB-1:0] != '0);

  assign step_due = assemble && current.on && (current.wait_frames == '0) && !request.valid && !reload;
  assign step_stop = step_due && carry_down && !frame_empty &&
                     (current.waited == WAITED_W'(EQ_CARRY_WAIT));
  assign step_take = step_due && !(carry_down && !frame_empty);

  always_comb begin
    if (carry_up) begin
      step_kind = current.dp[0] ? STEP_UP_LATE : STEP_UP_EARLY;
    end else if (carry_down) begin
      step_kind = current.dp[0] ? STEP_DOWN_LATE : STEP_DOWN_EARLY;
    end else begin
      step_kind = STEP_PLAIN;
    end
  end

  // ===========================================================================
  // Read side of this slot
  // ===========================================================================

  logic        [DP_W-1:0] base_dp;
  logic        [DP_W-1:0] step_dp;
  logic                   slot_step;
  step_slot_e             slot_kind;
  logic signed [     3:0] slot_codes;
  logic                   slot_last;

  assign base_dp = take_switch ? {sw_depth, flight.read_dp[0]} : flight.read_dp;

  // The slot that reads the step's frame at the old setting
  always_comb begin
    slot_step  = 1'b0;
    slot_kind  = STEP_NONE;
    slot_codes = '0;
    slot_last  = 1'b0;
    if (assemble && flight.valid && flight.count == '0) begin
      slot_step  = 1'b1;
      slot_kind  = flight.kind;
      slot_codes = flight.codes;
      slot_last  = flight.last;
    end else if (step_take && current.dp[DP_W-1:1] == '0) begin
      slot_step  = 1'b1;
      slot_kind  = step_kind;
      slot_codes = codes;
      slot_last  = current.left == EQ_STEPS_W'(1);
    end
  end

  always_comb begin
    case (slot_kind)
      STEP_UP_EARLY, STEP_UP_LATE:     step_dp = base_dp + 1'b1;
      STEP_DOWN_EARLY, STEP_DOWN_LATE: step_dp = base_dp - 1'b1;
      default:                         step_dp = base_dp;
    endcase
  end

  assign use_idle = take_gap || (slot_kind == STEP_UP_LATE);
  assign use_depth = step_dp[DP_W-1:1];
  assign use_parity = (slot_kind == STEP_UP_LATE) ? 1'b1 : step_dp[0];
  assign use_switch = take_switch;
  assign use_done = (take_switch && sw_done) || (slot_step && slot_last);
  assign use_step = slot_kind;
  assign use_codes = slot_codes;

  // ===========================================================================
  // Next state
  // ===========================================================================

  assign refused = request.valid && (!request.lead_ok || !choice_ok);

  always_comb begin
    pending_next       = pending;
    switch_next        = switch_q;
    series_next        = series;
    flight_next        = flight;
    cancel_d           = 1'b0;

    // Steps and span, once the walk is known
    pending_next.steps = steps_needed;
    pending_next.span  = span_needed;

    if (assemble) begin
      series_next = current;
      if (series.since != '1) series_next.since = series.since + 1'b1;

      // Step in flight
      if (flight.valid) begin
        if (flight.count == '0) flight_next.valid = 1'b0;
        else flight_next.count = flight.count - 1'b1;
      end
      if (slot_step || take_switch) flight_next.read_dp = step_dp;

      // Frame A and the switch
      if (cancel_pend) begin
        pending_next.valid = 1'b0;
        cancel_d = 1'b1;
        if (cancel_cmd && pending.replaced) series_next.stopped = 1'b1;
      end
      if (start_now) begin
        pending_next.valid = 1'b0;
        switch_next = '{
            valid: !take_switch,
            frame: pending.frame,
            depth: pending.depth,
            inc: pending.inc,
            done: pending.walk == '0
        };
        if (pending.walk == '0) series_next.end_frame = frame_full;
      end
      if (take_switch) switch_next.valid = 1'b0;

      // A cancelled switch leaves the read side where it is, and the step
      // of frame A with it
      if (cancel_switch) begin
        switch_next.valid = 1'b0;
        cancel_d = 1'b1;
        series_next.dp = flight.read_dp;
        if (flight.valid && flight.at_switch) begin
          flight_next.valid = 1'b0;
          series_next.fine  = series.fine - FINE_W'(flight.codes);
        end
      end

      // Countdown to the next step
      if (current.on && current.wait_frames != '0) begin
        series_next.wait_frames = current.wait_frames - 1'b1;
      end

      // Downward carry postponed, or the series stopped after 64 frames
      if (step_due && !step_take) begin
        if (step_stop) begin
          series_next.on      = 1'b0;
          series_next.waiting = 1'b0;
          series_next.stopped = 1'b1;
          if (series.stepped) series_next.end_frame = series.last_frame;
          cancel_d = 1'b1;
        end else begin
          series_next.waiting   = 1'b1;
          series_next.waited    = current.waited + 1'b1;
          series_next.end_frame = current.end_frame + 1'b1;
        end
      end

      if (step_take) begin
        series_next.fine = fine_moved[FINE_W-1:0];
        series_next.dp = carry_up ? current.dp + 1'b1 : carry_down ? current.dp - 1'b1 : current.dp;
        series_next.rest = current.rest - EQ_WALK_W'(codes);
        series_next.left = current.left - 1'b1;
        series_next.since = '0;
        series_next.last_frame = frame_full;
        series_next.stepped = 1'b1;
        series_next.waiting = 1'b0;
        series_next.waited = '0;
        series_next.wait_frames = current.spacing - 1'b1;
        if (current.left == EQ_STEPS_W'(1)) begin
          series_next.on        = 1'b0;
          series_next.end_frame = frame_full;
        end
        if (current.dp[DP_W-1:1] != '0) begin
          flight_next.valid     = 1'b1;
          flight_next.count     = current.dp[DP_W-1:1] - 1'b1;
          flight_next.kind      = step_kind;
          flight_next.codes     = codes;
          flight_next.last      = current.left == EQ_STEPS_W'(1);
          flight_next.at_switch = start_now && !take_switch;
        end
      end

      // A reload stops the series at the setting in force
      if (reload && series.on) begin
        series_next.on      = 1'b0;
        series_next.waiting = 1'b0;
        series_next.stopped = 1'b1;
        if (series.stepped) series_next.end_frame = series.last_frame;
        cancel_d = 1'b1;
      end
    end

    // Request, after the frame so that it replaces what that frame left.
    // Both flags describe the latest request.
    if (request.valid) begin
      series_next.stopped = 1'b0;
      series_next.range   = request.lead_ok && !choice_ok;
      if (refused) begin
        cancel_d = 1'b1;
      end else begin
        pending_next = '{
            valid: 1'b1,
            frame: request.frame,
            depth: depth_chosen,
            walk: walk_chosen,
            size: request.size,
            spacing: request.spacing,
            steps: '0,
            span: '0,
            inc: depth_chosen > series.dp[DP_W-1:1],
            dec: depth_chosen < series.dp[DP_W-1:1],
            drop: series.dp[DP_W-1:1] - depth_chosen,
            replaced: pending.valid || series.on
        };
        series_next.on = 1'b0;
        series_next.waiting = 1'b0;
        series_next.waited = '0;
      end
    end
  end

  // ===========================================================================
  // Voted registers
  // ===========================================================================

  nsk_tmr_reg #(
      .WIDTH      ($bits(pending_t)),
      .RESET_VALUE('0)
  ) u_pending (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .load         (1'b1),
      .d            (pending_next),
      .q            (pending),
      .mismatch     (pending_upset),
      .uncorrectable(pending_fatal)
  );

  nsk_tmr_reg #(
      .WIDTH      ($bits(switch_t)),
      .RESET_VALUE('0)
  ) u_switch (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .load         (1'b1),
      .d            (switch_next),
      .q            (switch_q),
      .mismatch     (switch_upset),
      .uncorrectable(switch_fatal)
  );

  nsk_tmr_reg #(
      .WIDTH      ($bits(series_t)),
      .RESET_VALUE(SERIES_RESET)
  ) u_series (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .load         (1'b1),
      .d            (series_next),
      .q            (series),
      .mismatch     (series_upset),
      .uncorrectable(series_fatal)
  );

  nsk_tmr_reg #(
      .WIDTH      ($bits(flight_t)),
      .RESET_VALUE('0)
  ) u_flight (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .load         (1'b1),
      .d            (flight_next),
      .q            (flight),
      .mismatch     (flight_upset),
      .uncorrectable(flight_fatal)
  );

  // ===========================================================================
  // Status
  // ===========================================================================

  logic [LANE_COUNT_W-1:0] sel_rel_full;
  logic [       REL_W-1:0] sel_rel;
  logic                    sel_near;
  logic                    hold_drop;
  logic                    hold_carry;
  logic [   EQ_WALK_W-1:0] rest_size_now;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      cancel <= 1'b0;
    end else begin
      cancel <= cancel_d;
    end
  end

  // Frames at the selector stage held free of slow control and echoes: the
  // drop window of a decrease, and every frame from a downward carry's
  // scheduled frame until the carry is taken
  assign sel_rel_full = sel_count[LANE_COUNT_W-1:0] - pending.frame;
  assign sel_rel = sel_rel_full[REL_W-1:0];
  assign sel_near = (sel_rel_full[LANE_COUNT_W-1:REL_W-1] == '1);
  assign hold_drop = pending.valid && pending.dec && sel_near && ((-sel_rel) <= REL_W'(pending.drop));

  assign rest_size_now = magnitude(series.rest);
  assign next_down = (series.rest < 0) &&
                     (EQ_WALK_W'(series.fine) < ((rest_size_now < EQ_WALK_W'(series.size)) ?
                                                 rest_size_now : EQ_WALK_W'(series.size)));
  assign hold_carry = series.on && (series.wait_frames == '0) && next_down && !request.valid;

  assign drop_window = hold_drop || hold_carry;

  assign read_depth = flight.read_dp[DP_W-1:1];
  assign read_parity = flight.read_dp[0];
  assign busy = pending.valid || switch_q.valid || series.on || flight.valid;
  assign steps = (series.on ? series.left : '0) + EQ_STEPS_W'(flight.valid);
  assign end_frame = series.end_frame;
  assign stopped = series.stopped;
  assign range = series.range;
  assign carry_wait = series.on && series.waiting;
  assign upset = pending_upset || switch_upset || series_upset || flight_upset;
  assign upset_fatal = pending_fatal || switch_fatal || series_fatal || flight_fatal;

endmodule
