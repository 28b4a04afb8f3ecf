// =============================================================================
// nsk_top_eq_corners.svh : parity, fine-only, replaced and late updates
// =============================================================================

class nsk_top_eq_corners extends nsk_top_base;

  localparam int PASSED_FRAMES = 10;

  function new(nsk_tb_env environment);
    super.new(environment, "top_eq_corners");
  endfunction

  // Applied settings against the model, after the update frame
  task applied(int port, longint at_frame, string what);
    logic [31:0] setting;
    nsk_ref_pkg::ref_eq_t expected;
    wait_frame(at_frame + 20);
    expected = bench.hub.eq[port];
    read_reg(port_addr(port, TOP_PORT_EQ), setting);
    void'(check(setting[5:0] == 6'(expected.depth) && setting[8] == 1'(expected.parity) &&
                setting[23:16] == 8'(expected.fine),
                $sformatf("port %0d PORT_EQ %08h after %s, model depth %0d parity %0d fine %0d", port, setting,
                          what, expected.depth, expected.parity, expected.fine)));
  endtask

  // A request for a frame already passed is out of range and cancelled
  task passed_frame(int port, int depth, int parity, int fine, string what);
    logic [31:0] irq_status;
    write_reg(TOP_IRQ_STATUS, 32'(1) << TOP_IRQ_EQ_CANCEL);
    eq_update(port, bench.hub.count - PASSED_FRAMES, depth, parity, fine);
    wait_frame(bench.hub.count + PASSED_FRAMES);
    read_irq(irq_status);
    void'(check(irq_status[TOP_IRQ_EQ_CANCEL], $sformatf("EQ_CANCEL after %s for a passed frame", what)));
    applied(port, bench.hub.count - 20, what);
  endtask

  virtual task run();
    bit     ok;
    longint at_frame;
    bring_up(ok);
    if (!ok) return;
    bench.check_endpoint_time = 0;
    bench.expect_commands     = 0;
    write_reg(TOP_IRQ_STATUS, 32'hFFFF_FFFF);

    // Fine code alone, then the parity alone
    at_frame = bench.hub.count + 100;
    eq_update(0, at_frame, 0, 0, 77);
    applied(0, at_frame, "a fine-only update");
    at_frame = bench.hub.count + 100;
    eq_update(0, at_frame, 0, 1, 77);
    applied(0, at_frame, "a parity change");

    // An increase with a parity change replaced by another
    at_frame = bench.hub.count + 150;
    eq_update(1, at_frame, 3, 1, 10);
    eq_update(1, at_frame + 10, 3, 1, 20);
    applied(1, at_frame + 10, "a replaced increase");

    // An update that keeps the exit cycle, replaced
    at_frame = bench.hub.count + 150;
    eq_update(1, at_frame, 3, 1, 30);
    eq_update(1, at_frame + 10, 3, 1, 40);
    applied(1, at_frame + 10, "a replaced fine-only update");

    // A decrease replaced by a smaller one, with no command in its window
    at_frame = bench.hub.count + 150;
    eq_update(1, at_frame, 2, 0, 40);
    eq_update(1, at_frame + 10, 1, 0, 40);
    applied(1, at_frame + 10, "a replaced decrease");

    // Increase, fine-only update and parity change for a passed frame
    passed_frame(2, 2, 0, 0, "an increase");
    passed_frame(2, 0, 0, 50, "a fine-only update");
    passed_frame(2, 0, 1, 0, "a parity change");

    finish_checks();
  endtask

endclass
