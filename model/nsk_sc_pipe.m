-- =============================================================================
-- nsk_sc_pipe.m : reply buffer pipeline, cycle by cycle
-- =============================================================================

-- =============================================================================
-- Sizes
-- =============================================================================

const
  NUM_PORTS   : 2;
  NUM_DOMAINS : 2;
  NUM_ENTRIES : 2;       -- request pool
  NUM_CELLS   : 5;       -- one dummy tail per domain, then MIN_CELLS each and the pool
  MIN_CELLS   : 1;
  POOL_CELLS  : 1;
  MAX_WORDS   : 2;       -- block read length
  MAX_REQS    : 2;
  WINDOW      : 2;       -- staging entries per port
  SLOT_PERIOD : 2;       -- cycles between write slots of a port

  -- Start a staging read while a read is in flight, as long as the output
  -- register is empty or taken in that cycle
  EARLY_READ  : false;

type
  port_t  : 0 .. NUM_PORTS - 1;
  dom_t   : 0 .. NUM_DOMAINS - 1;
  ent_t   : 0 .. NUM_ENTRIES - 1;
  cell_t  : 0 .. NUM_CELLS - 1;
  req_t   : 1 .. MAX_REQS;
  reqn_t  : 0 .. MAX_REQS;
  word_t  : 0 .. MAX_WORDS;
  small_t : 0 .. 7;

  estate_t : enum { E_FREE, E_WAIT, E_SENT, E_FAIL };

  entry_t : record
    state  : estate_t;
    req    : req_t;
    dom    : dom_t;
    port   : port_t;
    words  : word_t;     -- replies still expected
  end;

  -- Contents of a cell: which reply of which request
  reply_t : record
    req    : req_t;
    word   : word_t;
    last   : boolean;
  end;

  cell_rec_t : record
    reply  : reply_t;
    next   : cell_t;
  end;

  list_t : record
    head   : cell_t;
    tail   : cell_t;
    count  : 0 .. NUM_CELLS;
  end;

  -- Write stage register
  wstage_t : record
    valid   : boolean;
    dom     : dom_t;
    reply   : reply_t;
    release : word_t;    -- reserved cells no longer needed
  end;

  stage_t : record
    valid  : boolean;
    ent    : ent_t;
    reply  : reply_t;
  end;

  -- Staging row, or the output register of the group with its port
  row_t : record
    ent    : ent_t;
    reply  : reply_t;
  end;

  out_t : record
    valid  : boolean;
    port   : port_t;
    ent    : ent_t;
    reply  : reply_t;
  end;

var
  ent        : array [ent_t] of entry_t;
  issued     : reqn_t;
  next_word  : array [req_t] of word_t;   -- endpoint: next word to answer
  seen_word  : array [req_t] of word_t;   -- upstream: words delivered
  req_words  : array [req_t] of word_t;
  min_used   : array [dom_t] of 0 .. MIN_CELLS;
  pool_used  : array [dom_t] of 0 .. POOL_CELLS;
  outstand   : array [port_t] of boolean; -- quota 1
  hold       : array [port_t] of stage_t;
  rows       : array [port_t] of record q : array [0 .. WINDOW - 1] of row_t; n : 0 .. WINDOW; end;
  taken      : array [port_t] of 0 .. WINDOW;
  pace       : array [port_t] of 0 .. SLOT_PERIOD;
  slot       : 0 .. SLOT_PERIOD - 1;
  st_read    : out_t;     -- staging read in flight
  st_out     : out_t;
  rr_port    : port_t;
  wst        : wstage_t;
  mem        : array [cell_t] of cell_rec_t;
  free_map   : array [cell_t] of boolean;
  free_cell  : cell_t;
  free_ok    : boolean;
  list       : array [dom_t] of list_t;
  rd_valid   : boolean;   -- read issued last cycle
  rd_dom     : dom_t;
  rd_cell    : cell_t;
  held       : boolean;   -- reply register toward the upstream lane
  held_reply : reply_t;

-- =============================================================================
-- Helpers
-- =============================================================================

function pool_total() : small_t;
var c : small_t;
begin
  c := 0;
  for d : dom_t do c := c + pool_used[d]; endfor;
  return c;
end;

function can_reserve(d : dom_t; n : word_t) : boolean;
begin
  return (MIN_CELLS - min_used[d]) + (POOL_CELLS - pool_total()) >= n;
end;

procedure reserve(d : dom_t; n : word_t);
begin
  for i : 1 .. MAX_WORDS do
    if i <= n then
      if min_used[d] < MIN_CELLS then
        min_used[d] := min_used[d] + 1;
      else
        pool_used[d] := pool_used[d] + 1;
      endif;
    endif;
  endfor;
end;

-- Pool cells go back first
procedure release(d : dom_t; n : word_t);
begin
  for i : 1 .. MAX_WORDS do
    if i <= n then
      if pool_used[d] > 0 then
        pool_used[d] := pool_used[d] - 1;
      else
        assert min_used[d] > 0 "release without a reservation";
        min_used[d] := min_used[d] - 1;
      endif;
    endif;
  endfor;
end;

-- Lowest free cell, as the priority encoder does
function first_free() : cell_t;
begin
  for c : cell_t do
    if free_map[c] then return c; endif;
  endfor;
  return 0;
end;

function any_free() : boolean;
begin
  return exists c : cell_t do free_map[c] endexists;
end;

-- =============================================================================
-- Environment
-- =============================================================================

ruleset p : port_t; d : dom_t; n : 1 .. MAX_WORDS do
  rule "request arrives"
    issued < MAX_REQS & exists e : ent_t do ent[e].state = E_FREE endexists
  ==>
  var e : ent_t; found : boolean;
  begin
    found := false;
    for i : ent_t do
      if !found & ent[i].state = E_FREE then e := i; found := true; endif;
    endfor;
    issued := issued + 1;
    ent[e].state := E_WAIT;
    ent[e].req   := issued;
    ent[e].dom   := d;
    ent[e].port  := p;
    ent[e].words := n;
    req_words[issued] := n;
    next_word[issued] := 0;
    seen_word[issued] := 0;
  end;
endruleset;

-- Admission reserves every reply of the request at once
ruleset e : ent_t do
  rule "admission"
    ent[e].state = E_WAIT & !outstand[ent[e].port] & can_reserve(ent[e].dom, ent[e].words)
  ==>
  begin
    reserve(ent[e].dom, ent[e].words);
    outstand[ent[e].port] := true;
    ent[e].state := E_SENT;
  end;

  -- The port's timer or a link loss: the entry completes through the write stage
  rule "port fails"
    ent[e].state = E_SENT
  ==>
  begin
    ent[e].state := E_FAIL;
    outstand[ent[e].port] := false;
  end;
endruleset;

-- Endpoint reply into the port's holding register, on a credit and at most
-- one per SLOT_PERIOD cycles. Replies of a failed request still arrive and
-- are discarded at lookup.
ruleset p : port_t; r : req_t do
  rule "reply staged"
    pace[p] = 0 & taken[p] < WINDOW & r <= issued & next_word[r] < req_words[r]
    & exists e : ent_t do
        (ent[e].state = E_SENT | ent[e].state = E_FAIL) & ent[e].req = r & ent[e].port = p
      endexists
  ==>
  var e : ent_t;
  begin
    for i : ent_t do
      if (ent[i].state = E_SENT | ent[i].state = E_FAIL) & ent[i].req = r then e := i; endif;
    endfor;
    assert !hold[p].valid "holding register overwritten";
    hold[p].valid := true;
    hold[p].ent   := e;
    hold[p].reply.req  := r;
    hold[p].reply.word := next_word[r];
    hold[p].reply.last := next_word[r] + 1 = req_words[r];
    next_word[r] := next_word[r] + 1;
    taken[p] := taken[p] + 1;
    pace[p]  := SLOT_PERIOD;
  end;
endruleset;

-- =============================================================================
-- One core cycle of the pipeline
-- =============================================================================

ruleset lane_takes : boolean; first : dom_t do
  rule "cycle"
    true
  ==>
  var
    nw        : wstage_t;
    out_free  : boolean;
    rd_port   : port_t;
    rd_pick   : boolean;
    sp        : port_t;
    fail_e    : ent_t;
    have_fail : boolean;
    e         : ent_t;
    r         : reply_t;
    alloc     : boolean;
    rd_issue  : boolean;
    pick      : dom_t;
    picked    : boolean;
    old_head  : cell_t;
    word_left : word_t;
  begin
    undefine nw;
    nw.valid := false;

    -- Stage A: a completion by the hub first, else the staging output
    -- register with its tag lookup, which updates the entry in this same cycle
    have_fail := false;
    for i : ent_t do
      if !have_fail & ent[i].state = E_FAIL then fail_e := i; have_fail := true; endif;
    endfor;
    if have_fail then
      nw.valid      := true;
      nw.dom        := ent[fail_e].dom;
      nw.reply.req  := ent[fail_e].req;
      nw.reply.word := req_words[ent[fail_e].req] - ent[fail_e].words;
      nw.reply.last := true;
      nw.release    := ent[fail_e].words - 1;
      undefine ent[fail_e];
      ent[fail_e].state := E_FREE;
    elsif st_out.valid then
      sp := st_out.port;
      e  := st_out.ent;
      r  := st_out.reply;
      if ent[e].state = E_SENT & ent[e].req = r.req & ent[e].port = sp then
        assert req_words[r.req] - ent[e].words = r.word "reply word out of order";
        nw.valid   := true;
        nw.dom     := ent[e].dom;
        nw.reply   := r;
        nw.release := 0;
        if r.last then
          outstand[sp] := false;
          undefine ent[e];
          ent[e].state := E_FREE;
        else
          ent[e].words := ent[e].words - 1;
        endif;
      endif;
      taken[sp] := taken[sp] - 1;
      undefine st_out;
      st_out.valid := false;
    endif;

    out_free := !st_out.valid;

    -- Staging read: data from last cycle's read reach the output register
    if st_read.valid then
      assert !st_out.valid "staging output register overwritten";
      st_out := st_read;
    endif;

    -- Staging read: oldest written entry of the next port in round robin,
    -- from rows written before this cycle
    rd_pick := false;
    for k : port_t do
      if !rd_pick & rows[(rr_port + 1 + k) % NUM_PORTS].n > 0 then
        rd_port := (rr_port + 1 + k) % NUM_PORTS;
        rd_pick := true;
      endif;
    endfor;
    if rd_pick & out_free & (EARLY_READ | !st_read.valid) then
      st_read.valid := true;
      st_read.port  := rd_port;
      st_read.ent   := rows[rd_port].q[0].ent;
      st_read.reply := rows[rd_port].q[0].reply;
      for i : 0 .. WINDOW - 2 do
        rows[rd_port].q[i] := rows[rd_port].q[i + 1];
      endfor;
      undefine rows[rd_port].q[WINDOW - 1];
      rows[rd_port].n := rows[rd_port].n - 1;
      rr_port := rd_port;
    else
      undefine st_read;
      st_read.valid := false;
    endif;

    -- Staging write: the holding register of the port whose slot this is
    for p : port_t do
      if p % SLOT_PERIOD = slot & hold[p].valid then
        assert rows[p].n < WINDOW "staging row overwritten";
        rows[p].q[rows[p].n].ent   := hold[p].ent;
        rows[p].q[rows[p].n].reply := hold[p].reply;
        rows[p].n := rows[p].n + 1;
        undefine hold[p];
        hold[p].valid := false;
      endif;
      if pace[p] > 0 then pace[p] := pace[p] - 1; endif;
    endfor;
    slot := (slot + 1) % SLOT_PERIOD;

    -- Stage B: one write into the domain's empty tail cell, new tail from
    -- the prefetched free cell
    alloc := false;
    if wst.valid then
      assert free_ok "no free cell for a reserved reply";
      mem[list[wst.dom].tail].reply := wst.reply;
      mem[list[wst.dom].tail].next  := free_cell;
      list[wst.dom].tail  := free_cell;
      list[wst.dom].count := list[wst.dom].count + 1;
      free_map[free_cell] := false;
      alloc := true;
      release(wst.dom, wst.release);
    endif;

    -- Reader: load the cell read last cycle, free it, release its reservation
    if rd_valid then
      assert !held "reply register overwritten";
      held       := true;
      held_reply := mem[rd_cell].reply;
      old_head   := rd_cell;
      list[rd_dom].head := mem[rd_cell].next;
      free_map[old_head] := true;
      undefine mem[old_head];
      release(rd_dom, 1);
    endif;

    -- Upstream lane takes the held reply
    if held & lane_takes & !rd_valid then
      assert held_reply.word = seen_word[held_reply.req] "reply lost, duplicated or out of order";
      seen_word[held_reply.req] := seen_word[held_reply.req] + 1;
      held := false;
      undefine held_reply;
    endif;

    -- Reader: one read at a time, only in a cycle without a write. The pick
    -- may be any domain with replies, so every order of the RTL's rules is
    -- covered.
    rd_issue := false;
    picked := false;
    for k : dom_t do
      if !picked & list[(first + k) % NUM_DOMAINS].count > 0 then
        pick := (first + k) % NUM_DOMAINS;
        picked := true;
      endif;
    endfor;
    if picked & !held & !rd_valid & !wst.valid then
      rd_issue := true;
      rd_dom   := pick;
      rd_cell  := list[pick].head;
      list[pick].count := list[pick].count - 1;
    endif;
    rd_valid := rd_issue;
    if !rd_issue then undefine rd_dom; undefine rd_cell; endif;

    -- Free-cell prefetch from the updated map
    free_ok := any_free();
    if free_ok then free_cell := first_free(); else undefine free_cell; endif;

    wst := nw;
  end;
endruleset;

-- =============================================================================
-- End of a run
-- =============================================================================

rule "all requests done"
  issued = MAX_REQS
  & forall r : req_t do seen_word[r] = req_words[r] endforall
==>
begin
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate
begin
  undefine ent;
  undefine mem;
  undefine hold;
  undefine rows;
  undefine st_read;
  undefine st_out;
  undefine wst;
  undefine next_word;
  undefine seen_word;
  undefine req_words;
  undefine held_reply;
  undefine rd_dom;
  undefine rd_cell;
  for e : ent_t do ent[e].state := E_FREE; endfor;
  for p : port_t do
    hold[p].valid := false;
    rows[p].n     := 0;
    taken[p]      := 0;
    pace[p]       := 0;
    outstand[p]   := false;
  endfor;
  st_read.valid := false;
  st_out.valid  := false;
  slot    := 0;
  rr_port := NUM_PORTS - 1;
  for d : dom_t do
    min_used[d]  := 0;
    pool_used[d] := 0;
    list[d].head  := d;
    list[d].tail  := d;
    list[d].count := 0;
  endfor;
  for c : cell_t do free_map[c] := c >= NUM_DOMAINS; endfor;
  free_cell := NUM_DOMAINS;
  free_ok   := true;
  wst.valid := false;
  issued    := 0;
  rd_valid  := false;
  held      := false;
end;

-- =============================================================================
-- Properties
-- =============================================================================

function in_list(c : cell_t) : small_t;
var n : small_t; x : cell_t;
begin
  n := 0;
  for d : dom_t do
    x := list[d].head;
    for i : 0 .. NUM_CELLS do
      if i < list[d].count + (rd_valid & rd_dom = d ? 1 : 0) then
        if x = c then n := n + 1; endif;
        x := mem[x].next;
      endif;
    endfor;
    if list[d].tail = c then n := n + 1; endif;
  endfor;
  return n;
end;

invariant "every cell is free, a tail or in exactly one list"
  forall c : cell_t do
    (free_map[c] ? 1 : 0) + in_list(c) = 1
  endforall;

invariant "reserved minimum and pool within bounds"
  pool_total() <= POOL_CELLS
  & forall d : dom_t do min_used[d] <= MIN_CELLS endforall;

function reserved(d : dom_t) : small_t;
var n : small_t;
begin
  n := list[d].count + (rd_valid & rd_dom = d ? 1 : 0);
  if wst.valid & wst.dom = d then n := n + 1 + wst.release; endif;
  for e : ent_t do
    if ent[e].state != E_FREE & ent[e].state != E_WAIT & ent[e].dom = d then
      n := n + ent[e].words;
    endif;
  endfor;
  return n;
end;

invariant "reservations cover every reply held or expected"
  forall d : dom_t do
    min_used[d] + pool_used[d] = reserved(d)
  endforall;

invariant "every taken staging entry is held, in a row or being read"
  forall p : port_t do
    taken[p] = (hold[p].valid ? 1 : 0) + rows[p].n
               + (st_read.valid & st_read.port = p ? 1 : 0)
               + (st_out.valid & st_out.port = p ? 1 : 0)
  endforall;
