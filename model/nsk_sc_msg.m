-- =============================================================================
-- nsk_sc_msg.m : slow-control link protocol, message level
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  NUM_PORTS     : 1;       -- links share only the cell accounting
  NUM_DOMAINS   : 2;
  RESERVED_TAGS : 1;       -- link tag share reserved per domain
  SHARED_TAGS   : 1;
  NUM_TAGS      : NUM_DOMAINS * RESERVED_TAGS + SHARED_TAGS;
  MIN_CELLS     : 1;       -- reserved cells per domain
  POOL_CELLS    : 1;       -- shared pool
  WINDOW        : 2;       -- staging entries per port
  CREDIT_MOD    : 4;       -- grant count modulus, twice the window
  SEQ_MOD       : 2;       -- sequence modulus, equal to the window
  MAX_KEEP      : 1;       -- credits a far end may leave unused
  MAX_WORDS     : 2;       -- words of a block read
  GEN_MOD       : 4;
  MAX_REQS      : 2;       -- requests issued in one run
  CHAN_DEPTH    : 2;       -- frames in flight per direction
  PEND_DEPTH    : 2;       -- requests held by the sender, at least MAX_REQS
  MAX_LOSSES    : 1;       -- link losses in one run, all ports
  MAX_DROPS     : 3;       -- frames lost to CRC errors in one run, the window plus one
  MAX_DN_DROPS  : 1;       -- of them downstream
  MAX_TIMEOUTS  : 0;       -- early timeouts in one run, only in a burst

  -- Protocol variants, all false for the specified protocol
  LITERAL_RESET    : false; -- zero the sent count and the grant on the ack
  NO_FLUSH         : false; -- sender keeps unanswered requests across a reset
  SENT_PLUS_WINDOW : false; -- sender takes the base plus the window on a reset

type
  port_t   : 0 .. NUM_PORTS - 1;
  dom_t    : 0 .. NUM_DOMAINS - 1;
  tag_t    : 0 .. NUM_TAGS - 1;
  credit_t : 0 .. CREDIT_MOD - 1;
  seq_t    : 0 .. SEQ_MOD - 1;
  gen_t    : 0 .. GEN_MOD - 1;
  req_t    : 1 .. MAX_REQS;
  word_t   : 0 .. MAX_WORDS - 1;
  words_t  : 1 .. MAX_WORDS;
  reqn_t   : 0 .. MAX_REQS;
  count_t  : 0 .. 7;

  status_t : enum { ST_OK, ST_TIMEOUT, ST_LINK_DOWN };
  dkind_t  : enum { DN_REQ, DN_RESET, DN_IDLE };
  ukind_t  : enum { UP_REPLY, UP_ACK };
  mode_t   : enum { M_NORMAL, M_RESETTING };
  rstate_t : enum { R_UNISSUED, R_WAITING, R_SENT, R_BUFFERED, R_DONE };

  -- Every downstream frame carries the grant count
  dn_msg_t : record
    kind   : dkind_t;
    credit : credit_t;
    req    : req_t;
    tag    : tag_t;
    gen    : gen_t;
    words  : words_t;
    rid    : boolean;
  end;

  up_msg_t : record
    kind   : ukind_t;
    req    : req_t;
    tag    : tag_t;
    gen    : gen_t;
    seq    : seq_t;
    rid    : boolean;
    word   : word_t;     -- position in its block read, not sent on the link
    last   : boolean;    -- status other than ST_OK_MORE
  end;

  pend_t : record
    req    : req_t;
    tag    : tag_t;
    gen    : gen_t;
    words  : words_t;
    word   : word_t;     -- next word to send
  end;

  slot_t : record
    valid  : boolean;
    req    : req_t;
    word   : word_t;     -- next word the list expects
  end;

  -- Receiver of replies: the hub side of a port
  recv_t : record
    gen      : gen_t;
    slot     : array [tag_t] of slot_t;
    freed    : credit_t;
    expect   : seq_t;
    mode     : mode_t;
    rid      : boolean;
    base     : credit_t;      -- grant count frozen by a reset
    stage    : array [0 .. WINDOW - 1] of up_msg_t;
    occ      : 0 .. WINDOW;
    uncount  : 0 .. WINDOW;   -- literal variant: entries not to be counted
    down     : boolean;
  end;

  -- Sender of replies: the endpoint side of a port
  send_t : record
    sent     : credit_t;
    seen     : credit_t;      -- last grant count received
    keep     : 0 .. MAX_KEEP;
    seq      : seq_t;
    pend     : array [0 .. PEND_DEPTH - 1] of pend_t;
    npend    : 0 .. PEND_DEPTH;
    last_rid : boolean;
    ack_due  : boolean;
  end;

  req_info_t : record
    state  : rstate_t;
    port   : port_t;
    dom    : dom_t;
    words  : words_t;
    status : status_t;
    pool   : boolean;   -- cell taken from the shared pool
  end;

var
  recv      : array [port_t] of recv_t;
  send      : array [port_t] of send_t;
  dn        : array [port_t] of record q : array [0 .. CHAN_DEPTH - 1] of dn_msg_t; n : 0 .. CHAN_DEPTH; end;
  up        : array [port_t] of record q : array [0 .. CHAN_DEPTH - 1] of up_msg_t; n : 0 .. CHAN_DEPTH; end;
  reqs      : array [req_t] of req_info_t;
  issued    : reqn_t;
  min_used  : array [dom_t] of 0 .. MIN_CELLS;
  drops     : 0 .. MAX_DROPS;
  losses    : 0 .. MAX_LOSSES;
  timeouts  : 0 .. MAX_TIMEOUTS;
  pool_used : 0 .. POOL_CELLS;

-- =============================================================================
-- Helpers
-- =============================================================================

function outstanding(p : port_t) : count_t;
var c : count_t;
begin
  c := 0;
  for t : tag_t do
    if recv[p].slot[t].valid then c := c + 1; endif;
  endfor;
  return c;
end;

function dom_outstanding(p : port_t; d : dom_t) : count_t;
var c : count_t;
begin
  c := 0;
  for t : tag_t do
    if recv[p].slot[t].valid then
      if reqs[recv[p].slot[t].req].dom = d then c := c + 1; endif;
    endif;
  endfor;
  return c;
end;

-- Tags are not marked. A domain with a request outstanding holds its
-- reserved share, and every further request of it counts as shared.
function shared_in_use(p : port_t) : count_t;
var c : count_t;
begin
  c := 0;
  for d : dom_t do
    if dom_outstanding(p, d) > RESERVED_TAGS then
      c := c + dom_outstanding(p, d) - RESERVED_TAGS;
    endif;
  endfor;
  return c;
end;

function tag_allowed(p : port_t; d : dom_t) : boolean;
begin
  return dom_outstanding(p, d) < RESERVED_TAGS | shared_in_use(p) < SHARED_TAGS;
end;

function free_tag(p : port_t) : count_t;
begin
  for t : tag_t do
    if !recv[p].slot[t].valid then return t; endif;
  endfor;
  return NUM_TAGS;
end;

function credit_sub(a : credit_t; b : credit_t) : credit_t;
begin
  return (a + CREDIT_MOD - b) % CREDIT_MOD;
end;

-- Grant count carried by the frames the receiver sends now
function credit_tx(p : port_t) : credit_t;
begin
  if recv[p].mode = M_RESETTING then return recv[p].base; endif;
  return (recv[p].freed + WINDOW) % CREDIT_MOD;
end;

-- A difference above the window grants nothing. The far end may leave some
-- of its credits unused.
function may_send(p : port_t) : boolean;
var d : credit_t;
begin
  d := credit_sub(send[p].seen, send[p].sent);
  return d > send[p].keep & d <= WINDOW;
end;

function cells_held(d : dom_t; pool : boolean) : count_t;
var c : count_t;
begin
  c := 0;
  for r : req_t do
    if (reqs[r].state = R_SENT | reqs[r].state = R_BUFFERED)
       & reqs[r].dom = d & reqs[r].pool = pool then
      c := c + 1;
    endif;
  endfor;
  return c;
end;

function silent(p : port_t) : boolean;
begin
  return dn[p].n = 0 & up[p].n = 0 & recv[p].occ = 0 & !send[p].ack_due
         & (send[p].npend = 0 | !may_send(p));
end;

procedure dn_push(p : port_t; kind : dkind_t; req : req_t; tag : tag_t; gen : gen_t);
var m : dn_msg_t;
begin
  undefine m;
  m.kind   := kind;
  m.credit := credit_tx(p);
  m.rid    := recv[p].rid;
  if kind = DN_REQ then
    m.req   := req;
    m.tag   := tag;
    m.gen   := gen;
    m.words := reqs[req].words;
  endif;
  dn[p].q[dn[p].n] := m;
  dn[p].n := dn[p].n + 1;
end;

procedure dn_pop(p : port_t);
begin
  for i : 0 .. CHAN_DEPTH - 2 do
    dn[p].q[i] := dn[p].q[i + 1];
  endfor;
  undefine dn[p].q[CHAN_DEPTH - 1];
  dn[p].n := dn[p].n - 1;
end;

procedure up_pop(p : port_t);
begin
  for i : 0 .. CHAN_DEPTH - 2 do
    up[p].q[i] := up[p].q[i + 1];
  endfor;
  undefine up[p].q[CHAN_DEPTH - 1];
  up[p].n := up[p].n - 1;
end;

-- Reply cell written: the request joins its domain's reply list
procedure complete(r : req_t; st : status_t);
begin
  assert reqs[r].state = R_SENT "completion of a request not outstanding";
  reqs[r].state  := R_BUFFERED;
  reqs[r].status := st;
end;

-- Staging entry freed: counted unless a reset is in progress
procedure stage_free(p : port_t);
begin
  for i : 0 .. WINDOW - 2 do
    recv[p].stage[i] := recv[p].stage[i + 1];
  endfor;
  undefine recv[p].stage[WINDOW - 1];
  recv[p].occ := recv[p].occ - 1;
  if recv[p].uncount > 0 then
    recv[p].uncount := recv[p].uncount - 1;
  elsif recv[p].mode = M_NORMAL then
    recv[p].freed := (recv[p].freed + 1) % CREDIT_MOD;
  endif;
end;

-- Timeout or link loss: complete every outstanding request, step generation
procedure fail_port(p : port_t; st : status_t);
begin
  for t : tag_t do
    if recv[p].slot[t].valid then
      complete(recv[p].slot[t].req, st);
      undefine recv[p].slot[t];
      recv[p].slot[t].valid := false;
    endif;
  endfor;
  recv[p].gen := (recv[p].gen + 1) % GEN_MOD;
end;

procedure start_reset(p : port_t);
begin
  -- A second cause during a reset joins the reset already in progress
  if recv[p].mode = M_NORMAL then
    recv[p].base := credit_tx(p);
    recv[p].rid  := !recv[p].rid;
  endif;
  recv[p].mode := M_RESETTING;
  undefine recv[p].expect;
end;

-- =============================================================================
-- Requests from upstream and admission
-- =============================================================================

-- The domains are symmetric, so the first request is always from domain 0
ruleset p : port_t; d : dom_t; w : words_t do
  rule "issue request"
    issued < MAX_REQS & (issued > 0 | d = 0)
  ==>
  begin
    issued := issued + 1;
    reqs[issued].state := R_WAITING;
    reqs[issued].port  := p;
    reqs[issued].dom   := d;
    reqs[issued].words := w;
  end;
endruleset;

-- Admission takes a reply cell first, then a link tag, then sends. Requests of
-- one domain are admitted in arrival order, so a domain whose tags are all in
-- use blocks only itself.
ruleset r : req_t do
  rule "admit and send request"
    reqs[r].state = R_WAITING
    & forall q : req_t do (q < r & reqs[q].state = R_WAITING) -> reqs[q].dom != reqs[r].dom endforall
    & (min_used[reqs[r].dom] < MIN_CELLS | pool_used < POOL_CELLS)
    & tag_allowed(reqs[r].port, reqs[r].dom)
    & recv[reqs[r].port].mode = M_NORMAL
    & !recv[reqs[r].port].down
    & dn[reqs[r].port].n < CHAN_DEPTH
  ==>
  var p : port_t; t : tag_t;
  begin
    p := reqs[r].port;
    assert free_tag(p) < NUM_TAGS "no free tag within the quota";
    t := free_tag(p);
    if min_used[reqs[r].dom] < MIN_CELLS then
      min_used[reqs[r].dom] := min_used[reqs[r].dom] + 1;
      reqs[r].pool := false;
    else
      pool_used := pool_used + 1;
      reqs[r].pool := true;
    endif;
    reqs[r].state := R_SENT;
    recv[p].slot[t].valid := true;
    recv[p].slot[t].req   := r;
    recv[p].slot[t].word  := 0;
    dn_push(p, DN_REQ, r, t, recv[p].gen);
  end;
endruleset;

-- Reply leaves upstream, its cell is released to where it came from. Clear
-- the record, or finished requests that differ only in status split states.
ruleset r : req_t do
  rule "send reply upstream"
    reqs[r].state = R_BUFFERED
  ==>
  begin
    if reqs[r].pool then
      pool_used := pool_used - 1;
    else
      min_used[reqs[r].dom] := min_used[reqs[r].dom] - 1;
    endif;
    undefine reqs[r];
    reqs[r].state := R_DONE;
  end;
endruleset;

-- =============================================================================
-- Receiver of replies
-- =============================================================================

ruleset p : port_t do

  rule "idle frame carries grant count"
    dn[p].n = 0 & !recv[p].down & send[p].seen != credit_tx(p)
  ==>
  begin
    dn_push(p, DN_IDLE, 1, 0, 0);
  end;

  -- A port that can make no more progress always times out. An early
  -- timeout (none in the shipped sizes) comes only after a lost frame while
  -- the far end still has replies to send, so that it lands in a burst.
  rule "timeout"
    (silent(p) | (timeouts < MAX_TIMEOUTS & drops > 0 & (up[p].n > 0 | send[p].npend > 0)))
    & outstanding(p) > 0 & recv[p].mode = M_NORMAL & !recv[p].down
  ==>
  begin
    if !silent(p) then timeouts := timeouts + 1; endif;
    fail_port(p, ST_TIMEOUT);
    start_reset(p);
  end;

  rule "credit reset sent or retried"
    recv[p].mode = M_RESETTING & !recv[p].down & dn[p].n < CHAN_DEPTH
    & forall i : 0 .. CHAN_DEPTH - 1 do
        i < dn[p].n -> dn[p].q[i].kind != DN_RESET
      endforall
  ==>
  begin
    dn_push(p, DN_RESET, 1, 0, 0);
  end;

  rule "link loss"
    !recv[p].down & losses < MAX_LOSSES
  ==>
  begin
    losses := losses + 1;
    recv[p].down := true;
    fail_port(p, ST_LINK_DOWN);
    while up[p].n > 0 do up_pop(p); endwhile;
  end;

  rule "relock"
    recv[p].down
  ==>
  begin
    recv[p].down := false;
    start_reset(p);
  end;

  rule "reply or ack received"
    up[p].n > 0 & !recv[p].down
  ==>
  var m : up_msg_t; gap : seq_t;
  begin
    m := up[p].q[0];
    up_pop(p);
    if m.kind = UP_ACK then
      if recv[p].mode = M_RESETTING & m.rid = recv[p].rid then
        recv[p].mode   := M_NORMAL;
        recv[p].expect := 0;
        if LITERAL_RESET then
          recv[p].freed   := 0;
          recv[p].uncount := recv[p].occ;
        else
          recv[p].freed := (recv[p].base + CREDIT_MOD - recv[p].occ) % CREDIT_MOD;
        endif;
        undefine recv[p].base;
      endif;
    else
      -- Sequence gap: the missing replies were lost, their entries are
      -- free, and the port fails like a link loss
      if recv[p].mode = M_NORMAL then
        gap := (m.seq + SEQ_MOD - recv[p].expect) % SEQ_MOD;
        recv[p].freed  := (recv[p].freed + gap) % CREDIT_MOD;
        recv[p].expect := (m.seq + 1) % SEQ_MOD;
        if gap != 0 then
          fail_port(p, ST_LINK_DOWN);
          start_reset(p);
        endif;
      endif;
      assert recv[p].occ < WINDOW "reply staging overflow";
      recv[p].stage[recv[p].occ] := m;
      recv[p].occ := recv[p].occ + 1;
    endif;
  end;

  -- Staged reply written to the buffer when its tag and generation match
  rule "staged reply written or discarded"
    recv[p].occ > 0
  ==>
  var m : up_msg_t;
  begin
    m := recv[p].stage[0];
    if recv[p].slot[m.tag].valid & m.gen = recv[p].gen then
      assert recv[p].slot[m.tag].req = m.req "reply matched to the wrong request";
      assert recv[p].slot[m.tag].word = m.word "block-read word at the wrong place";
      if m.last then
        complete(m.req, ST_OK);
        undefine recv[p].slot[m.tag];
        recv[p].slot[m.tag].valid := false;
      else
        recv[p].slot[m.tag].word := recv[p].slot[m.tag].word + 1;
      endif;
    endif;
    stage_free(p);
  end;

endruleset;

-- =============================================================================
-- Sender of replies
-- =============================================================================

ruleset p : port_t do

  rule "request or reset received"
    dn[p].n > 0
  ==>
  var m : dn_msg_t;
  begin
    m := dn[p].q[0];
    dn_pop(p);
    if m.kind = DN_RESET then
      if m.rid != send[p].last_rid then
        send[p].last_rid := m.rid;
        if LITERAL_RESET then
          send[p].sent := 0;
        elsif SENT_PLUS_WINDOW then
          send[p].sent := (m.credit + WINDOW) % CREDIT_MOD;
        else
          send[p].sent := m.credit;
        endif;
        send[p].seq := 0;
        if !NO_FLUSH then
          undefine send[p].pend;
          send[p].npend := 0;
        endif;
      endif;
      send[p].ack_due := true;
    elsif m.kind = DN_REQ then
      assert send[p].npend < PEND_DEPTH "request beyond the quota";
      send[p].pend[send[p].npend].req := m.req;
      send[p].pend[send[p].npend].tag := m.tag;
      send[p].pend[send[p].npend].gen := m.gen;
      send[p].pend[send[p].npend].words := m.words;
      send[p].pend[send[p].npend].word := 0;
      send[p].npend := send[p].npend + 1;
    endif;
    send[p].seen := m.credit;
  end;

  -- Requests may be answered in any order, the words of a block read in
  -- order. Frames sent while the hub's receiver is down are lost.
  ruleset i : 0 .. PEND_DEPTH - 1 do
    rule "reply sent"
      i < send[p].npend & !send[p].ack_due
      & may_send(p)
      & up[p].n < CHAN_DEPTH
    ==>
    var m : up_msg_t;
    begin
      undefine m;
      m.kind := UP_REPLY;
      m.req  := send[p].pend[i].req;
      m.tag  := send[p].pend[i].tag;
      m.gen  := send[p].pend[i].gen;
      m.seq  := send[p].seq;
      m.word := send[p].pend[i].word;
      m.last := send[p].pend[i].word + 1 = send[p].pend[i].words;
      if !recv[p].down then
        up[p].q[up[p].n] := m;
        up[p].n := up[p].n + 1;
      endif;
      send[p].sent := (send[p].sent + 1) % CREDIT_MOD;
      send[p].seq  := (send[p].seq + 1) % SEQ_MOD;
      if m.last then
        for j : 0 .. PEND_DEPTH - 2 do
          if j >= i then send[p].pend[j] := send[p].pend[j + 1]; endif;
        endfor;
        undefine send[p].pend[PEND_DEPTH - 1];
        send[p].npend := send[p].npend - 1;
      else
        send[p].pend[i].word := send[p].pend[i].word + 1;
      endif;
    end;
  endruleset;

  rule "ack sent"
    send[p].ack_due & up[p].n < CHAN_DEPTH
  ==>
  var m : up_msg_t;
  begin
    undefine m;
    m.kind := UP_ACK;
    m.rid  := send[p].last_rid;
    if !recv[p].down then
      up[p].q[up[p].n] := m;
      up[p].n := up[p].n + 1;
    endif;
    send[p].ack_due := false;
  end;

endruleset;

-- =============================================================================
-- Lossy links
-- =============================================================================

ruleset p : port_t; i : 0 .. CHAN_DEPTH - 1 do
  rule "downstream frame lost"
    i < dn[p].n & drops < MAX_DN_DROPS
  ==>
  begin
    drops := drops + 1;
    for j : 0 .. CHAN_DEPTH - 2 do
      if j >= i then dn[p].q[j] := dn[p].q[j + 1]; endif;
    endfor;
    undefine dn[p].q[CHAN_DEPTH - 1];
    dn[p].n := dn[p].n - 1;
  end;

  rule "upstream frame lost"
    i < up[p].n & drops < MAX_DROPS
  ==>
  begin
    drops := drops + 1;
    for j : 0 .. CHAN_DEPTH - 2 do
      if j >= i then up[p].q[j] := up[p].q[j + 1]; endif;
    endfor;
    undefine up[p].q[CHAN_DEPTH - 1];
    up[p].n := up[p].n - 1;
  end;
endruleset;

-- =============================================================================
-- End of a run
-- =============================================================================

rule "all requests done"
  issued = MAX_REQS
  & forall r : req_t do reqs[r].state = R_DONE endforall
  & forall p : port_t do
      dn[p].n = 0 & up[p].n = 0 & recv[p].occ = 0 & !recv[p].down
      & recv[p].mode = M_NORMAL & send[p].seen = credit_tx(p)
    endforall
==>
begin
end;

-- =============================================================================
-- Start state
-- =============================================================================

ruleset keep : 0 .. MAX_KEEP do
startstate
begin
  undefine recv;
  undefine send;
  undefine dn;
  undefine up;
  undefine reqs;
  for p : port_t do
    recv[p].gen    := 0;
    recv[p].freed  := 0;
    recv[p].expect := 0;
    recv[p].mode   := M_NORMAL;
    recv[p].rid    := false;
    recv[p].occ    := 0;
    recv[p].uncount := 0;
    recv[p].down   := false;
    for t : tag_t do recv[p].slot[t].valid := false; endfor;
    send[p].sent     := 0;
    send[p].seq      := 0;
    send[p].npend    := 0;
    send[p].seen     := WINDOW;
    send[p].keep     := keep;
    send[p].last_rid := false;
    send[p].ack_due  := false;
    dn[p].n := 0;
    up[p].n := 0;
  endfor;
  for r : req_t do reqs[r].state := R_UNISSUED; endfor;
  for d : dom_t do min_used[d] := 0; endfor;
  pool_used := 0;
  issued    := 0;
  drops     := 0;
  timeouts  := 0;
  losses    := 0;
end;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "reserved minimum and pool within bounds"
  pool_used <= POOL_CELLS
  & forall d : dom_t do min_used[d] <= MIN_CELLS endforall;

invariant "every admitted request holds exactly one cell until its reply leaves"
  forall d : dom_t do
    min_used[d] = cells_held(d, false)
  endforall
  & pool_used = cells_held(0, true) + cells_held(1, true);

invariant "no credit leaked when the link is quiet"
  forall p : port_t do
    (dn[p].n = 0 & up[p].n = 0 & recv[p].occ = 0 & !recv[p].down
     & recv[p].mode = M_NORMAL & send[p].seen = credit_tx(p)
     & send[p].npend = 0 & !send[p].ack_due & outstanding(p) = 0)
    -> send[p].sent = recv[p].freed
  endforall;

invariant "shared tags in use within their limit"
  forall p : port_t do
    shared_in_use(p) <= SHARED_TAGS
  endforall;

invariant "far end never holds more than a window of credit"
  forall p : port_t do
    credit_sub(send[p].seen, send[p].sent) <= WINDOW
  endforall;
