// =============================================================================
// nsk_sc_stage_tb.sv : unit testbench of one reply staging group
// =============================================================================

module nsk_sc_stage_tb
  import nsk_pkg::*;
#(
    parameter int NUM_MEMBERS = 6
);

  localparam int WINDOW = 32;
  localparam int WATCHDOG = 400_000;

  // ===========================================================================
  // Clock, reset and cycle count
  // ===========================================================================

  logic  clk_core = 1'b0;
  logic  rst_core_n;
  int    cyc = 0;
  string test_name;

  always #6.25 clk_core = !clk_core;

  always @(posedge clk_core) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) begin
      $display("FAIL %s: watchdog at cycle %0d", test_name, cyc);
      $finish;
    end
  end

  // ===========================================================================
  // Unit under test
  // ===========================================================================

  logic       [            1:0] slot;
  logic       [  DOM_IDX_W-1:0] tag_domain  [REQ_POOL];
  logic       [NUM_MEMBERS-1:0] push;
  sc_staged_t                   push_entry  [NUM_MEMBERS];
  logic                         take;
  logic                         out_valid;
  logic       [            2:0] out_member;
  sc_staged_t                   out_entry;
  logic       [  DOM_IDX_W-1:0] out_domain;
  logic       [NUM_MEMBERS-1:0] hold_valid;
  logic       [NUM_MEMBERS-1:0] hold_write;
  logic                         read_issue;
  logic       [            7:0] read_row;
  logic       [            7:0] write_row_a;
  logic       [            7:0] write_row_b;
  logic                         write_a;
  logic                         write_b;

  nsk_sc_merge_stage #(
      .NUM_MEMBERS (NUM_MEMBERS),
      .REPLY_WINDOW(WINDOW)
  ) u_stage (
      .clk_core   (clk_core),
      .rst_core_n (rst_core_n),
      .slot       (slot),
      .tag_domain (tag_domain),
      .push       (push),
      .push_entry (push_entry),
      .take       (take),
      .out_valid  (out_valid),
      .out_member (out_member),
      .out_entry  (out_entry),
      .out_domain (out_domain),
      .hold_valid (hold_valid),
      .hold_write (hold_write),
      .read_issue (read_issue),
      .read_row   (read_row),
      .write_row_a(write_row_a),
      .write_row_b(write_row_b),
      .write_a    (write_a),
      .write_b    (write_b)
  );

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      slot <= '0;
    end else begin
      slot <= slot + 1'b1;
    end
  end

  for (genvar t = 0; t < REQ_POOL; t++) begin : g_tag
    assign tag_domain[t] = DOM_IDX_W'(t % 8);
  end

  // ===========================================================================
  // Stimulus controls
  // ===========================================================================

  // Each member sends at most one reply per four cycles, in the phase given
  // by its offset, while it holds a credit and its traffic is on
  int         phase     [NUM_MEMBERS];
  bit         sending   [NUM_MEMBERS];
  int         send_pct  [NUM_MEMBERS];
  int         take_pct;
  int         last_push [NUM_MEMBERS];

  // ===========================================================================
  // Queue model
  // ===========================================================================

  sc_staged_t model     [NUM_MEMBERS][$];
  int         taken     [NUM_MEMBERS];
  int         occupancy [NUM_MEMBERS];
  int         errors = 0;
  int         sequence_number = 0;
  int         most_held [NUM_MEMBERS];

  function automatic sc_staged_t next_entry(int member);
    sc_staged_t entry;
    entry.tag    = TAG_W'($urandom);
    entry.gen    = GEN_W'($urandom);
    entry.status = sc_status_e'(STATUS_W'($urandom));
    entry.data   = {8'(member), 24'(sequence_number)};
    sequence_number++;
    return entry;
  endfunction

  task automatic fail(string what);
    if (errors < 10) $display("ERROR %s: cycle %0d %s", test_name, cyc, what);
    errors++;
  endtask

  // Drive on the falling edge, check on the rising edge
  always @(negedge clk_core) begin
    push = '0;
    take = 1'b0;
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      push_entry[m] = '0;
      if (rst_core_n && sending[m] && occupancy[m] < WINDOW && cyc - last_push[m] >= 4
          && (cyc % 4) == phase[m] && $urandom_range(99) < send_pct[m]) begin
        push[m]       = 1'b1;
        push_entry[m] = next_entry(m);
      end
    end
    take = rst_core_n && out_valid && $urandom_range(99) < take_pct;
  end

  always @(posedge clk_core) begin
    if (rst_core_n) begin
      for (int m = 0; m < NUM_MEMBERS; m++) begin
        if (push[m]) begin
          if (hold_valid[m] && !hold_write[m]) fail($sformatf("member %0d holding register overwritten", m));
          model[m].push_back(push_entry[m]);
          last_push[m] = cyc;
          occupancy[m]++;
        end
      end

      if (read_issue && write_a && read_row == write_row_a) fail("read and write of one row");
      if (read_issue && write_b) fail("port B read and write in one cycle");

      if (take) begin
        int m;
        m = int'(out_member);
        if (m >= NUM_MEMBERS) begin
          fail($sformatf("output register names member %0d", m));
        end else if (model[m].size() == 0) begin
          fail($sformatf("member %0d output with nothing staged", m));
        end else begin
          sc_staged_t expect_entry;
          expect_entry = model[m].pop_front();
          if (out_entry !== expect_entry) begin
            fail($sformatf("member %0d got %h, expected %h", m, out_entry, expect_entry));
          end
          if (out_domain !== tag_domain[out_entry.tag]) begin
            fail($sformatf("member %0d domain %0d for tag %0d", m, out_domain, out_entry.tag));
          end
          occupancy[m]--;
          taken[m]++;
        end
      end

      for (int m = 0; m < NUM_MEMBERS; m++) begin
        if (occupancy[m] > most_held[m]) most_held[m] = occupancy[m];
      end
    end
  end

  // ===========================================================================
  // Test helpers
  // ===========================================================================

  task automatic reset_unit();
    rst_core_n = 1'b0;
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      model[m].delete();
      taken[m]     = 0;
      occupancy[m] = 0;
      most_held[m] = 0;
      sending[m]   = 1'b0;
      send_pct[m]  = 100;
      phase[m]     = 0;
      last_push[m] = -100;
    end
    take_pct = 100;
    repeat (4) @(posedge clk_core);
    @(negedge clk_core);
    rst_core_n = 1'b1;
  endtask

  task automatic drain(int limit);
    int waited;
    waited = 0;
    for (int m = 0; m < NUM_MEMBERS; m++) sending[m] = 1'b0;
    take_pct = 100;
    while (waited < limit) begin
      bit empty;
      empty = 1'b1;
      for (int m = 0; m < NUM_MEMBERS; m++) if (occupancy[m] != 0) empty = 1'b0;
      if (empty) break;
      @(posedge clk_core);
      waited++;
    end
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      if (occupancy[m] != 0) fail($sformatf("member %0d still holds %0d after the drain", m, occupancy[m]));
    end
    repeat (8) @(posedge clk_core);
    if (out_valid) fail("output register full after the drain");
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Every member at line rate, with the phases of all members shifted
  // through every slot, so that each member meets each of its write slots
  task automatic test_line_rate();
    for (int shift = 0; shift < 4; shift++) begin
      for (int spread = 0; spread < 2; spread++) begin
        for (int m = 0; m < NUM_MEMBERS; m++) begin
          phase[m]   = spread ? (m + shift) % 4 : shift;
          sending[m] = 1'b1;
        end
        repeat (2000) @(posedge clk_core);
        drain(2000);
      end
    end
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      if (most_held[m] != WINDOW) fail($sformatf("member %0d never filled its window", m));
      if (taken[m] < 400) fail($sformatf("member %0d took only %0d replies", m, taken[m]));
    end
  endtask

  // One member chasing its own rows, first one entry at a time so that
  // each read follows its write at once, then around a full window
  task automatic test_one_row();
    phase[0]   = 1;
    sending[0] = 1'b1;
    send_pct[0] = 30;
    repeat (3000) @(posedge clk_core);
    take_pct = 0;
    send_pct[0] = 100;
    repeat (200) @(posedge clk_core);
    if (occupancy[0] != WINDOW) fail($sformatf("member 0 holds %0d, not a full window", occupancy[0]));
    take_pct = 60;
    repeat (4000) @(posedge clk_core);
    drain(2000);
    if (taken[0] < 500) fail($sformatf("member 0 took only %0d replies", taken[0]));
  endtask

  // One member full while the others keep sending, then the full member
  // drains behind them
  task automatic test_port_full();
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      phase[m]   = m % 4;
      sending[m] = 1'b1;
      send_pct[m] = (m == 0) ? 100 : 40;
    end
    take_pct = 100;
    repeat (3000) @(posedge clk_core);
    if (most_held[0] != WINDOW) fail("member 0 never full");
    take_pct = 10;
    repeat (3000) @(posedge clk_core);
    drain(4000);
  endtask

  // A member fails and its far end stops. Its staged entries are still
  // taken by the select stage, which discards them, and traffic after the
  // failure comes out behind them in order.
  task automatic test_port_failure();
    int held;
    for (int m = 0; m < NUM_MEMBERS; m++) begin
      phase[m]   = (m * 3) % 4;
      sending[m] = 1'b1;
    end
    take_pct = 30;
    repeat (1500) @(posedge clk_core);
    sending[NUM_MEMBERS-1] = 1'b0;
    held = occupancy[NUM_MEMBERS-1];
    if (held == 0) fail("failed member held nothing at the failure");
    take_pct = 100;
    repeat (1000) @(posedge clk_core);
    if (occupancy[NUM_MEMBERS-1] != 0) fail("failed member's entries not all discarded");
    sending[NUM_MEMBERS-1] = 1'b1;
    repeat (1500) @(posedge clk_core);
    drain(3000);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "line_rate";
    for (int m = 0; m < NUM_MEMBERS; m++) sending[m] = 1'b0;
    reset_unit();
    case (test_name)
      "line_rate":    test_line_rate();
      "one_row":      test_one_row();
      "port_full":    test_port_full();
      "port_failure": test_port_failure();
      default:        fail("unknown test");
    endcase
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

endmodule
