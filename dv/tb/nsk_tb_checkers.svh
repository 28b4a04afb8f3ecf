// =============================================================================
// nsk_tb_checkers.svh : hub latency and forwarding checkers
// =============================================================================

// An upstream frame as taken by the hub, waiting for its downstream copies
typedef struct {
  tb_dn_t      fields;
  realtime     r;
  longint      capture;
  longint      rule_capture;
  realtime     phi;
  logic [63:0] ports_seen;
  bit          checked;
} tb_sent_t;

class nsk_tb_forward_check extends nsk_tb_listener;
  int          num_ports;
  int          up_lane;
  bit          enabled;
  bit          check_contents;
  bit          check_every_port;
  bit          allow_local;
  int          expected_latency;
  int          capture_path;

  // Mirror of the hub's domain configuration
  logic [7:0]  port_dmask[];
  bit          port_enabled[];
  logic [7:0]  bcast_accept;

  // Upstream frames by tag code, most recent first
  tb_sent_t    sent[$];
  int          latency_min[];
  int          latency_max[];
  longint      latency_count[];
  longint      latency_bad;
  longint      content_bad;
  longint      missing;
  longint      duplicates;
  longint      unmatched;
  longint      rule_differs;
  realtime     enabled_at;

  function new(int num_ports, int num_domains);
    this.num_ports   = num_ports;
    up_lane          = num_ports;
    enabled          = 0;
    check_contents   = 1;
    check_every_port = 1;
    allow_local      = 0;
    expected_latency = HUB_LATENCY;
    capture_path     = PATH_RULE;
    port_dmask       = new[num_ports];
    port_enabled     = new[num_ports];
    latency_min      = new[num_ports];
    latency_max      = new[num_ports];
    latency_count    = new[num_ports];
    for (int p = 0; p < num_ports; p++) begin
      port_dmask[p]   = 8'(1 << (p % num_domains));
      port_enabled[p] = 1;
    end
    bcast_accept = 8'((1 << num_domains) - 1);
    clear_figures();
  endfunction

  function void clear_figures();
    for (int p = 0; p < num_ports; p++) begin
      latency_min[p]   = 1 << 30;
      latency_max[p]   = -(1 << 30);
      latency_count[p] = 0;
    end
    latency_bad  = 0;
    content_bad  = 0;
    missing      = 0;
    duplicates   = 0;
    unmatched    = 0;
    rule_differs = 0;
  endfunction

  // Forget frames in flight, for example across a reset
  function void flush();
    sent.delete();
  endfunction

  // Starts checking. Frames already in the hub when checking starts have
  // no upstream record, so they are not counted as unmatched.
  function void enable();
    flush();
    enabled    = 1;
    enabled_at = $realtime;
  endfunction

  function tb_cmd_t reduce(tb_cmd_t command, int port);
    tb_cmd_t    result;
    logic [7:0] reach;
    reach  = command.mask == 8'hFF ? bcast_accept : command.mask;
    result = '0;
    if (command.code != CMD_NONE && (reach & port_dmask[port]) != '0) begin
      result.code = command.code;
      result.mask = reach & port_dmask[port];
    end
    return result;
  endfunction

  virtual function void rx_frame(int lane, logic [79:0] frame, realtime r);
    tb_sent_t entry;
    if (!enabled || lane != up_lane) return;
    entry            = '{default: '0};
    entry.fields     = dn_decode(frame);
    entry.r          = r;
    entry.capture    = -1;
    if (entry.fields.fc.code < CMD_GENERIC) return;
    sent.push_front(entry);
    if (sent.size() > 256) void'(sent.pop_back());
  endfunction

  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
    tb_dn_t  fields;
    tb_cmd_t expected;
    int      found;
    int      latency;
    if (!enabled || lane >= num_ports) return;
    fields = dn_decode(frame);
    if (fields.fc.code < CMD_GENERIC) return;

    found = -1;
    foreach (sent[index]) begin
      if (sent[index].fields.fc.code == fields.fc.code) begin
        found = index;
        break;
      end
    end
    if (found < 0) begin
      if ($realtime > enabled_at + 2.0 * HUB_LATENCY * T_CORE) unmatched++;
      return;
    end

    if (sent[found].capture < 0) begin
      sent[found].capture      = capture_cycle(sent[found].r, capture_path);
      sent[found].rule_capture = capture_cycle(sent[found].r, PATH_RULE);
      sent[found].phi          = rise_after(sent[found].r) - sent[found].r;
      if (sent[found].capture != sent[found].rule_capture) rule_differs++;
    end
    latency = int'(cycle - sent[found].capture);
    if (latency > 64 || latency < 0) begin
      unmatched++;
      return;
    end

    if (sent[found].ports_seen[lane]) duplicates++;
    sent[found].ports_seen[lane] = 1'b1;

    if (latency < latency_min[lane]) latency_min[lane] = latency;
    if (latency > latency_max[lane]) latency_max[lane] = latency;
    latency_count[lane]++;
    if (!check(latency == expected_latency,
               $sformatf("port %0d latency %0d cycles, expected %0d (code %02h, phi %0.0f ps)",
                         lane, latency, expected_latency, fields.fc.code, sent[found].phi)))
      latency_bad++;

    if (check_contents) begin
      expected = reduce(sent[found].fields.fc, lane);
      if (expected == '0 && local_command(fields.fc, lane)) expected = fields.fc;
      if (!check(fields.fc == expected,
                 $sformatf("port %0d position 0 %s, expected %s", lane, cmd_text(fields.fc),
                           cmd_text(expected))))
        content_bad++;
      check_shared(lane, sent[found].fields, fields);
    end
  endfunction

  // With allow_local set, a position that upstream left free for a port may
  // carry the hub's own throttle or FIFO clear for the port's domains
  function bit local_command(tb_cmd_t command, int port);
    if (command == '0) return 1;
    return allow_local && command.code >= CMD_THROTTLE_ON && command.code <= CMD_FIFO_CLEAR &&
           command.mask != '0 && (command.mask & ~port_dmask[port]) == '0;
  endfunction

  function void check_shared(int port, tb_dn_t upstream, tb_dn_t downstream);
    tb_cmd_t first;
    tb_cmd_t second;
    bit      ok;
    first  = reduce(dn_command(upstream, 1), port);
    second = reduce(dn_command(upstream, 2), port);
    if (first != '0 || second != '0) begin
      ok = downstream.kind == 3'(DN_CMDS) && dn_command(downstream, 1) == first &&
           dn_command(downstream, 2) == second;
    end else if (upstream.kind == 3'(DN_TIME)) begin
      ok = downstream.kind == 3'(DN_TIME) && downstream.payload == upstream.payload;
    end else begin
      ok = downstream.kind != 3'(DN_CMDS) ||
           (local_command(dn_command(downstream, 1), port) &&
            local_command(dn_command(downstream, 2), port));
    end
    if (!check(ok, $sformatf("port %0d shared slot kind %0d payload %h from upstream kind %0d payload %h",
                             port, downstream.kind, downstream.payload, upstream.kind,
                             upstream.payload)))
      content_bad++;
  endfunction

  // Every frame taken more than a margin ago must have reached every port
  function void expire(logic [63:0] expected_ports);
    logic [63:0] addressed;
    for (int index = sent.size() - 1; index >= 0; index--) begin
      if (sent[index].checked) continue;
      if (sent[index].r > $realtime - 64.0 * T_CORE) continue;
      sent[index].checked = 1;
      if (!check_every_port) continue;
      addressed = '0;
      for (int p = 0; p < num_ports; p++) begin
        if (reduce(sent[index].fields.fc, p) != '0) addressed[p] = 1'b1;
      end
      addressed &= expected_ports;
      if (!check((sent[index].ports_seen & addressed) == addressed,
                 $sformatf("frame code %02h reached ports %h of %h", sent[index].fields.fc.code,
                           sent[index].ports_seen, addressed)))
        missing++;
    end
  endfunction

  function void report(string title);
    $display("%s: port  frames  min  max", title);
    for (int p = 0; p < num_ports; p++) begin
      $display("%s: %4d  %6d  %3d  %3d", title, p, latency_count[p],
               latency_count[p] > 0 ? latency_min[p] : 0, latency_count[p] > 0 ? latency_max[p] : 0);
    end
    $display("%s: %0d bad latencies, %0d bad contents, %0d missing, %0d duplicates, %0d unmatched, %0d captures off the plain rule",
             title, latency_bad, content_bad, missing, duplicates, unmatched, rule_differs);
  endfunction
endclass

// =============================================================================
// Frame log and transmit cadence
// =============================================================================

typedef struct {
  logic [79:0] frame;
  realtime     r;
  longint      cycle;
} tb_logged_t;

class nsk_tb_frame_log extends nsk_tb_listener;
  int          lanes;
  int          depth;
  tb_logged_t  rx_log[][$];
  tb_logged_t  tx_log[][$];

  // Every transmit lane sends one frame every two cycles on a fixed phase
  bit          cadence_check;
  longint      last_tx_cycle[];
  longint      cadence_errors;

  function new(int lanes);
    this.lanes     = lanes;
    depth          = 4096;
    rx_log         = new[lanes];
    tx_log         = new[lanes];
    last_tx_cycle  = new[lanes];
    cadence_check  = 0;
    cadence_errors = 0;
  endfunction

  function void start_cadence();
    foreach (last_tx_cycle[lane]) last_tx_cycle[lane] = -1;
    cadence_check = 1;
  endfunction

  virtual function void rx_frame(int lane, logic [79:0] frame, realtime r);
    rx_log[lane].push_back('{frame, r, 0});
    if (rx_log[lane].size() > depth) void'(rx_log[lane].pop_front());
  endfunction

  virtual function void tx_frame(int lane, logic [79:0] frame, longint cycle);
    tx_log[lane].push_back('{frame, 0.0, cycle});
    if (tx_log[lane].size() > depth) void'(tx_log[lane].pop_front());
    if (cadence_check) begin
      if (last_tx_cycle[lane] >= 0 &&
          !check(cycle - last_tx_cycle[lane] == 2,
                 $sformatf("lane %0d frames at cycles %0d and %0d", lane, last_tx_cycle[lane], cycle)))
        cadence_errors++;
      last_tx_cycle[lane] = cycle;
    end
  endfunction

  // Frames that a lane's input register took after a time, oldest first
  function int rx_after(int lane, realtime t, ref tb_logged_t found[$]);
    found.delete();
    foreach (rx_log[lane][index]) begin
      if (rx_log[lane][index].r > t) found.push_back(rx_log[lane][index]);
    end
    return found.size();
  endfunction

  // Cycle of the first transmitted frame on a lane with the given position-0
  // code at or after a cycle, or -1
  function longint tx_code_cycle(int lane, logic [7:0] code, longint from_cycle);
    foreach (tx_log[lane][index]) begin
      if (tx_log[lane][index].cycle >= from_cycle &&
          dn_decode(tx_log[lane][index].frame).fc.code == code)
        return tx_log[lane][index].cycle;
    end
    return -1;
  endfunction
endclass
