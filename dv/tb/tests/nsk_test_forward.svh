// =============================================================================
// nsk_test_forward.svh : upstream frames reach every downstream port
// =============================================================================

class nsk_test_forward extends nsk_tb_test;
  function new(nsk_tb_env env);
    super.new(env, "top_forward");
  endfunction

  // Generic commands in position 1 with all-domain or random masks.
  // Position 2 stays empty, since throttle-on would stop the endpoints.
  function void queue_commands(int count);
    tb_cmd_pair_t pair;
    for (int index = 0; index < count; index++) begin
      pair.first.code = CMD_GENERIC + 8'($urandom_range(239, 0));
      pair.first.mask = $urandom_range(1, 0) ? 8'hFF : 8'($urandom_range(255, 1));
      pair.second     = '0;
      env.parent.cmds_queue.push_back(pair);
    end
  endfunction

  virtual task run();
    bit      ok;
    int      frames;
    longint  crc_before[];
    longint  frames_before[];
    longint  time_frame_due;
    frames = plusarg_int("frames", 3000);
    env.parent.tag_frames = 1;
    env.start();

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
    env.wait_cycles(32);

    crc_before    = new[env.num_ports];
    frames_before = new[env.num_ports];
    foreach (env.endpoints[p]) begin
      crc_before[p]    = env.endpoints[p].crc_errors;
      frames_before[p] = env.endpoints[p].frames_ok;
    end

    // Tagged frames with random masks, commands in the shared slot and the
    // time messages of the parent
    // The run is stretched past the next time message, which comes only
    // once in 8,192 frames
    time_frame_due = ((env.parent.frame_count >> TIME_LOW_BITS) + 1) << TIME_LOW_BITS;
    env.forward.enable();
    for (int chunk = 0; chunk < frames / 100 || env.parent.frame_count < time_frame_due + 100; chunk++) begin
      env.parent.tag_mask = $urandom_range(3, 0) == 0 ? 8'($urandom_range(255, 1)) : 8'hFF;
      if (chunk % 3 == 1) queue_commands(20);
      env.wait_cycles(200);
      env.forward.expire(env.all_ports());
    end
    env.wait_cycles(80);
    env.forward.expire(env.all_ports());
    env.forward.enabled = 0;

    // Independent decode at every endpoint, behind the serializer and fiber
    foreach (env.endpoints[p]) begin
      void'(check(env.endpoints[p].crc_errors == crc_before[p],
                  $sformatf("port %0d: %0d frames failed CRC or header at the endpoint", p,
                            env.endpoints[p].crc_errors - crc_before[p])));
      void'(check(env.endpoints[p].frames_ok - frames_before[p] >= longint'(frames) - 4,
                  $sformatf("port %0d: endpoint decoded %0d frames", p,
                            env.endpoints[p].frames_ok - frames_before[p])));
      void'(check(env.endpoints[p].time_messages.size() > 0,
                  $sformatf("port %0d: time message received", p)));
    end
    void'(check(env.forward.unmatched == 0,
                $sformatf("%0d downstream frames without an upstream frame", env.forward.unmatched)));
    env.forward.report("forward");
  endtask
endclass
