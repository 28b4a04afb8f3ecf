// =============================================================================
// nsk_sc_merge_stage.sv : reply staging of one port group
// =============================================================================

module nsk_sc_merge_stage
  import nsk_pkg::*;
#(
    parameter int NUM_MEMBERS  = 6,
    parameter int REPLY_WINDOW = nsk_pkg::LARGE_REPLY_WINDOW,
    parameter int MEMBER_W     = 3,
    parameter int ROW_W        = $clog2(REPLY_WINDOW)
) (
    input  logic                            clk_core,
    input  logic                            rst_core_n,
    input  logic       [               1:0] slot,
    input  logic       [     DOM_IDX_W-1:0] tag_domain [   REQ_POOL],
    input  logic       [   NUM_MEMBERS-1:0] push,
    input  sc_staged_t                      push_entry [NUM_MEMBERS],
    input  logic                            take,
    output logic                            out_valid,
    output logic       [      MEMBER_W-1:0] out_member,
    output sc_staged_t                      out_entry,
    output logic       [     DOM_IDX_W-1:0] out_domain,
    output logic       [   NUM_MEMBERS-1:0] hold_valid,
    output logic       [   NUM_MEMBERS-1:0] hold_write,
    output logic                            read_issue,
    output logic       [ROW_W+MEMBER_W-1:0] read_row,
    output logic       [ROW_W+MEMBER_W-1:0] write_row_a,
    output logic       [ROW_W+MEMBER_W-1:0] write_row_b,
    output logic                            write_a,
    output logic                            write_b
);

  localparam int GROUP_PORTS = 6;
  localparam int ADDR_W = ROW_W + MEMBER_W;
  localparam int DEPTH = 1 << ADDR_W;
  localparam int WIDTH = 48;
  localparam int PTR_W = ROW_W + 1;

  if (NUM_MEMBERS > GROUP_PORTS || REPLY_WINDOW > 32) begin : g_shape_check
    $error("nsk_sc_merge_stage: a group holds up to six ports with a window of up to 32");
  end

  // ===========================================================================
  // Holding registers and write slots
  // ===========================================================================

  // Port A writes members 0 to 3 in slots 0 to 3. Port B writes member 4 in
  // slot 0 and member 5 in slot 2, and reads in slots 1 and 3.
  sc_staged_t                   hold_entry[NUM_MEMBERS];
  logic       [      PTR_W-1:0] write_ptr [NUM_MEMBERS];
  logic       [      PTR_W-1:0] read_ptr  [NUM_MEMBERS];
  logic       [NUM_MEMBERS-1:0] readable;

  for (genvar m = 0; m < NUM_MEMBERS; m++) begin : g_member
    logic slot_now;

    if (m < 4) begin : g_port_a
      assign slot_now = slot == 2'(m);
    end else begin : g_port_b
      assign slot_now = slot == ((m == 4) ? 2'd0 : 2'd2);
    end

    assign hold_write[m] = hold_valid[m] && slot_now;
    assign readable[m]   = write_ptr[m] != read_ptr[m];

    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        hold_valid[m] <= 1'b0;
        write_ptr[m]  <= '0;
      end else begin
        if (push[m]) begin
          hold_valid[m] <= 1'b1;
        end else if (hold_write[m]) begin
          hold_valid[m] <= 1'b0;
        end
        if (hold_write[m]) begin
          write_ptr[m] <= write_ptr[m] + 1'b1;
        end
      end
    end

    // Entry data need no reset, a holding register is written before use
    always_ff @(posedge clk_core) begin
      if (push[m]) begin
        hold_entry[m] <= push_entry[m];
      end
    end
  end

  // Macro port selection
  logic [WIDTH-1:0] wdata_a;
  logic [WIDTH-1:0] wdata_b;
  logic [WIDTH-1:0] rdata_b;

  always_comb begin
    write_a     = 1'b0;
    write_row_a = '0;
    wdata_a     = '0;
    for (int m = 0; m < NUM_MEMBERS && m < 4; m++) begin
      if (hold_write[m]) begin
        write_a     = 1'b1;
        write_row_a = {MEMBER_W'(m), write_ptr[m][ROW_W-1:0]};
        wdata_a     = WIDTH'(hold_entry[m]);
      end
    end

    write_b     = 1'b0;
    write_row_b = '0;
    wdata_b     = '0;
    for (int m = 4; m < NUM_MEMBERS; m++) begin
      if (hold_write[m]) begin
        write_b     = 1'b1;
        write_row_b = {MEMBER_W'(m), write_ptr[m][ROW_W-1:0]};
        wdata_b     = WIDTH'(hold_entry[m]);
      end
    end
  end

  // ===========================================================================
  // Read slots and the output register
  // ===========================================================================

  logic [MEMBER_W-1:0] rr_member;
  logic [MEMBER_W-1:0] read_member;
  logic [MEMBER_W-1:0] pend_member;
  logic                read_pend;
  logic                read_found;

  // Next member after the last one read, in round robin order
  always_comb begin
    read_found  = 1'b0;
    read_member = '0;
    for (int k = NUM_MEMBERS; k >= 1; k--) begin
      int m;
      m = int'(rr_member) + k;
      if (m >= NUM_MEMBERS) begin
        m = m - NUM_MEMBERS;
      end
      if (readable[m]) begin
        read_found  = 1'b1;
        read_member = MEMBER_W'(m);
      end
    end
  end

  // A read is issued only in a port B read slot, so the data of one read are
  // loaded before the next read slot comes
  assign read_issue = slot[0] && read_found && (!out_valid || take);

  always_comb begin
    read_row = '0;
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      if (read_member == MEMBER_W'(m)) begin
        read_row = {MEMBER_W'(m), read_ptr[m][ROW_W-1:0]};
      end
    end
  end

  for (genvar m = 0; m < NUM_MEMBERS; m++) begin : g_read
    always_ff @(posedge clk_core) begin
      if (!rst_core_n) begin
        read_ptr[m] <= '0;
      end else if (read_issue && read_member == MEMBER_W'(m)) begin
        read_ptr[m] <= read_ptr[m] + 1'b1;
      end
    end
  end

  sc_staged_t read_entry;
  assign read_entry = sc_staged_t'(rdata_b[SC_STAGED_W-1:0]);

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      rr_member   <= MEMBER_W'(NUM_MEMBERS - 1);
      pend_member <= '0;
      read_pend   <= 1'b0;
      out_valid   <= 1'b0;
      out_member  <= '0;
      out_entry   <= '0;
      out_domain  <= '0;
    end else begin
      read_pend <= read_issue;
      if (read_issue) begin
        rr_member   <= read_member;
        pend_member <= read_member;
      end

      if (read_pend) begin
        out_valid  <= 1'b1;
        out_member <= pend_member;
        out_entry  <= read_entry;
        out_domain <= tag_domain[read_entry.tag];
      end else if (take) begin
        out_valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Macro
  // ===========================================================================

  logic [WIDTH-1:0] rdata_a;

  nsk_ram_dp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk_core),
      .a_en   (write_a),
      .a_we   (1'b1),
      .a_addr (write_row_a),
      .a_wdata(wdata_a),
      .a_rdata(rdata_a),
      .b_en   (write_b || read_issue),
      .b_we   (write_b),
      .b_addr (write_b ? write_row_b : read_row),
      .b_wdata(wdata_b),
      .b_rdata(rdata_b)
  );

  logic unused;
  assign unused = ^{rdata_a, rdata_b[WIDTH-1:SC_STAGED_W]};

endmodule
