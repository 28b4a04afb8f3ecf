// =============================================================================
// nsk_ref_sc.svh : slow-control request and reply matching
// =============================================================================

class nsk_ref_sc;

  localparam int     SC_TIMEOUT   = 2;
  localparam int     SC_LINK_DOWN = 3;
  localparam int     SC_PORT_DOWN = 4;
  localparam int     SEQ_MODULUS  = 32;

  string             name;
  int                errors;
  int                print_limit;
  int                num_domains;
  nsk_ref_sc_request outstanding[int];
  int                replies_matched;
  int                requests_done;
  int                requests_ended;
  int                requests_withdrawn;

  // Reply share and latency per domain
  longint            share_start;
  longint            share_stop;
  int                share_count[MAX_DOMAINS];
  nsk_ref_figure     latency[MAX_DOMAINS];

  function new(int domains, string label = "sc");
    name             = label;
    num_domains      = domains;
    errors           = 0;
    print_limit      = 20;
    replies_matched  = 0;
    requests_done    = 0;
    requests_ended   = 0;
    requests_withdrawn = 0;
    share_start      = 0;
    share_stop       = -1;
    for (int d = 0; d < MAX_DOMAINS; d++) begin
      share_count[d] = 0;
      latency[d]     = new($sformatf("reply_latency_dom%0d", d), "frames");
    end
  endfunction

  function void error(string text);
    errors++;
    if (errors <= print_limit) $display("ERROR %s: %s", name, text);
  endfunction

  function int key(int tag, int generation);
    return tag * 4 + generation;
  endfunction

  // Byte address of word n of a READ_BLOCK
  static function logic [31:0] block_address(logic [31:0] base, int word);
    return base + 32'(4 * word);
  endfunction

  // Reply head, alike on every link: tag, generation, sequence number modulo
  // 32, a three-bit status and data [31:24]
  static function void head_fields(logic [21:0] payload, output int tag, output int generation,
                                   output int seq_number, output int status, output logic [31:0] data);
    tag        = int'(payload[21:18]);
    generation = int'(payload[17:16]);
    seq_number = int'(payload[15:11]);
    status     = int'(payload[10:8]);
    data       = {payload[7:0], 24'd0};
  endfunction

  // Reply body: kind 4 to 7 with data [23:22] in the low kind bits
  static function bit is_body(logic [2:0] kind);
    return kind[2];
  endfunction

  static function logic [31:0] body_data(logic [31:0] head_data, logic [2:0] kind, logic [21:0] payload);
    return {head_data[31:24], kind[1:0], payload};
  endfunction

  // Final status of a request on a port that loses a burst of replies in a
  // row while more replies are due. A burst shorter than the window shows as
  // a sequence gap on the next reply and fails the port. A whole window
  // leaves the far end without credit, so the port timer ends it. The window
  // never exceeds SEQ_MODULUS.
  static function int burst_status(int burst, int window);
    return burst < window ? SC_LINK_DOWN : SC_TIMEOUT;
  endfunction

  // Replies a port stages, before its first loss, from reply frames sent in
  // consecutive frames (slow control 5.1 and 5.2). Every frame ends a held
  // head, whether it passed CRC or not, also in a follow window, and the head
  // is kept only when that frame is a body that passed. A failed head is a
  // lost reply, which the next head that passes shows as a sequence gap.
  // loss_seen stays clear when no later frame shows the loss, so that only
  // the port timer ends the request.
  static function int staged_before_loss(bit is_head[$], bit passed[$], output bit loss_seen);
    int staged;
    bit held;
    bit lost;
    staged    = 0;
    held      = 0;
    lost      = 0;
    loss_seen = 0;
    foreach (is_head[i]) begin
      if (held) begin
        held = 0;
        if (!is_head[i] && passed[i]) begin
          staged++;
          continue;
        end
        loss_seen = 1;
        return staged;
      end
      if (is_head[i] && !passed[i]) begin
        lost = 1;
      end else if (is_head[i]) begin
        if (lost) begin
          loss_seen = 1;
          return staged;
        end
        held = 1;
      end
    end
    return staged;
  endfunction

  // Statuses a hub makes when it ends a request early
  static function bit hub_status(int status);
    return status inside {SC_TIMEOUT, SC_LINK_DOWN, SC_PORT_DOWN};
  endfunction

  // ===========================================================================
  // Requests and replies
  // ===========================================================================

  function void expect_request(nsk_ref_sc_request request);
    int k;
    k = key(request.tag, request.generation);
    if (outstanding.exists(k)) begin
      error($sformatf("tag %0d generation %0d reused while outstanding", request.tag, request.generation));
    end
    outstanding[k] = request;
  endfunction

  // Latency counts from the frame in which the request reached the hub,
  // so that queueing in the sender is left out
  function void request_arrived(int tag, int generation, longint frame);
    int k;
    k = key(tag, generation);
    if (!outstanding.exists(k) || outstanding[k].arrived) return;
    outstanding[k].issued  = frame;
    outstanding[k].arrived = 1'b1;
  endfunction

  // A reply must belong to exactly one outstanding request
  function void observe_reply(int tag, int generation, int status, logic [31:0] data, longint frame);
    nsk_ref_sc_request request;
    int                k;
    k = key(tag, generation);
    if (!outstanding.exists(k)) begin
      error($sformatf("reply tag %0d generation %0d status %0d at frame %0d matches no request",
                      tag, generation, status, frame));
      return;
    end

    request = outstanding[k];
    request.replies_seen++;

    // A request allowed to fail may end early, keeping the words before it
    if (request.hub_may_end && hub_status(status)) begin
      request.status.delete();
      request.data.delete();
      request.data_valid.delete();
      replies_matched++;
      outstanding.delete(k);
      requests_ended++;
      return;
    end

    if (request.status.size() == 0) begin
      error($sformatf("reply tag %0d generation %0d has no predicted reply left", tag, generation));
      return;
    end
    if (status != request.status[0]) begin
      error($sformatf("reply tag %0d generation %0d: status %0d, expected %0d",
                      tag, generation, status, request.status[0]));
    end
    if (request.data_valid[0] && data != request.data[0]) begin
      error($sformatf("reply tag %0d generation %0d word %0d: data %08h, expected %08h",
                      tag, generation, request.replies_seen - 1, data, request.data[0]));
    end
    void'(request.status.pop_front());
    void'(request.data.pop_front());
    void'(request.data_valid.pop_front());
    replies_matched++;

    latency[request.domain].add(real'(frame - request.issued));
    if (frame >= share_start && (share_stop < share_start || frame < share_stop)) begin
      share_count[request.domain]++;
    end

    if (request.status.size() == 0) begin
      outstanding.delete(k);
      requests_done++;
    end
  endfunction

  // A request the parent gave up before the hub answered it. The hub drops
  // it on the parent's credit reset, so no final reply is due.
  function void withdraw(int tag, int generation);
    int k;
    k = key(tag, generation);
    if (!outstanding.exists(k)) return;
    outstanding.delete(k);
    requests_withdrawn++;
  endfunction

  // ===========================================================================
  // Figures
  // ===========================================================================

  function void share_window(longint start, longint stop);
    share_start = start;
    share_stop  = stop;
    for (int d = 0; d < MAX_DOMAINS; d++) share_count[d] = 0;
  endfunction

  // Largest deviation of a domain's reply share from its weight, in percent
  // of that weight
  function real share_deviation(int weight[MAX_DOMAINS], output int worst_domain);
    int  total;
    int  weight_sum;
    real share;
    real target;
    real deviation;
    real worst;
    total      = 0;
    weight_sum = 0;
    worst      = 0.0;
    worst_domain = -1;
    for (int d = 0; d < num_domains; d++) begin
      total      += share_count[d];
      weight_sum += weight[d];
    end
    if (total == 0 || weight_sum == 0) return 100.0;
    for (int d = 0; d < num_domains; d++) begin
      share     = real'(share_count[d]) / total;
      target    = real'(weight[d]) / weight_sum;
      deviation = 100.0 * (share - target) / target;
      if (deviation < 0) deviation = -deviation;
      if (deviation > worst) begin
        worst        = deviation;
        worst_domain = d;
      end
    end
    return worst;
  endfunction

  // Every request must be answered by the end
  function int final_check();
    foreach (outstanding[k]) begin
      error($sformatf("request tag %0d generation %0d of domain %0d issued at frame %0d has %0d replies missing",
                      outstanding[k].tag, outstanding[k].generation, outstanding[k].domain,
                      outstanding[k].issued, outstanding[k].status.size()));
    end
    $display("%s: %0d replies matched, %0d requests complete, %0d ended by the hub, %0d withdrawn, %0d errors",
             name, replies_matched, requests_done, requests_ended, requests_withdrawn, errors);
    return errors;
  endfunction

endclass
