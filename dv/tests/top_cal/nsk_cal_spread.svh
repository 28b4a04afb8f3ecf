// =============================================================================
// nsk_cal_spread.svh : endpoint arrival spread after calibration
// =============================================================================

// Random fibers with a known asymmetry per direction, 1 m and 100 m among them
class nsk_cal_spread extends nsk_cal_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_cal_spread");
  endfunction

  virtual task run();
    random_links();
    calibrate_and_measure();
  endtask

endclass

// The same with jitter on every recovered clock and on both core clocks.
// The clock jitter is set by plusargs, which the test requires.
class nsk_cal_jitter extends nsk_cal_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_cal_jitter");
  endfunction

  virtual task run();
    int core_jitter;
    int helper_jitter;
    if (!check($value$plusargs("core_jitter_ps=%d", core_jitter) && core_jitter > 0 &&
               $value$plusargs("helper_jitter_ps=%d", helper_jitter) && helper_jitter > 0,
               "+core_jitter_ps and +helper_jitter_ps given")) return;
    lane_jitter = 10.0;
    note($sformatf("%s: jitter %0d ps core, %0d ps helper, %0.0f ps recovered clocks", name,
                   core_jitter, helper_jitter, lane_jitter));
    random_links();
    calibrate_and_measure();
  endtask

endclass

// Lanes whose phase sits at the 0/239 wrap of the DDMTD: the upstream lane
// and three downstream ports, chosen by fiber length and parent phase
class nsk_cal_wrap extends nsk_cal_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_cal_wrap");
  endfunction

  // Latency of 16 cycles on every port with the upstream lane at the wrap
  task check_latency(string when);
    int  state;
    real phase_ps;
    bit  valid;
    env.read_lane(env.up_lane, up_path, state, phase_ps, valid);
    env.forward.capture_path = up_path;
    env.forward.enable();
    env.parent.tag_frames = 1;
    env.wait_cycles(400);
    env.parent.tag_frames = 0;
    env.wait_cycles(100);
    env.forward.expire(env.all_ports());
    env.forward.enabled = 0;
    void'(check(env.forward.latency_bad == 0 && env.forward.missing == 0,
                $sformatf("%s: %0d frames off 16 cycles, %0d missing", when, env.forward.latency_bad,
                          env.forward.missing)));
    env.forward.report(when);
  endtask

  virtual task run();
    bit ok;
    random_links();

    // Clocks must run before the core phase is known
    env.wait_cycles(4);
    place_port_phase(2, 10.0);
    place_port_phase(3, T_CORE - 10.0);
    place_port_phase(4, 0.0);
    place_upstream_phase(10.0);
    wrap_lane[2]            = 1;
    wrap_lane[3]            = 1;
    wrap_lane[4]            = 1;
    wrap_lane[env.up_lane]  = 1;
    for (int p = 2; p <= 4; p++) begin
      note($sformatf("%s: port %0d fiber %0.4f m, lane phase %0.1f ps", name, p, tx_fiber[p].meters,
                     port_phase(p, 0)));
    end
    note($sformatf("%s: upstream lane phase %0.1f ps", name, upstream_phase()));

    bring_up(ok);
    if (!ok) return;
    check_phases("before calibration", 0);
    check_latency("before calibration");
    write_asymmetry();
    calibrate(ok);
    if (!ok) return;
    wait_updates(ok);
    check_settings();
    measure_tags(200);
    measure_marker();
    report_spread();
  endtask

endclass
