// =============================================================================
// nsk_sc_lost_burst.svh : block reads across bursts of lost replies
// =============================================================================

class nsk_sc_lost_burst extends nsk_sc_base;

  localparam int PORT           = 1;
  localparam int TIMEOUT_CYCLES = 3000;
  localparam int BLOCK_WORDS    = 16;
  localparam int BLOCKS         = 3;

  int            bursts_failed;

  function new(nsk_tb_env environment);
    super.new(environment, "top_sc_lost_burst");
    bursts_failed = 0;
  endfunction

  task wait_started(longint count, longint timeout, output bit ok);
    longint waited;
    waited = 0;
    while (env.endpoints[PORT].replies_started < count && waited < timeout) begin
      env.wait_cycles(1);
      waited++;
    end
    ok = env.endpoints[PORT].replies_started >= count;
  endtask

  // Final statuses of the requests from one index on, as text
  function string finals_from(int first);
    string text;
    text = "";
    for (int i = first; i < all_requests.size(); i++) begin
      text = {text, $sformatf("%s%0d/%0d", text == "" ? "" : " ", all_requests[i].final_status,
                              all_requests[i].replies)};
    end
    return text;
  endfunction

  // Three block reads on the port, and a burst of lost replies that starts
  // at the fourth word of the first one
  task burst_round(int burst);
    nsk_sc_expect item;
    int           first;
    int           model_errors;
    int           failed_before;
    longint       started;
    longint       dropped;
    longint       waited;
    bit           ok;
    int           expected;
    first         = all_requests.size();
    model_errors  = model.errors;
    failed_before = int'(failed);
    dropped       = env.endpoints[PORT].replies_dropped;
    started       = env.endpoints[PORT].replies_started;

    // Reads under the burst
    for (int n = 0; n < BLOCKS; n++) begin
      block_port(PORT, 32'h0100_0000 * 32'(burst) + 32'h1000 * 32'(n), BLOCK_WORDS, item);
      item.hub_may_end = 1;
    end
    wait_started(started + 3, 20000, ok);
    void'(check(ok, $sformatf("burst %0d: the endpoint started three replies", burst)));
    env.endpoints[PORT].drop_replies = burst;

    // A burst longer than the credits left is finished after the credit reset
    waited = 0;
    while (env.endpoints[PORT].drop_replies > 0 && waited < 8 * TIMEOUT_CYCLES && !stalled) begin
      if (open_requests.size() == 0) begin
        read_port(PORT, 32'h0100_0000 * 32'(burst) + 32'h8000 + 32'(4 * waited), item);
        item.hub_may_end = 1;
      end
      env.wait_cycles(20);
      waited += 20;
    end
    void'(check(env.endpoints[PORT].drop_replies == 0,
                $sformatf("burst %0d: %0d replies still to lose", burst, env.endpoints[PORT].drop_replies)));
    env.endpoints[PORT].drop_replies = 0;
    wait_all(8 * TIMEOUT_CYCLES, $sformatf("burst %0d", burst));

    // The port must answer in full again
    block_port(PORT, 32'h0100_0000 * 32'(burst) + 32'h0000_F000, BLOCK_WORDS, item);
    wait_all(4 * TIMEOUT_CYCLES, $sformatf("clean block read after burst %0d", burst));

    note($sformatf("%s: burst %0d, %0d replies lost, final status/replies per request %s, %0d wrong words", name,
                   burst, env.endpoints[PORT].replies_dropped - dropped, finals_from(first),
                   model.errors - model_errors));
    expected = nsk_ref_pkg::nsk_ref_sc::burst_status(burst, env.reply_window);
    void'(check(all_requests[first].final_status == expected && all_requests[first].replies == 4,
                $sformatf("burst %0d: block read ended with status %0d after %0d replies, expected %0d after 3 words",
                          burst, all_requests[first].final_status, all_requests[first].replies, expected)));
    void'(check(model.errors == model_errors, $sformatf("burst %0d: every word at its address", burst)));
    if (int'(failed) != failed_before) bursts_failed++;
  endtask

  virtual task run();
    bit ok;
    bring_up(ok);
    if (!ok) return;
    write_reg(SC_REG_TIMEOUT, 32'(TIMEOUT_CYCLES));
    env.parent.timeout_frames = 4 * TIMEOUT_CYCLES;
    for (int burst = 1; burst <= env.reply_window + 1; burst++) burst_round(burst);
    note($sformatf("%s: window %0d, %0d of %0d bursts failed", name, env.reply_window, bursts_failed,
                   env.reply_window + 1));
    final_report();
  endtask

endclass
