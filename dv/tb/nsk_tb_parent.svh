// =============================================================================
// nsk_tb_parent.svh : parent hub model on the upstream link
// =============================================================================

typedef struct {
  tb_sc_req_t   request;
  bit           done;
  tb_sc_reply_t reply;
  realtime      t_sent;
  realtime      t_done;
  bit           sent;
  longint       sent_frame;
  realtime      t_last_frame;
  bit           ended_here;
  int           completions;
} parent_req_t;

// Reply word taken by the parent, with the request it belongs to
typedef struct {
  int           owner;
  tb_sc_reply_t reply;
} parent_word_t;

typedef struct {
  logic [3:0]  id;
  realtime     t_launch;
  realtime     t_reply;
  logic [17:0] turnaround;
  bit          done;
} parent_echo_t;

class nsk_tb_parent;
  nsk_tb_fiber    to_hub;
  nsk_tb_fiber    from_hub;
  int             num_ports;

  // Transmit timing: word k leaves its serializer at k x T + phase
  realtime        phase;
  realtime        phase_next;
  longint         frame_count;
  bit             time_messages;
  realtime        marker_launch[longint];

  // Frame tagging: a generic code in position 0 of every frame
  bit             tag_frames;
  logic [7:0]     tag_mask;
  int             tag;

  // Contents waiting to be sent
  tb_cmd_t        fc_queue[$];
  tb_cmd_pair_t   cmds_queue[$];
  tb_dn_t         raw_queue[$];
  logic [34:0]    sc_frames[$];
  logic [2:0]     sc_kinds[$];
  int             sc_owners[$];
  int             last_body_owner;
  bit             credit_reset_pending;
  bit             echo_request_pending;
  logic [3:0]     echo_next_id;

  // Receive side
  logic [39:0]    prev_word;
  realtime        prev_edge;
  bit             aligned;
  bit             expect_word1;
  int             bad_frames;
  longint         frames_ok;
  longint         crc_errors;
  tb_up_t         last_status;
  realtime        last_status_time;

  // Slow control, as the requester above the hub
  parent_req_t    requests[int];
  int             next_request;
  int             tag_owner[16];
  logic [1:0]     generation;
  tb_sc_reply_t   head;
  bit             head_valid;
  longint         replies;
  longint         unmatched_replies;
  longint         acks;
  longint         split_replies;
  longint         lost_replies;
  logic [4:0]     expect_seq;
  parent_word_t   words[$];
  bit             keep_words;

  // Link tags toward the hub, counted as the hub counts its pool: one
  // reserved per domain while the domain holds a request, the rest shared
  int             hub_domains;
  int             hub_pool;
  bit             reserve_rule;
  longint         requests_held_most;

  // A final reply frees its tag up to this many frames after it arrived
  int             release_delay;
  int             release_tags[$];
  longint         release_at[$];

  // Reply heads taken as lost to CRC, for bursts on the uplink
  int             drop_heads;
  longint         heads_dropped;

  // Request timeout in frames from the head sent (0 stops the timer)
  longint         timeout_frames;
  longint         timeouts;
  longint         link_downs;
  longint         completed_here;
  longint         double_completions;

  // Credit reset toward the hub
  bit             reset_id;
  bit             counting;
  logic [5:0]     base;
  longint         reset_sent_at;
  longint         reset_messages;
  realtime        reset_times[$];
  realtime        ack_times[$];
  int             reset_repeat;
  bit             reset_on_loss;
  bit             reset_on_relock;
  longint         credit_resets;
  int             orphan_owner[16];
  longint         orphans;
  longint         orphan_replies;
  bit             trace;

  // Reply staging with a programmable window. The grant count is the
  // replies taken and counted lost plus the free entries, modulo 64.
  int             window;
  int             free_delay;
  longint         staged_free_at[$];
  logic [5:0]     grant;
  longint         window_overruns;
  int             staged_most;
  parent_echo_t   echoes[$];

  // Transmit fine code and its series of steps, and the CDR of the receiver
  nsk_tb_cdr      cdr;
  int             fine;
  int             step_size;
  int             step_spacing;
  int             steps_left;
  longint         next_step_frame;
  longint         fine_frames[$];
  int             fine_codes[$];
  realtime        fine_times[$];

  function new(int num_ports, nsk_tb_fiber to_hub, nsk_tb_fiber from_hub);
    this.num_ports     = num_ports;
    this.to_hub        = to_hub;
    this.from_hub      = from_hub;
    phase              = real'($urandom_range(12499, 0));
    phase_next         = phase;
    frame_count        = 48'h2000 * longint'($urandom_range(255, 1)) - 64;
    time_messages      = 1;
    tag_frames         = 0;
    tag_mask           = 8'hFF;
    tag                = 0;
    credit_reset_pending = 0;
    echo_request_pending = 0;
    echo_next_id       = '0;
    aligned            = 0;
    expect_word1       = 0;
    bad_frames         = 0;
    frames_ok          = 0;
    crc_errors         = 0;
    next_request       = 0;
    foreach (tag_owner[index]) tag_owner[index] = -1;
    generation         = '0;
    head_valid         = 0;
    replies            = 0;
    unmatched_replies  = 0;
    acks               = 0;
    split_replies      = 0;
    lost_replies       = 0;
    expect_seq         = '0;
    hub_domains        = 8;
    hub_pool           = 16;
    reserve_rule       = 1;
    requests_held_most = 0;
    release_delay      = 0;
    drop_heads         = 0;
    heads_dropped      = 0;
    reset_messages     = 0;
    reset_id           = 0;
    counting           = 1;
    base               = '0;
    reset_sent_at      = 0;
    reset_repeat       = 256;
    reset_on_loss      = 1;
    reset_on_relock    = 1;
    credit_resets      = 0;
    foreach (orphan_owner[index]) orphan_owner[index] = -1;
    orphans            = 0;
    orphan_replies     = 0;
    trace              = $test$plusargs("sc_trace");
    window             = CREDIT_WINDOW;
    free_delay         = 2;
    grant              = 6'(CREDIT_WINDOW);
    window_overruns    = 0;
    staged_most        = 0;
    keep_words         = 0;
    last_body_owner    = -1;
    timeout_frames     = 16000;
    timeouts           = 0;
    link_downs         = 0;
    completed_here     = 0;
    double_completions = 0;
    init_fine();
  endfunction

  task start();
    fork
      transmit();
      receive();
    join_none
  endtask

  // ===========================================================================
  // Transmit
  // ===========================================================================

  // A phase change takes effect at the next frame and moves the serial
  // stream, as a change of fiber or parent equalization would.
  function void set_phase(realtime new_phase);
    phase_next = new_phase;
  endfunction

  task transmit();
    longint      word_index;
    realtime     t_launch;
    logic [79:0] frame;
    tb_dn_t      fields;
    word_index = longint'($realtime / T_CORE) + 2;
    forever begin
      phase    = phase_next;
      fields   = next_frame();
      frame    = dn_encode(fields);
      step_fine();
      t_launch = real'(word_index) * T_CORE + phase + real'(fine) * T_STEP;
      nsk_tb_board_pll::parent_launch = phase + real'(fine) * T_STEP;
      nsk_tb_board_pll::running       = 1;
      if (time_frame(frame_count)) marker_launch[frame_count] = t_launch;
      if (last_body_owner >= 0) requests[last_body_owner].t_last_frame = t_launch;
      last_body_owner = -1;
      if (fields.kind == 3'(DN_ECHO_REQ) && echoes.size() > 0 && echoes[$].t_launch == 0.0)
        echoes[$].t_launch = t_launch;
      if (t_launch > $realtime) #(t_launch - $realtime);
      to_hub.send(frame[79:40], t_launch);
      #(T_CORE);
      to_hub.send(frame[39:0], t_launch + T_CORE);
      word_index += 2;
    end
  endtask

  function tb_dn_t next_frame();
    tb_dn_t       fields;
    tb_cmd_pair_t pair;
    frame_count++;
    release_staging();
    release_tags_due();
    if (raw_queue.size() > 0) begin
      fields        = raw_queue.pop_front();
      fields.credit = credit_count();
      return fields;
    end
    fields        = dn_idle();
    fields.credit = credit_count();

    // Resend an unanswered reset
    if (!counting && !credit_reset_pending && frame_count - reset_sent_at >= reset_repeat)
      credit_reset_pending = 1;
    check_timer();

    if (fc_queue.size() > 0) begin
      fields.fc = fc_queue.pop_front();
    end else if (tag_frames) begin
      fields.fc.code = CMD_GENERIC + 8'(tag % 240);
      fields.fc.mask = tag_mask;
      tag++;
    end

    if (cmds_queue.size() > 0) begin
      pair           = cmds_queue.pop_front();
      fields.kind    = 3'(DN_CMDS);
      fields.payload = cmds_payload(pair.first, pair.second);
    end else if (time_messages && time_frame(frame_count)) begin
      fields.kind    = 3'(DN_TIME);
      fields.payload = time_payload(frame_count);
    end else if (echo_request_pending) begin
      fields.kind          = 3'(DN_ECHO_REQ);
      fields.payload       = {echo_next_id, 31'd0};
      echo_request_pending = 0;
      echoes.push_back('{echo_next_id, real'(0), real'(0), '0, 0});
      echo_next_id++;
    end else if (credit_reset_pending) begin
      if (counting) start_credit_reset();
      fields.kind          = 3'(DN_CREDIT_RESET);
      fields.payload       = {reset_id, 34'd0};
      fields.credit        = base;
      credit_reset_pending = 0;
      reset_sent_at        = frame_count;
      reset_messages++;
    end else if (sc_frames.size() > 0 && counting) begin
      // Requests wait for the ack, since the hub drops every request that
      // is open when a repeated CREDIT_RESET reaches it first
      fields.kind    = sc_kinds.pop_front();
      fields.payload = sc_frames.pop_front();
      if (int'(fields.kind) == DN_SC_HEAD) request_sent(sc_owners[0]);
      if (int'(fields.kind) == DN_SC_BODY && sc_body_index(fields.payload)) last_body_owner = sc_owners[0];
      void'(sc_owners.pop_front());
    end
    return fields;
  endfunction

  // ===========================================================================
  // Transmit fine code
  // ===========================================================================

  // The fine code delays the parent's serial output in steps of T/256, as
  // the parent's own interpolator would. A change takes effect with the
  // next frame, both of its words, and moves the hub's upstream arrival.
  function void init_fine();
    cdr             = new("parent");
    fine            = 0;
    step_size       = 0;
    step_spacing    = 1;
    steps_left      = 0;
    next_step_frame = 0;
  endfunction

  // A series of steps of size codes (negative for decreases), one every
  // spacing frames from the next frame on
  function void step_series(int size, int spacing, int count);
    step_size       = size;
    step_spacing    = spacing < 1 ? 1 : spacing;
    steps_left      = count;
    next_step_frame = frame_count + 1;
  endfunction

  function bit series_done();
    return steps_left == 0;
  endfunction

  // Test-only jump of any size, from the next frame
  function void force_fine(int code);
    steps_left = 0;
    set_fine(code);
  endfunction

  function void set_fine(int code);
    fine = code;
    fine_frames.push_back(frame_count + 1);
    fine_codes.push_back(code);
    fine_times.push_back($realtime);
  endfunction

  // Called once per frame before its launch time is taken
  function void step_fine();
    if (steps_left == 0 || frame_count < next_step_frame) return;
    fine += step_size;
    fine_frames.push_back(frame_count);
    fine_codes.push_back(fine);
    fine_times.push_back($realtime);
    steps_left--;
    next_step_frame = frame_count + longint'(step_spacing);
  endfunction

  // ===========================================================================
  // Credits toward the hub
  // ===========================================================================

  function logic [5:0] credit_count();
    return counting ? grant : base;
  endfunction

  // The hub drops every request it has not answered, so the parent gives
  // them up here. Their tags stay held as orphans until the ack, because a
  // reply whose head has already left still arrives before it.
  function void start_credit_reset();
    base     = grant;
    counting = 0;
    reset_times.push_back($realtime);
    reset_id = !reset_id;
    credit_resets++;
    if (trace) $display("[%0.3f us] parent: CREDIT_RESET %0d, base %0d", $realtime / 1.0e6, reset_id, base);
    end_outstanding(ST_LINK_DOWN);
    generation++;
    sc_frames.delete();
    sc_kinds.delete();
    sc_owners.delete();
  endfunction

  // Entries still taken at the ack step the grant count when they are freed
  function void credit_ack(bit id);
    acks++;
    ack_times.push_back($realtime);
    if (trace) $display("[%0.3f us] parent: CREDIT_ACK %0d, counting %0d", $realtime / 1.0e6, id, counting);
    if (counting || id != reset_id) return;
    counting   = 1;
    grant      = base + 6'(window) - 6'(staged_free_at.size());
    expect_seq = '0;
    foreach (orphan_owner[index]) orphan_owner[index] = -1;
  endfunction

  // A lost reply fails the link toward the hub at once, as a link loss
  // does, so the words that follow it cannot take the wrong places
  function void reply_lost(int count);
    if (!counting || count == 0) return;
    if (trace) $display("[%0.3f us] parent: %0d replies lost", $realtime / 1.0e6, count);
    lost_replies += count;
    grant += 6'(count);
    if (!reset_on_loss) return;
    end_outstanding(ST_LINK_DOWN);
    credit_reset_pending = 1;
  endfunction

  // ===========================================================================
  // Slow control requests
  // ===========================================================================

  function int send_request(logic [5:0] hop0, logic [5:0] hop1, logic [2:0] domain,
                            logic [3:0] op, logic [31:0] addr, logic [31:0] data);
    tb_sc_req_t request;
    int         free_tag;
    free_tag = -1;
    foreach (tag_owner[index]) begin
      if (free_tag < 0 && tag_owner[index] < 0 && orphan_owner[index] < 0) free_tag = index;
    end
    if (free_tag < 0 || !may_hold(int'(domain))) return -1;
    request            = '{hop0, hop1, domain, 4'(free_tag), generation, op, addr, data};
    tag_owner[free_tag] = next_request;
    requests[next_request] = '{request, 0, '{default: '0}, $realtime, real'(0), 0, 0, real'(0), 0, 0};
    if (requests_held() > requests_held_most) requests_held_most = requests_held();
    repeat (3) sc_owners.push_back(next_request);
    sc_kinds.push_back(3'(DN_SC_HEAD));
    sc_frames.push_back(sc_head_payload(request));
    sc_kinds.push_back(3'(DN_SC_BODY));
    sc_frames.push_back(sc_body0_payload(request));
    sc_kinds.push_back(3'(DN_SC_BODY));
    sc_frames.push_back(sc_body1_payload(request));
    return next_request++;
  endfunction

  // Requests held toward the hub, orphans included, and the domains holding
  // at least one
  function int requests_held();
    int held;
    held = 0;
    foreach (tag_owner[index]) if (tag_owner[index] >= 0 || orphan_owner[index] >= 0) held++;
    return held;
  endfunction

  function int held_owner(int index);
    return tag_owner[index] >= 0 ? tag_owner[index] : orphan_owner[index];
  endfunction

  // Shared entries in use: every request less one per domain that holds
  // one. Domains the hub does not have take shared entries only.
  function int shared_held(output logic [7:0] holding);
    int held;
    int domain;
    held    = 0;
    holding = '0;
    foreach (tag_owner[index]) begin
      if (held_owner(index) < 0) continue;
      held++;
      domain = int'(requests[held_owner(index)].request.domain);
      if (domain < hub_domains) holding[domain] = 1'b1;
    end
    return held - $countones(holding);
  endfunction

  function bit may_hold(int domain);
    logic [7:0] holding;
    int         shared;
    if (requests_held() >= hub_pool) return 0;
    if (!reserve_rule) return 1;
    shared = shared_held(holding);
    if (domain < hub_domains && !holding[domain]) return 1;
    return shared < hub_pool - hub_domains;
  endfunction

  // ===========================================================================
  // Request timer and completions made by the parent
  // ===========================================================================

  function void request_sent(int owner);
    requests[owner].sent       = 1;
    requests[owner].sent_frame = frame_count;
  endfunction

  function bit any_expired();
    int owner;
    foreach (tag_owner[index]) begin
      owner = tag_owner[index];
      if (owner >= 0 && requests[owner].sent && !requests[owner].done &&
          frame_count - requests[owner].sent_frame >= timeout_frames)
        return 1;
    end
    return 0;
  endfunction

  // One expiry ends every open request with ST_TIMEOUT and resets the
  // link's credits, because the hub must drop a request before its tag can
  // be used again
  function void check_timer();
    if (timeout_frames == 0 || !counting || !any_expired()) return;
    if (trace) $display("[%0.3f us] parent: request timer expired", $realtime / 1.0e6);
    end_outstanding(ST_TIMEOUT);
    credit_reset_pending = 1;
  endfunction

  function void complete(int owner, tb_sc_reply_t reply, bit here);
    if (requests[owner].completions > 0) double_completions++;
    requests[owner].completions++;
    requests[owner].done       = 1;
    requests[owner].ended_here = here;
    requests[owner].reply      = reply;
    requests[owner].t_done     = $realtime;
  endfunction

  // Open requests end with a status of the parent's own. Their tags are held
  // as orphans until the ack, because a reply whose head has already left the
  // hub still arrives before it.
  function void end_outstanding(int status);
    tb_sc_reply_t reply;
    foreach (tag_owner[index]) begin
      if (tag_owner[index] < 0) continue;
      if (requests[tag_owner[index]].done) begin
        tag_owner[index] = -1;
        continue;
      end
      reply        = '{default: '0};
      reply.tag    = 4'(index);
      reply.gen    = requests[tag_owner[index]].request.gen;
      reply.status = 4'(status);
      complete(tag_owner[index], reply, 1);
      completed_here++;
      if (status == ST_TIMEOUT) timeouts++;
      else link_downs++;
      orphan_owner[index] = tag_owner[index];
      tag_owner[index]    = -1;
      orphans++;
    end
  endfunction

  // ===========================================================================
  // Receive
  // ===========================================================================

  task receive();
    tb_word_t    word;
    realtime     edge_time;
    logic [79:0] frame;
    bit          word1;
    logic [39:0] data;
    int          unmatched;
    unmatched = 0;
    forever begin
      from_hub.words_in_flight.get(word);
      if (!cdr.take(word, data, edge_time)) continue;
      if (edge_time > $realtime) #(edge_time - $realtime);
      word.data = data;
      hunt(aligned, unmatched);
      frame = {prev_word, word.data};
      word1 = 0;
      if (aligned) begin
        if (expect_word1) begin
          word1 = 1;
          if (frame_ok(frame) && drop_head(up_decode(frame))) begin
            bad_frames = 0;
            crc_errors++;
            frame_failed();
          end else if (frame_ok(frame)) begin
            bad_frames = 0;
            frame_received(up_decode(frame), prev_edge);
          end else begin
            crc_errors++;
            frame_failed();
            if (++bad_frames >= 4) lane_lost();
          end
        end
      end else if (frame_ok(frame)) begin
        aligned = 1;
        word1   = 1;
        if (reset_on_relock) credit_reset_pending = 1;
        frame_received(up_decode(frame), prev_edge);
      end
      expect_word1 = aligned && !word1;
      prev_word    = word.data;
      prev_edge    = edge_time;
    end
  endtask

  // Word aligner of the receiver: after a CDR slip, one bitslip every
  // eight words until the header is back at its fixed position
  function void hunt(bit locked, inout int unmatched);
    if (locked || !cdr.off_boundary()) begin
      unmatched = 0;
      return;
    end
    if (++unmatched >= 8) begin
      cdr.bitslip();
      unmatched = 0;
    end
  endfunction

  // A reply head taken as lost is handled as a frame that failed CRC
  function bit drop_head(tb_up_t fields);
    if (drop_heads == 0 || int'(fields.kind) != UP_REPLY_HEAD) return 0;
    drop_heads--;
    heads_dropped++;
    return 1;
  endfunction

  // Loss of the upstream lane ends every open request, and the credit reset
  // follows when the lane realigns
  function void lane_lost();
    aligned    = 0;
    head_valid = 0;
    if (trace) $display("[%0.3f us] parent: receive lane lost", $realtime / 1.0e6);
    end_outstanding(ST_LINK_DOWN);
  endfunction

  // A held head whose next frame fails CRC is discarded
  function void frame_failed();
    if (!head_valid) return;
    split_replies++;
    head_valid = 0;
    reply_lost(1);
  endfunction

  function void frame_received(tb_up_t fields, realtime t_word0);
    frames_ok++;
    last_status      = fields;
    last_status_time = t_word0;

    // A head without its body in the next frame is one lost reply
    if (head_valid && !is_reply_body(fields.kind)) begin
      split_replies++;
      head_valid = 0;
      reply_lost(1);
    end

    case (int'(fields.kind))
      UP_ECHO_REPLY: begin
        foreach (echoes[index]) begin
          if (!echoes[index].done && echoes[index].id == fields.payload[21:18]) begin
            echoes[index].done       = 1;
            echoes[index].t_reply    = t_word0;
            echoes[index].turnaround = fields.payload[17:0];
            break;
          end
        end
      end
      UP_REPLY_HEAD: begin
        reply_head_fields(fields.payload, head);
        head_valid = 1;
        if (counting && head.seq != expect_seq) begin
          reply_lost(int'(5'(head.seq - expect_seq)));
          if (reset_on_loss) head_valid = 0;
        end
        expect_seq = head.seq + 5'd1;
      end
      UP_CREDIT_ACK: credit_ack(fields.payload[21]);
      default: begin
        if (is_reply_body(fields.kind)) begin
          if (head_valid) begin
            reply_body_fields(fields.kind, fields.payload, head);
            reply_received(head);
          end
          head_valid = 0;
        end
      end
    endcase
  endfunction

  function void reply_received(tb_sc_reply_t reply);
    int owner;
    replies++;
    staged_free_at.push_back(frame_count + free_delay);
    if (staged_free_at.size() > window) window_overruns++;
    if (staged_free_at.size() > staged_most) staged_most = staged_free_at.size();
    if (orphan_owner[reply.tag] >= 0 &&
        requests[orphan_owner[reply.tag]].request.gen == reply.gen) begin
      orphan_replies++;
      return;
    end
    owner = tag_owner[reply.tag];
    if (owner < 0 || requests[owner].request.gen != reply.gen) begin
      unmatched_replies++;
      return;
    end
    if (keep_words) words.push_back('{owner, reply});
    if (reply.status != 4'(ST_OK_MORE)) begin
      complete(owner, reply, 0);
      if (release_delay == 0) begin
        tag_owner[reply.tag] = -1;
      end else begin
        release_tags.push_back(int'(reply.tag));
        release_at.push_back(frame_count + longint'($urandom_range(release_delay, 0)));
      end
    end else begin
      requests[owner].reply  = reply;
      requests[owner].t_done = $realtime;
    end
  endfunction

  function void release_tags_due();
    for (int i = release_tags.size() - 1; i >= 0; i--) begin
      if (release_at[i] > frame_count) continue;
      if (tag_owner[release_tags[i]] >= 0 && requests[tag_owner[release_tags[i]]].done)
        tag_owner[release_tags[i]] = -1;
      release_tags.delete(i);
      release_at.delete(i);
    end
  endfunction

  function void release_staging();
    while (staged_free_at.size() > 0 && staged_free_at[0] <= frame_count) begin
      void'(staged_free_at.pop_front());
      if (counting) grant++;
    end
  endfunction
endclass
