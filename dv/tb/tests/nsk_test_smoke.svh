// =============================================================================
// nsk_test_smoke.svh : short forwarding run for either build
// =============================================================================

class nsk_test_smoke extends nsk_tb_test;
  function new(nsk_tb_env env);
    super.new(env, "top_smoke");
  endfunction

  // Every lane is up, and the words at its pins are aligned frames
  task check_lanes();
    longint frames[];
    int     path;
    int     state;
    real    phase_ps;
    bit     valid;
    bit     ok;
    env.wait_lanes_up(20000, ok);
    void'(check(ok, "every lane up"));
    frames = new[env.num_ports + 1];
    foreach (frames[lane]) frames[lane] = env.activity.rx_frames[lane];
    env.wait_cycles(200);
    for (int lane = 0; lane <= env.num_ports; lane++) begin
      env.read_lane(lane, path, state, phase_ps, valid);
      void'(check(state == LANE_UP_STATE && valid,
                  $sformatf("lane %0d state %0d, phase valid %0d, %0d slips", lane, state, valid,
                            serdes[lane].slips)));
      if (valid) env.check_phase(lane, phase_ps);
      void'(check(env.activity.rx_frames[lane] - frames[lane] >= 90,
                  $sformatf("lane %0d: %0d aligned frames in 200 cycles at its input, offset %0d",
                            lane, env.activity.rx_frames[lane] - frames[lane], serdes[lane].offset)));
    end
  endtask

  virtual task run();
    bit          ok;
    logic [31:0] data;
    logic [31:0] build;
    env.parent.tag_frames = 1;
    env.start();

    env.apb.read(REG_ID, data, ok);
    void'(check(ok && data == ID_VALUE, $sformatf("ID reads %h", data)));
    env.apb.read(REG_BUILD, build, ok);
    void'(check(ok && build[7:0] == 8'(env.num_ports) && build[15:8] == 8'(env.num_domains),
                $sformatf("BUILD reads %h", build)));

    env.wait_forwarding(env.all_ports(), 4, 40000, ok);
    if (!check(ok, "forwarding on every port after reset")) return;
    begin
      int  path;
      int  state;
      real phase_ps;
      bit  valid;
      env.read_lane(env.up_lane, path, state, phase_ps, valid);
      env.forward.capture_path = path;
    end
    env.forward.enable();
    check_lanes();
    env.wait_cycles(400);
    env.forward.expire(env.all_ports());
    env.forward.report("smoke");
  endtask
endclass
