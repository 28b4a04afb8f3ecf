// =============================================================================
// nsk_top_r1.svh : parent moves the uplink to the other word parity
// =============================================================================

class nsk_top_r1 extends nsk_top_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_r1");
  endfunction

  virtual task run();
    bit          ok;
    logic [31:0] irq_status;
    int          moves;
    moves = plusarg_int("moves", 3);
    bring_up(ok);
    if (!ok) return;
    bench.check_endpoint_time = 0;

    // Frame counts around the move are not compared
    bench.sb.check_time = 0;
    env.parent.tag_frames = 1;
    env.wait_cycles(200);

    for (int n = 0; n < moves; n++) begin
      env.parent.tag_frames = 0;
      env.wait_cycles(80);
      write_reg(TOP_IRQ_STATUS, 32'hFFFF_FFFF);
      env.parent.time_messages = 0;
      bench.hold_upstream      = 1;
      env.parent.set_phase(env.parent.phase + T_CORE >= 2.0 * T_CORE ?
                           env.parent.phase - T_CORE : env.parent.phase + T_CORE);
      env.wait_cycles(200);
      bench.wait_upstream_up(60000, ok);
      bench.hold_upstream      = 0;
      env.parent.time_messages = 1;

      // The uplink is one word longer or shorter, and so is every constant
      bench.pin_time.clear();
      if (!check(ok, $sformatf("upstream lane up after parity move %0d", n + 1))) break;
      env.wait_cycles(80);
      read_irq(irq_status);
      void'(check(irq_status[TOP_IRQ_PHASE_MOVED], $sformatf("PHASE_MOVED after move %0d", n + 1)));
      env.parent.tag_frames = 1;
      env.wait_cycles(300);
    end
    env.parent.tag_frames = 0;
    finish_checks();
    void'(check(bench.phase_moves == moves, $sformatf("%0d frame-phase moves seen", bench.phase_moves)));
    void'(check(bench.latency.count() > 0 && bench.latency.minimum() == 16.0 &&
                bench.latency.maximum() == 16.0, "hub latency 16 after every move"));
  endtask

endclass
