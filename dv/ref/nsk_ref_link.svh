// =============================================================================
// nsk_ref_link.svh : reply credits and sequence numbers of one link
// =============================================================================

class nsk_ref_link;

  localparam int COUNT_MODULUS = 64;
  localparam int WINDOW        = 32;
  localparam int SEQ_MODULUS   = 32;

  // A head may leave this many cycles after the reset reached the sender,
  // because it was started before
  localparam int RESET_MARGIN  = 24;

  string         name;
  int            errors;
  int            print_limit;

  // Receiver side, as seen in the frames toward the sender
  int            grant;
  bit            grant_valid;

  // Sender side
  int            sent;
  int            next_seq;
  bit            counting;
  bit            reset_id;
  bit            reset_seen;
  int            base;
  longint        reset_cycle;
  longint        heads;
  longint        heads_in_reset;
  longint        resets;
  longint        acks;
  int            most_ahead;

  function new(string label);
    name        = label;
    errors      = 0;
    print_limit = 20;
    grant       = 0;
    grant_valid = 0;
    sent        = 0;
    next_seq    = 0;
    counting    = 0;
    reset_id    = 0;
    reset_seen  = 0;
    base        = 0;
    reset_cycle = 0;
    heads       = 0;
    heads_in_reset = 0;
    resets      = 0;
    acks        = 0;
    most_ahead  = 0;
  endfunction

  function void error(string text);
    errors++;
    if (errors <= print_limit) $display("ERROR %s: %s", name, text);
  endfunction

  // Credits a grant count gives over a sent count: 1 to 32, else none
  static function int credits(int grant_count, int sent_count);
    int difference;
    difference = (grant_count - sent_count) % COUNT_MODULUS;
    if (difference < 0) difference += COUNT_MODULUS;
    return difference <= WINDOW ? difference : 0;
  endfunction

  // ===========================================================================
  // Events in the order they reach the sender
  // ===========================================================================

  // Grant count of a frame that passed CRC. A conforming receiver never
  // grants more than a window ahead of the replies the sender has started.
  function void grant_seen(int count, longint cycle);
    int ahead;
    grant       = count % COUNT_MODULUS;
    grant_valid = 1;
    if (!counting) return;
    ahead = (grant - sent) % COUNT_MODULUS;
    if (ahead < 0) ahead += COUNT_MODULUS;
    if (ahead > most_ahead && ahead <= WINDOW) most_ahead = ahead;
    if (ahead > WINDOW) error($sformatf("grant %0d is %0d ahead of %0d replies sent at cycle %0d", grant, ahead,
                                        sent, cycle));
  endfunction

  // CREDIT_RESET with the base in its credit field. The first one taken is
  // new whatever its identifier.
  function void reset_seen_at(bit id, int reset_base, longint cycle);
    if (reset_seen && id == reset_id) return;
    reset_seen  = 1;
    reset_id    = id;
    base        = reset_base % COUNT_MODULUS;
    counting    = 0;
    reset_cycle = cycle;
    resets++;
  endfunction

  // CREDIT_ACK from the sender: it counts from the base and numbers from 0
  function void ack_seen(bit id, longint cycle);
    acks++;
    if (!reset_seen) begin
      error($sformatf("CREDIT_ACK %0d at cycle %0d with no CREDIT_RESET taken", id, cycle));
      return;
    end
    if (id != reset_id) error($sformatf("CREDIT_ACK %0d at cycle %0d answers reset %0d", id, cycle, reset_id));
    if (counting) return;
    counting = 1;
    sent     = base;
    next_seq = 0;
  endfunction

  // Reply head sent. Outside a reset it needs a credit from the latest
  // grant and the next sequence number.
  function void head_seen(int seq, longint cycle);
    heads++;
    if (!counting) begin
      if (reset_seen && cycle - reset_cycle <= RESET_MARGIN) begin
        heads_in_reset++;
        return;
      end
      error($sformatf("reply head at cycle %0d during a credit reset or before the first", cycle));
      return;
    end
    if (credits(grant, sent) == 0)
      error($sformatf("reply head at cycle %0d without credit: grant %0d, sent %0d", cycle, grant, sent));
    if (seq != next_seq) error($sformatf("reply head at cycle %0d has sequence %0d, expected %0d", cycle, seq,
                                         next_seq));
    sent     = (sent + 1) % COUNT_MODULUS;
    next_seq = (seq + 1) % SEQ_MODULUS;
  endfunction

  function int final_check();
    $display("%s: %0d reply heads, %0d resets, %0d acks, grant at most %0d ahead, %0d errors", name, heads, resets,
             acks, most_ahead, errors);
    return errors;
  endfunction

endclass

// =============================================================================
// Pool entries or link tags counted per domain
// =============================================================================

// A domain holds its reserved share exactly while it has a request. The
// shared use is every request less one per domain that has one, and a
// domain outside the reserved set takes shared entries only.
class nsk_ref_reserve;

  int     total;
  int     reserved_domains;
  int     held[MAX_DOMAINS];
  longint taken;
  longint refused;

  function new(int entries, int domains);
    total            = entries;
    reserved_domains = domains;
    taken            = 0;
    refused          = 0;
    foreach (held[d]) held[d] = 0;
  endfunction

  function int in_use();
    int count;
    count = 0;
    foreach (held[d]) count += held[d];
    return count;
  endfunction

  function int shared_in_use();
    int count;
    count = 0;
    for (int d = 0; d < MAX_DOMAINS; d++) begin
      if (d < reserved_domains) count += held[d] > 0 ? held[d] - 1 : 0;
      else count += held[d];
    end
    return count;
  endfunction

  function int shared_limit();
    return total > reserved_domains ? total - reserved_domains : 0;
  endfunction

  function bit may_take(int domain);
    if (in_use() >= total) return 0;
    if (domain < reserved_domains && held[domain] == 0) return 1;
    return shared_in_use() < shared_limit();
  endfunction

  function bit take(int domain);
    if (!may_take(domain)) begin
      refused++;
      return 0;
    end
    held[domain]++;
    taken++;
    return 1;
  endfunction

  function void give_back(int domain);
    if (held[domain] > 0) held[domain]--;
  endfunction

endclass
