// =============================================================================
// nsk_top_isolation.svh : commands in all positions under load and babbling
// =============================================================================

class nsk_top_isolation extends nsk_top_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_isolation");
  endfunction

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

    // Slow control to every port but the babbler
    sc_ports          = env.all_ports();
    sc_ports[babbler] = 1'b0;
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
