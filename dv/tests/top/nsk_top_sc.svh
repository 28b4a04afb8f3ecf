// =============================================================================
// nsk_top_sc.svh : slow-control requests to endpoints and to the hub
// =============================================================================

class nsk_top_sc extends nsk_top_base;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc");
  endfunction

  // Sends when the parent has a free tag, waiting otherwise
  task send(int hop0, int hop1, int domain, int op, logic [31:0] addr, logic [31:0] data,
            output bit sent);
    int waited;
    waited = 0;
    sent   = 0;
    while (!sent && waited < 20000) begin
      sent = sc_request(hop0, hop1, domain, op, addr, data) >= 0;
      if (!sent) env.wait_cycles(8);
      waited += 8;
    end
  endtask

  function int outstanding_total();
    int total;
    total = 0;
    for (int d = 0; d < env.num_domains; d++) total += sc_outstanding(d);
    return total;
  endfunction

  virtual task run();
    bit ok;
    int port;
    int requests;
    int waited;
    bit sent;
    longint seen;
    requests = plusarg_int("requests", 300);
    bring_up(ok);
    if (!ok) return;
    bench.expect_commands = 0;

    // Every kind of request, to random ports of every domain
    for (int n = 0; n < requests; n++) begin
      port = $urandom_range(env.num_ports - 1, 0);
      case ($urandom_range(9, 0))
        0:       send(63, 63, port % env.num_domains, OP_READ, 32'h0, 32'h0, sent);
        1:       send(63, 63, port % env.num_domains, OP_READ, 32'h2, 32'h0, sent);
        2:       send(env.num_ports + $urandom_range(62 - env.num_ports, 0), 63, port % env.num_domains,
                      OP_READ, 32'($urandom), 32'h0, sent);
        3:       send(port, 63, port % env.num_domains, OP_READ_BLOCK, 32'h1000 * port,
                      32'($urandom_range(15, 0)), sent);
        4:       send(port, 5, port % env.num_domains, OP_READ, 32'h40, 32'h0, sent);
        default: send(port, 63, port % env.num_domains, OP_READ, 32'h100 + 32'($urandom_range(255, 0)),
                      32'h0, sent);
      endcase
      if (!check(sent, $sformatf("parent found a free tag for request %0d within 20000 cycles", n))) break;
      env.wait_cycles($urandom_range(8, 0));
    end

    // Every request must have completed before the checks close
    waited = 0;
    while (outstanding_total() > 0 && waited < 100000) begin
      env.wait_cycles(100);
      waited += 100;
    end
    finish_checks();
    seen = 0;
    foreach (env.endpoints[p]) seen += env.endpoints[p].requests_seen;
    note($sformatf("%s: %0d requests sent, %0d reached endpoints, %0d replies at the parent",
                   name, env.parent.next_request, seen, env.parent.replies));
    void'(check(env.parent.unmatched_replies == 0,
                $sformatf("%0d replies the parent could not match", env.parent.unmatched_replies)));
  endtask

endclass
