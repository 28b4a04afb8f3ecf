// =============================================================================
// nsk_ref_scoreboard.svh : commands and time messages at the pins
// =============================================================================

class nsk_ref_scoreboard;

  nsk_ref_hub hub;
  string      name;
  int         errors;
  int         print_limit;
  int         commands_checked;
  int         times_checked;
  int         frames_seen;
  int         upstream_checked;
  bit         check_fine;
  bit         check_time;

  // Codes a test checks on its own, left out of the matching
  logic [7:0] skip_first;
  int         skip_count;

  // Result of the last position-0 match at the pins
  bit         matched_pos0;
  longint     matched_delay;

  function new(nsk_ref_hub model, string label = "sb");
    hub              = model;
    name             = label;
    errors           = 0;
    print_limit      = 20;
    commands_checked = 0;
    times_checked    = 0;
    frames_seen      = 0;
    upstream_checked = 0;
    check_fine       = 1'b1;
    check_time       = 1'b1;
    skip_first       = '0;
    skip_count       = 0;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= print_limit) $display("ERROR %s: %s", name, text);
  endfunction

  // ===========================================================================
  // Overdue predictions
  // ===========================================================================

  function void retire(int port, longint cycle);
    ref_expect_t item;
    while (hub.expected[port].size() > 0 && hub.expected[port][0].latest < cycle) begin
      item = hub.expected[port].pop_front();
      error($sformatf("port %0d: command %s of frame %0d expected at cycle %0d in position %0d never left",
                      port, cmd_text(item.cmd), item.frame, item.earliest, item.pos));
    end
    while (hub.time_cycle[port].size() > 0 && hub.time_cycle[port][0] < cycle) begin
      if (check_time) begin
        error($sformatf("port %0d: time message of frame %0d expected at cycle %0d never left",
                        port, hub.time_frame[port][0], hub.time_cycle[port][0]));
      end
      pop_time(port);
    end
  endfunction

  function void pop_time(int port);
    void'(hub.time_cycle[port].pop_front());
    void'(hub.time_payload[port].pop_front());
    void'(hub.time_frame[port].pop_front());
  endfunction

  // ===========================================================================
  // Downstream frame at the pins
  // ===========================================================================

  function void observe_dn(ref_dn_obs_t obs);
    int port;
    port = obs.port;
    frames_seen++;
    matched_pos0 = 1'b0;
    retire(port, obs.cycle);
    if (!obs.crc_ok) begin
      error($sformatf("port %0d: frame at cycle %0d has a bad CRC", port, obs.cycle));
      return;
    end

    for (int i = 0; i < NUM_POSITIONS; i++) begin
      if (obs.cmds[i].code == CODE_NONE) continue;
      if (obs.cmds[i].code >= skip_first && int'(obs.cmds[i].code) < int'(skip_first) + skip_count) continue;
      match_command(port, obs, i);
    end

    if (!check_time) return;
    if (obs.kind == DN_TIME) match_time(port, obs);
    else if (hub.time_cycle[port].size() > 0 && hub.time_cycle[port][0] == obs.cycle) begin
      error($sformatf("port %0d: frame %0d at cycle %0d carries kind %0d instead of its time message",
                      port, hub.time_frame[port][0], obs.cycle, obs.kind));
      pop_time(port);
    end
  endfunction

  // Exact exit cycles make a late, early or reordered command a mismatch
  function void match_command(int port, ref_dn_obs_t obs, int pos);
    ref_expect_t item;
    int          found;
    found = -1;
    foreach (hub.expected[port][j]) begin
      item = hub.expected[port][j];
      if (item.earliest > obs.cycle) break;
      if (item.pos == pos && item.cmd == obs.cmds[pos] && item.latest >= obs.cycle) begin
        found = j;
        break;
      end
    end

    if (found < 0) begin
      error($sformatf("port %0d: unexpected command %s in position %0d at cycle %0d",
                      port, cmd_text(obs.cmds[pos]), pos, obs.cycle));
      return;
    end

    item = hub.expected[port][found];
    if (check_fine && obs.fine != item.fine) begin
      error($sformatf("port %0d: fine code %0d at cycle %0d, expected %0d",
                      port, obs.fine, obs.cycle, item.fine));
    end
    if (pos == 0) begin
      matched_pos0  = 1'b1;
      matched_delay = item.earliest - item.base;
    end
    hub.expected[port].delete(found);
    commands_checked++;
  endfunction

  function void match_time(int port, ref_dn_obs_t obs);
    if (hub.time_cycle[port].size() == 0 || hub.time_cycle[port][0] != obs.cycle) begin
      error($sformatf("port %0d: unexpected time message %0h at cycle %0d",
                      port, obs.payload, obs.cycle));
      return;
    end
    if (obs.payload != hub.time_payload[port][0]) begin
      error($sformatf("port %0d: time message %0h at cycle %0d, expected %0h",
                      port, obs.payload, obs.cycle, hub.time_payload[port][0]));
    end
    pop_time(port);
    times_checked++;
  endfunction

  // ===========================================================================
  // Upstream status at the pins
  // ===========================================================================

  function void observe_up(longint cycle, logic [7:0] almost_full, logic [7:0] error_bits);
    logic [7:0] want_af;
    logic [7:0] want_error;
    want_af    = hub.upstream_almost_full(cycle);
    want_error = hub.upstream_error(cycle);
    upstream_checked++;
    if ((almost_full & hub.domain_bits) != want_af) begin
      error($sformatf("upstream frame at cycle %0d: almost-full %02h, expected %02h",
                      cycle, almost_full, want_af));
    end
    if ((error_bits & hub.domain_bits) != want_error) begin
      error($sformatf("upstream frame at cycle %0d: error %02h, expected %02h",
                      cycle, error_bits, want_error));
    end
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================

  // Every prediction due before the last observed cycle must have been seen
  function int final_check(longint last_cycle);
    for (int p = 0; p < hub.num_ports; p++) retire(p, last_cycle + 1);
    $display("%s: %0d frames, %0d commands, %0d time messages, %0d upstream frames checked, %0d errors",
             name, frames_seen, commands_checked, times_checked, upstream_checked, errors);
    return errors;
  endfunction

endclass
