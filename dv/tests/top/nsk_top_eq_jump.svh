// =============================================================================
// nsk_top_eq_jump.svh : forced fine-code jumps make the far-end CDR slip
// =============================================================================

class nsk_top_eq_jump extends nsk_top_base;

  localparam int JUMP_PORT    = 2;
  localparam int SETTLE_CYCLES = 400;
  localparam int RELOCK_CYCLES = 8000;

  function new(nsk_tb_env environment);
    super.new(environment, "top_eq_jump");
  endfunction

  // Endpoint counts before a forced step
  longint crc_before;
  longint realigns_before;

  task clear_far_end(nsk_tb_cdr cdr);
    cdr.clear_counts();
    crc_before      = env.endpoints[JUMP_PORT].crc_errors;
    realigns_before = env.endpoints[JUMP_PORT].realigns;
  endtask

  // Waits until a far end is aligned with its CDR back on the header
  task wait_realigned(nsk_tb_cdr cdr, output bit ok, input bit parent_side);
    longint waited;
    waited = 0;
    do begin
      env.wait_cycles(100);
      waited += 100;
      ok = !cdr.off_boundary() && (parent_side ? env.parent.aligned : env.endpoints[JUMP_PORT].aligned);
    end while (!ok && waited < RELOCK_CYCLES);
  endtask

  // A step of the given size on the port's serializer, from its pin code
  task endpoint_step(int base_code, int codes, bit must_slip);
    nsk_tb_cdr cdr;
    bit        ok;
    int        bits;
    cdr = env.endpoints[JUMP_PORT].cdr;
    clear_far_end(cdr);
    nsk_tb_interpolator::force_code(JUMP_PORT, (base_code + codes) % 256);
    env.wait_cycles(SETTLE_CYCLES);
    bits = int'($floor(real'(codes < 0 ? -codes : codes) * T_STEP / T_UI + 0.5));
    if (must_slip) begin
      void'(check(cdr.slips == 1 && cdr.slipped_bits == bits,
                  $sformatf("step of %0d codes: endpoint CDR slipped %0d times by %0d bits, expected once by %0d",
                            codes, cdr.slips, cdr.slipped_bits, bits)));
      void'(check(env.endpoints[JUMP_PORT].crc_errors > crc_before,
                  $sformatf("step of %0d codes: CRC errors at the endpoint", codes)));
      wait_realigned(cdr, ok, 0);
      void'(check(ok && env.endpoints[JUMP_PORT].realigns > realigns_before,
                  $sformatf("step of %0d codes: endpoint lost lock and realigned after %0d bitslips", codes,
                            cdr.hunt_slips)));
    end else begin
      void'(check(cdr.slips == 0 && env.endpoints[JUMP_PORT].crc_errors == crc_before &&
                  env.endpoints[JUMP_PORT].realigns == realigns_before,
                  $sformatf("step of %0d codes: %0d slips, %0d CRC errors, %0d realigns at the endpoint",
                            codes, cdr.slips, env.endpoints[JUMP_PORT].crc_errors - crc_before,
                            env.endpoints[JUMP_PORT].realigns - realigns_before)));
      void'(check(cdr.steps_followed == 1,
                  $sformatf("step of %0d codes followed (%0d steps, largest %0.1f ps)", codes,
                            cdr.steps_followed, cdr.largest_step)));
    end
  endtask

  // A jump of the hub's upstream serializer at the parent's receiver
  task parent_jump(int codes);
    nsk_tb_cdr cdr;
    bit        ok;
    longint    errors_before;
    cdr = env.parent.cdr;
    cdr.clear_counts();
    errors_before = env.parent.crc_errors;
    nsk_tb_interpolator::force_code(env.up_lane, codes);
    env.wait_cycles(SETTLE_CYCLES);
    void'(check(cdr.slips == 1 && env.parent.crc_errors > errors_before,
                $sformatf("jump of %0d codes: parent CDR slipped %0d times, %0d CRC errors", codes, cdr.slips,
                          env.parent.crc_errors - errors_before)));
    wait_realigned(cdr, ok, 1);
    void'(check(ok, $sformatf("jump of %0d codes: parent realigned after %0d bitslips", codes, cdr.hunt_slips)));
    nsk_tb_interpolator::release_code(env.up_lane);
    env.wait_cycles(SETTLE_CYCLES);
    wait_realigned(cdr, ok, 1);
    void'(check(ok, "parent realigned after the forced code was released"));
  endtask

  virtual task run();
    bit ok;
    int base_code;
    bring_up(ok);
    if (!ok) return;
    bench.check_endpoint_time = 0;
    foreach (env.endpoints[p]) env.endpoints[p].cdr.slip_on = 1;
    env.parent.cdr.slip_on = 1;
    env.parent.tag_frames  = 1;
    env.wait_cycles(200);
    base_code = int'(tx_fine_seen[JUMP_PORT]);
    note($sformatf("%s: forcing codes on port %0d from code %0d", name, JUMP_PORT, base_code));

    // Below half a unit interval the CDR follows, from half a unit interval
    // on it slips. Each forced code is a step from the one before.
    endpoint_step(base_code, 3, 0);
    endpoint_step(base_code + 3, -3, 0);
    endpoint_step(base_code, 4, 1);
    endpoint_step(base_code + 4, -4, 1);
    endpoint_step(base_code, 40, 1);
    endpoint_step(base_code + 40, -40, 1);
    nsk_tb_interpolator::release_code(JUMP_PORT);

    // The hub's upstream serializer forced past half a unit interval
    parent_jump(7);

    // The receive lane of the port relocks after the endpoint's bitslips
    env.parent.tag_frames = 0;
    env.wait_cycles(2000);
    bench.read_paths();
    env.wait_lanes_up(60000, ok);
    void'(check(ok, "every lane up after the jumps"));
    bench.read_paths();
    finish_checks();
  endtask

endclass
