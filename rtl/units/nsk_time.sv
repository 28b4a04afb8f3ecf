// =============================================================================
// nsk_time.sv : frame counter, time messages and timed commands
// =============================================================================

// NUM_DOMAINS is kept for the common unit port list
/* verilator lint_off UNUSEDPARAM */
module nsk_time
  import nsk_pkg::*;
#(
    parameter int NUM_PORTS   = nsk_pkg::LARGE_NUM_PORTS,
    parameter int NUM_DOMAINS = nsk_pkg::LARGE_NUM_DOMAINS
) (
    input logic                clk_core,
    input logic                rst_core_n,
          nsk_cfg_if.unit      cfg,
          nsk_lane_rx_if.core  up_rx,
          nsk_time_if.time_src ftime,
          nsk_stat_if.time_src stat
);

  // Sel edges between the upstream eof register and the load, one frame
  // ahead of the selector stage
  localparam int PAD_FRAMES = 4;
  localparam int NUM_LANES = NUM_PORTS + 1;
  localparam int OFFSET_W = SUBCYCLE_W + 2;

  // ===========================================================================
  // Frame phase
  // ===========================================================================

  logic                up_sof;
  logic                move;
  logic                phase_q;
  logic                hold_q;
  logic                moved_q;
  logic                sel;
  logic [OFFSET_W-1:0] last_offset_q;
  logic                earlier;
  logic                step;
  logic                loaded_q;

  // No unit takes a transfer in a sel cycle while the core is in reset
  assign up_sof = up_rx.up && up_rx.sof;
  assign move   = up_sof && phase_q;
  assign sel    = phase_q && rst_core_n;

  // An upstream word 0 seen in a phase-1 cycle holds phase 0 for one extra
  // cycle, so the hub frame is one word longer once and then follows the
  // upstream parity.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      phase_q <= 1'b0;
      hold_q  <= 1'b0;
      moved_q <= 1'b0;
    end else begin
      phase_q <= hold_q ? 1'b0 : !phase_q;
      hold_q  <= move;
      moved_q <= move;
    end
  end

  // A lower capture offset at the new parity means the capture moved one word
  // earlier and one upstream frame got no downstream frame, so the counter
  // steps once more in the sel cycle of the move. This holds while the far
  // end moves its launch by less than one word.
  assign earlier = (up_rx.cap_offset < last_offset_q);
  assign step    = move && earlier && loaded_q;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      last_offset_q <= '0;
    end else if (up_sof) begin
      last_offset_q <= up_rx.cap_offset;
    end
  end

  // ===========================================================================
  // Phase copies
  // ===========================================================================

  // Each transmit lane reads its own copy of phase_q, because the one register
  // drove over a thousand loads in the small build. The copies share the next
  // state of phase_q, so syn/keep_tmr.tcl keeps synthesis from merging them.
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    logic phase_copy_q;

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        phase_copy_q <= 1'b0;
      end else begin
        phase_copy_q <= hold_q ? 1'b0 : !phase_q;
      end
    end

    assign ftime.lane_phase[l] = phase_copy_q;
  end

  // ===========================================================================
  // Upstream time messages
  // ===========================================================================

  logic                    up_msg;
  logic                    msg_in_q;
  logic [  PAD_FRAMES-1:0] msg_pad_q;
  logic [DN_PAYLOAD_W-1:0] msg_payload_q;
  logic                    msg_due;

  assign up_msg = up_rx.up && up_rx.eof && up_rx.crc_ok && (up_rx.dn.kind == DN_KIND_TIME);

  // Only the valid bit is padded and the payload waits in one register. A
  // second message within six frames would overwrite it, which a parent
  // sending one message every 8192 frames never does.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      msg_in_q      <= 1'b0;
      msg_pad_q     <= '0;
      msg_payload_q <= '0;
    end else begin
      if (up_rx.eof) begin
        msg_in_q <= up_msg;
      end else if (sel) begin
        msg_in_q <= 1'b0;
      end
      if (up_msg) begin
        msg_payload_q <= up_rx.dn.payload;
      end
      if (sel) begin
        msg_pad_q <= {msg_pad_q[PAD_FRAMES-2:0], msg_in_q};
      end
    end
  end

  // The message is applied one frame ahead, so the frame that carried it
  // reaches the selector with its own number
  assign msg_due = sel && msg_pad_q[PAD_FRAMES-1];

  // ===========================================================================
  // Time lock state, triplicated
  // ===========================================================================

  time_state_e                     state_q;
  time_state_e                     state_d;
  logic        [              1:0] state_vote;
  logic        [FRAME_COUNT_W-1:0] count_q;
  logic        [FRAME_COUNT_W-1:0] msg_count;
  logic                            msg_match;
  logic                            load;
  logic                            mismatch;

  assign msg_count = {msg_payload_q, {TIME_MSG_LSB{1'b0}}};
  assign msg_match = (count_q + 1'b1 == msg_count);

  always_comb begin
    state_d  = state_q;
    load     = 1'b0;
    mismatch = 1'b0;

    case (state_q)
      // Auto-sync loads only from a message seen while it is set, so a
      // clear before the first message leaves the counter unloaded
      TIME_IDLE: begin
        if (msg_due && cfg.glb.time_auto_sync) begin
          load    = 1'b1;
          state_d = TIME_LOCKED;
        end
      end

      TIME_ARMED: begin
        if (msg_due) begin
          load    = 1'b1;
          state_d = TIME_LOCKED;
        end
      end

      TIME_LOCKED: begin
        if (msg_due && !msg_match) begin
          mismatch = 1'b1;
          if (cfg.glb.time_auto_resync) load = 1'b1;
          else state_d = TIME_ERROR;
        end
      end

      default: begin
        if (msg_due) begin
          if (msg_match) begin
            state_d = TIME_LOCKED;
          end else begin
            mismatch = 1'b1;
            if (cfg.glb.time_auto_resync) begin
              load    = 1'b1;
              state_d = TIME_LOCKED;
            end
          end
        end
      end
    endcase

    // A sync command arms a load from the next message, never this one
    if (cfg.time_sync) begin
      state_d = TIME_ARMED;
      load    = 1'b0;
    end
  end

  logic state_upset;
  logic state_upset_fatal;

  nsk_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE(TIME_IDLE)
  ) u_state (
      .clk          (clk_core),
      .rst_n        (rst_core_n),
      .load         (1'b1),
      .d            (state_d),
      .q            (state_vote),
      .mismatch     (state_upset),
      .uncorrectable(state_upset_fatal)
  );

  // Upset pulses
  assign stat.time_upset       = state_upset;
  assign stat.time_upset_fatal = state_upset_fatal;

  assign state_q               = time_state_e'(state_vote);

  // ===========================================================================
  // Frame counter
  // ===========================================================================

  logic                     count_jump;
  logic                     count_changed;
  logic [FRAME_COUNT_W-1:0] count_inc;
  logic [FRAME_COUNT_W-1:0] load_value;

  // The low bits of a loaded count are zero, so the step needs no adder
  assign count_inc  = step ? FRAME_COUNT_W'(2) : FRAME_COUNT_W'(1);
  assign load_value = msg_count | FRAME_COUNT_W'(step);

  // No time message leaves before the first load
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      count_q  <= '0;
      loaded_q <= 1'b0;
    end else if (sel) begin
      count_q <= load ? load_value : count_q + count_inc;
      if (load) loaded_q <= 1'b1;
    end
  end

  // The step at a phase move is a reload for the transmit lanes, because
  // they place frame A by count
  assign count_jump    = load && !msg_match;
  assign count_changed = count_jump || step;

  // Reload event, raised with the slot of the first frame of the new count
  logic reload_due_q;
  logic reload_q;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      reload_due_q <= 1'b0;
      reload_q     <= 1'b0;
    end else begin
      if (sel) reload_due_q <= count_changed;
      reload_q <= sel && reload_due_q;
    end
  end

  // ===========================================================================
  // Timed-command queue
  // ===========================================================================

  logic [6:0] tq_fill;
  logic       tq_reject;
  logic       tq_late;
  logic       tq_fired;

  nsk_time_queue u_queue (
      .clk_core   (clk_core),
      .rst_core_n (rst_core_n),
      .push       (cfg.tq_push),
      .push_entry (cfg.tq_entry),
      .sel        (sel),
      .cut        (move),
      .frame_count(count_q),
      .timed_valid(ftime.timed_valid),
      .timed_cmd  (ftime.timed_cmd),
      .timed_taken(ftime.timed_taken),
      .timed_late (ftime.timed_late),
      .fill       (tq_fill),
      .reject     (tq_reject),
      .late       (tq_late),
      .fired      (tq_fired)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic mismatch_q;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      mismatch_q <= 1'b0;
    end else begin
      mismatch_q <= mismatch;
    end
  end

  assign ftime.phase        = phase_q;
  assign ftime.sel          = sel;
  assign ftime.frame_count  = count_q;
  assign ftime.reload       = reload_q;
  assign ftime.msg_valid    = loaded_q && (count_q[TIME_MSG_LSB-1:0] == '0);
  assign ftime.msg          = count_q[FRAME_COUNT_W-1:TIME_MSG_LSB];

  assign stat.time_state    = state_q;
  assign stat.time_count    = count_q;
  assign stat.time_mismatch = mismatch_q;
  assign stat.tq_fill       = tq_fill;
  assign stat.tq_reject     = tq_reject;
  assign stat.tq_late       = tq_late;
  assign stat.tq_fired      = tq_fired;
  assign stat.phase_moved   = moved_q;

endmodule
/* verilator lint_on UNUSEDPARAM */
