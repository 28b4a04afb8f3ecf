// =============================================================================
// nsk_top_isolation.svh : commands in all positions under load and babbling
// =============================================================================

class nsk_top_isolation extends nsk_top_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_isolation");
  endfunction

  task wait_lane_down(int port, output bit ok);
    logic [31:0] status;
    ok = 0;
    for (int waited = 0; waited < 4000 && !ok; waited += 50) begin
      env.wait_cycles(50);
      read_reg(port_addr(port, 'h0C), status);
      ok = status[2:0] != 3'(LANE_UP_STATE);
    end
    if (ok) bench.lane_state[port] = int'(status[2:0]);
  endtask

  virtual task run();
    bit          ok;
    int          frames;
    int          babbler;
    int          full_port;
    logic [63:0] sc_ports;
    frames = plusarg_int("frames", 600);
    bring_up(ok);
    if (!ok) return;

    // Trunk ports with overlapping masks, one domain refusing broadcasts
    set_trunk(1, 8'h03);
    set_trunk(2, 8'h06);
    set_bcast(env.num_domains - 1, 0);

    // A babbling port and a port stuck at almost-full, on a lane that is up
    // so that its status counts from the start
    babbler   = 3;
    full_port = -1;
    bench.read_paths();
    for (int p = env.num_ports - 1; p > babbler; p--) begin
      if (bench.lane_state[p] == LANE_UP_STATE && p % env.num_domains != babbler % env.num_domains) full_port = p;
    end
    if (!check(full_port >= 0, "a lane up for the almost-full port")) return;
    env.endpoints[babbler].mode   = EP_GARBAGE;
    env.endpoints[full_port].mode = EP_FULL;

    // Slow control to every port but the babbler. With +babbler_sc=1 the
    // babbler gets requests too, once its lane has left UP, and each must
    // complete with PORT_DOWN.
    sc_ports          = env.all_ports();
    sc_ports[babbler] = 1'b0;
    if (plusarg_int("babbler_sc", 0) != 0) begin
      wait_lane_down(babbler, ok);
      if (!check(ok, $sformatf("babbling port %0d out of UP", babbler))) return;
      sc_ports[babbler] = 1'b1;
    end
    stimulus_on       = 1;
    fork
      sc_load(sc_ports);
    join_none

    random_traffic(frames);
    finish_checks();
    note($sformatf("%s: %0d requests sent, %0d replies seen", name, env.parent.next_request,
                   env.parent.replies));
  endtask

endclass
