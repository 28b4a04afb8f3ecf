// =============================================================================
// nsk_time_queue.sv : timed-command queue, RAM with register head
// =============================================================================

module nsk_time_queue
  import nsk_pkg::*;
(
    input  logic                           clk_core,
    input  logic                           rst_core_n,
    input  logic                           push,
    input  timed_cmd_t                     push_entry,
    input  logic                           sel,
    input  logic                           cut,
    input  logic       [FRAME_COUNT_W-1:0] frame_count,
    output logic                           timed_valid,
    output cmd_t                           timed_cmd,
    input  logic                           timed_taken,
    input  logic                           timed_late,
    output logic       [              6:0] fill,
    output logic                           reject,
    output logic                           late,
    output logic                           fired
);

  localparam int ADDR_W = $clog2(TIMEQ_DEPTH);
  localparam int ENTRY_W = $bits(timed_cmd_t);
  localparam int FILL_W = ADDR_W + 1;
  localparam int SLOT_CNTW = 2;

  // ===========================================================================
  // Insert check
  // ===========================================================================

  logic [       FILL_W-1:0] total_q;
  logic [FRAME_COUNT_W-1:0] tail_frame_q;
  logic                     accept;

  assign accept = push
               && (total_q != FILL_W'(TIMEQ_DEPTH))
               && (push_entry.cmd.code != CODE_NONE)
               && (push_entry.fire_frame > frame_count)
               && ((total_q == '0) || (push_entry.fire_frame > tail_frame_q));

  // ===========================================================================
  // Head check
  // ===========================================================================

  // Slot 0 of the register stage is the head, slot 1 is prefetched from RAM
  timed_cmd_t                 slot_q       [2];
  logic       [SLOT_CNTW-1:0] slot_count_q;
  logic                       head_valid;
  logic                       head_overdue;
  logic                       offer;
  logic                       pop;

  // An overdue head is offered and leaves late, never removed, so a reload
  // or a phase-move step past its frame loses no command
  assign head_valid   = (slot_count_q != '0);
  assign head_overdue = head_valid && (slot_q[0].fire_frame < frame_count);
  assign offer        = head_valid && (slot_q[0].fire_frame <= frame_count);

  // A phase move in the sel cycle cuts the frame being assembled. A head
  // taken into it stays in place and is offered again, overdue, for the next
  // frame.
  assign pop          = sel && offer && timed_taken && !cut;

  // ===========================================================================
  // RAM ring behind the register stage
  // ===========================================================================

  logic       [   ADDR_W-1:0] wr_ptr_q;
  logic       [   ADDR_W-1:0] rd_ptr_q;
  logic       [   FILL_W-1:0] ram_count_q;
  logic                       pend_valid_q;
  timed_cmd_t                 pend_q;
  logic                       read_q;
  logic                       direct;
  logic                       ram_write;
  logic                       ram_read;
  logic       [SLOT_CNTW-1:0] slots_after;
  logic       [  ENTRY_W-1:0] ram_rdata;

  // Entries after this edge, counting a read already in flight
  assign slots_after = slot_count_q - SLOT_CNTW'(pop) + SLOT_CNTW'(read_q);

  assign direct    = accept && !pend_valid_q && (ram_count_q == '0) && !read_q
                  && (slot_count_q - SLOT_CNTW'(pop) < SLOT_CNTW'(2));
  assign ram_write = pend_valid_q;
  assign ram_read = !pend_valid_q && (ram_count_q != '0) && (slots_after < SLOT_CNTW'(2));

  nsk_ram_sp #(
      .DEPTH(TIMEQ_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk  (clk_core),
      .en   (ram_write || ram_read),
      .we   (ram_write),
      .addr (ram_write ? wr_ptr_q : rd_ptr_q),
      .wdata(pend_q),
      .rdata(ram_rdata)
  );

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ram_count_q  <= '0;
      pend_valid_q <= 1'b0;
      pend_q       <= '0;
      read_q       <= 1'b0;
    end else begin
      pend_valid_q <= accept && !direct;
      if (accept && !direct) pend_q <= push_entry;
      read_q <= ram_read;
      if (ram_write) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (ram_read) rd_ptr_q <= rd_ptr_q + 1'b1;
      ram_count_q <= ram_count_q + FILL_W'(ram_write) - FILL_W'(ram_read);
    end
  end

  // ===========================================================================
  // Register stage
  // ===========================================================================

  logic       slot_fill;
  timed_cmd_t fill_entry;

  assign slot_fill  = direct || read_q;
  assign fill_entry = direct ? push_entry : timed_cmd_t'(ram_rdata);

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      slot_q[0]    <= '0;
      slot_q[1]    <= '0;
      slot_count_q <= '0;
      total_q      <= '0;
      tail_frame_q <= '0;
    end else begin
      if (pop) slot_q[0] <= slot_q[1];
      if (slot_fill) begin
        if (slot_count_q == SLOT_CNTW'(pop)) slot_q[0] <= fill_entry;
        else slot_q[1] <= fill_entry;
      end
      slot_count_q <= slot_count_q - SLOT_CNTW'(pop) + SLOT_CNTW'(slot_fill);
      total_q      <= total_q - FILL_W'(pop) + FILL_W'(accept);
      if (accept) tail_frame_q <= push_entry.fire_frame;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  logic reject_q;
  logic late_q;
  logic fired_q;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      reject_q <= 1'b0;
      late_q   <= 1'b0;
      fired_q  <= 1'b0;
    end else begin
      reject_q <= push && !accept;
      late_q   <= pop && (timed_late || head_overdue);
      fired_q  <= pop;
    end
  end

  assign timed_valid = offer;
  assign timed_cmd   = slot_q[0].cmd;
  assign fill        = total_q;
  assign reject      = reject_q;
  assign late        = late_q;
  assign fired       = fired_q;

endmodule
