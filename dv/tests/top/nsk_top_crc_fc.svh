// =============================================================================
// nsk_top_crc_fc.svh : bit errors on upstream frames that carry commands
// =============================================================================

class nsk_top_crc_fc extends nsk_top_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_crc_fc");
  endfunction

  virtual task run();
    bit          ok;
    int          errors;
    int          path;
    int          state;
    real         phase_ps;
    bit          valid;
    logic [31:0] drops;
    errors = plusarg_int("errors", 12);
    bring_up(ok);
    if (!ok) return;
    read_reg(TOP_UP_CMD_DROPS, drops);

    // A command in every frame, so every corrupted frame carries one
    env.parent.tag_frames = 1;
    env.wait_cycles(40);
    for (int n = 0; n < errors; n++) begin
      rx_fiber[env.up_lane].inject(1);
      env.wait_cycles($urandom_range(80, 30));
    end
    env.wait_cycles(40);
    env.parent.tag_frames = 0;
    finish_checks();

    env.read_lane(env.up_lane, path, state, phase_ps, valid);
    void'(check(state == LANE_UP_STATE, $sformatf("upstream lane state %0d after single errors", state)));
    void'(check(bench.up_missing > 0, "corrupted upstream frames were lost"));
    read_reg(TOP_UP_CMD_DROPS, drops);
    void'(check(longint'(drops[15:0]) == bench.up_missing,
                $sformatf("UP_CMD_DROPS %0d, frames lost %0d", drops[15:0], bench.up_missing)));
  endtask

endclass
