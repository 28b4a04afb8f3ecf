=============================
Slow Control and Reply Merge
=============================

1 Design
========

Slow control travels hop by hop. A request from the parent is held in the
hub's request pool, admitted once a reply cell is reserved for it, and sent on
its downstream port with a link tag and generation of that port. The reply
comes back on the same port, is staged in the port's receive window, matched
to its request by tag and generation, written into the shared reply buffer and
sent upstream in deficit round robin order over the domains. Every request
ends with exactly one final reply to the parent, either the answer of the far
end or a status made by the hub itself.

``nsk_sc_fwd`` owns the request pool, admission, the per-port link state,
timers and generations, and the downstream frames. ``nsk_sc_merge`` owns the
receive staging, the reply credits in both directions, the reply buffer with
its accounting, the fair merge and the upstream frames. The two units meet at
``nsk_sc_alloc_if``.

The build parameters used in this chapter are listed below.

==========================  ===========  ===========
Parameter                   Large build  Small build
==========================  ===========  ===========
Downstream ports            47           11
Domains                     8            4
Reply buffer                2048 x 32    512 x 32
Reply cells (two words)     1024         256
Staging window per port     8            4
Upstream reply window       8            8
Reply sequence modulus      8            8
Upstream pace (reset)       2 frames     2 frames
Request pool                16           16
==========================  ===========  ===========

2 Messages
==========

2.1 Requests
------------

A request takes three downstream frames of the shared slot, SC_HEAD, then
SC_BODY with index 0, then SC_BODY with index 1. Frames of other kinds may
come between them. The payload fields are given below (bit positions of the
37-bit shared payload).

=========  =========  ==================================================
Frame      Bits       Field
=========  =========  ==================================================
SC_HEAD    [36:31]    Hop 0, the port at the receiving hub, 63 for the hub
SC_HEAD    [30:25]    Hop 1
SC_HEAD    [24:22]    Domain
SC_HEAD    [21:18]    Link tag
SC_HEAD    [17:16]    Generation
SC_HEAD    [15:12]    Operation
SC_HEAD    [11:0]     Address [31:20]
SC_BODY 0  [36]       Index, 0
SC_BODY 0  [35:16]    Address [19:0]
SC_BODY 0  [15:0]     Data [31:16]
SC_BODY 1  [36]       Index, 1
SC_BODY 1  [35:20]    Data [15:0]
=========  =========  ==================================================

Only frames that pass CRC are used. A request is assembled from a head and
the two bodies in order. A body out of order, or a new head before the
request is complete, drops the partial request. A lost request is completed
by the parent's own timer.

The operations are READ (code 1), WRITE (code 2) and READ_BLOCK (code 3).
Code 0 and codes 4 to 15 are not defined. READ_BLOCK reads data[3:0] + 1
words (1 to 16) at byte addresses that increase by 4 per word and returns one
reply per word. The
hub forwards every operation unchanged. Requests to the hub itself accept the
three operations and complete any other with ST_BAD_OP.

2.2 Replies
-----------

A reply takes two upstream frames, REPLY_HEAD then REPLY_BODY in the frame
right after it. Nothing may come between them, because a body carries nothing
that ties it to its head. The payload fields are given below (bit
positions of the 22-bit upstream payload).

==========  =======  ===============================================
Frame       Bits     Field
==========  =======  ===============================================
REPLY_HEAD  [21:18]  Link tag of the request
REPLY_HEAD  [17:16]  Generation of the request
REPLY_HEAD  [15:13]  Sequence number of the reply on this link
REPLY_HEAD  [12:10]  Status
REPLY_HEAD  [9:0]    Data [31:22]
REPLY_BODY  [21:0]   Data [21:0]
==========  =======  ===============================================

The layout is the same on every link, from an endpoint to its hub and from a
hub to its parent. The sequence number counts modulo 8, which is at least the
reply window of every link, so that every burst of lost replies is detected
(Section 5.2). The status takes three bits because all eight codes fit.

The status codes are listed below. Every status except ST_OK_MORE is final
and frees the link tag.

=============  =====  ==================================================
Status         Code   Meaning
=============  =====  ==================================================
ST_OK          0      Done, last word of a block read
ST_OK_MORE     1      Block read word, more follow
ST_TIMEOUT     2      Made by a hub, the port was silent for sc_timeout
ST_LINK_DOWN   3      Made by a hub, the port's receive lane was lost
ST_PORT_DOWN   4      Made by a hub, port disabled, fenced or not locked
ST_BAD_ROUTE   5      Made by a hub, hop 0 between NUM_PORTS and 62
ST_ADDR_ERROR  6      Register access error
ST_BAD_OP      7      Operation not supported by the target
=============  =====  ==================================================

2.3 Credit messages
-------------------

The credit field of every downstream frame carries the running count, modulo
16, of staging entries freed by the sender of the frame. The two resynchron-
isation messages are given below.

============  ==========  =======  ========================================
Message       Direction   Bits     Field
============  ==========  =======  ========================================
CREDIT_RESET  Downstream  [36]     Reset identifier, toggled per reset
CREDIT_RESET  Downstream  [35:0]   Zero
CREDIT_ACK    Upstream    [21]     Identifier of the reset answered
CREDIT_ACK    Upstream    [20:0]   Zero
============  ==========  =======  ========================================

3 Requests
==========

3.1 Pool and admission
----------------------

A complete request takes a free entry of the 16-entry pool and its index is
placed in the FIFO of its domain. A request that finds the pool full, or names
a domain at or above NUM_DOMAINS, is dropped and counted (``sc_reject``). The
parent never has more than 16 requests outstanding on its link to the hub, so
the pool is full only when the parent's timeout is shorter than the hub's
(Section 10).

Admission takes at most one request per cycle, from the heads of the domain
FIFOs in round robin order. A head is admitted when all of the following hold:

* its domain can reserve the request's reply cells (Section 4.3), one cell,
  or data[3:0] + 1 cells for READ_BLOCK;
* for a downstream port, the port is up, not in a credit reset, has fewer
  outstanding requests than its quota (``port.quota``, 0 counts as 1) and its
  serializer is idle;
* for the hub itself, the in-band access path is idle.

A head that cannot be admitted waits and blocks only its own domain.

A request whose hop 0 lies between NUM_PORTS and 62 is completed at once with
ST_BAD_ROUTE. A request for a port that is disabled, fenced or whose receive
lane is not up is completed at once with ST_PORT_DOWN. Both still reserve one
cell, because the completion is a reply like any other.

3.2 Link tags and generations
-----------------------------

The link tag sent downstream is the index of the request's pool entry. The
entry records the port, and the port has a 2-bit generation that steps on
every timeout and every link loss. The request carries the port's current
generation, and the route (hop 1, 63). The generation and the CREDIT_RESET
state of each port are held in three copies with a majority vote
(``nsk_tmr_reg``). A disagreement between the copies is repaired at the next
edge and reported on ``sc_fwd_upset`` of that port.

A reply is accepted only when its tag names an entry that is outstanding on
the port it arrived on, and its generation equals the port's generation. Any
other reply is stale. It is discarded and counted (``sc_stale_reply``), and
its staging entry is freed.

3.3 Reply cells
---------------

The forwarder keeps no table of slots per port and writes nothing into the
reply buffer at admission. The pool entry is the only record of a request
until its final reply, and the link tag points to it. The reply cell is taken
from the free cells when the reply is written (Section 4.4), against the
cells reserved for the request at admission (Section 4.3).

An admitted reply never waits for buffer space. The reservation is granted
only when all of the request's cells are available, and the cells it holds
are never given to another request. The write stage takes one reply per cycle
without looking at the free cells, and the prefetch queue keeps free cells
ready (Section 4.2). This rests on two assertions of the bound checker of
``nsk_sc_merge``, that every write finds a queued cell (``a_free_cell``) and
that the cells held never exceed the cells reserved (``a_cells_reserved``).
Both are checked in every slow-control simulation. The first is proved without
bound for the free-cell supply, given that a write comes only while a cell is
free, and the second by the proof of Section 13.

3.4 Forwarding
--------------

Each port has a serializer that holds one admitted request and offers its
three frames to the arbiter on ``nsk_scdn_if``, one at a time. The arbiter
places them in the shared slot below commands, the time message and echo
requests. A port failure (Section 7) stops the serializer, and the far end
drops the partial request.

3.5 Requests to the hub
-----------------------

Requests with hop 0 equal to 63 go to ``nsk_regs`` through ``nsk_inband_if``
after the same admission. The register address is address [11:0]. A block
read issues one access per word with the address stepped by 4 and writes one
reply per word. An access error ends the request with ST_ADDR_ERROR.

4 Reply Buffer
==============

4.1 Cells and lists
-------------------

The buffer holds cells of two 32-bit words. The large build uses two
single-port 1024 x 32 RAMs, one per word, accessed together. The small build
uses one dual-port 512 x 32 RAM, port A for word 0 and port B for word 1 of
the same cell. The cell layout is given below.

======  ========  ===========================
Word    Bits      Field
======  ========  ===========================
0       [31:0]    Data
1       [31:28]   Upstream link tag
1       [27:26]   Upstream generation
1       [25]      Zero
1       [24:22]   Status
1       [21:12]   Next cell of the list
1       [11:0]    Zero
======  ========  ===========================

Each domain has one list with a head, a tail and a count in registers. The
tail is always an empty cell. A reply is appended with one write that fills
the tail cell and points it to a free cell, which becomes the new tail. At
reset, cell d is the tail of domain d and every other cell is free.

The upstream tag, generation and domain travel in the request's pool entry,
which lives until its final reply is written. This keeps block reads to one
write per word, at the cost of a tag table that holds no cell index.

4.2 Free cells
--------------

The free cells are held by ``nsk_sc_merge_free`` in a bitmap and a prefetch
queue of 4 cells. A write takes the cell at the head of the queue, so an
append never waits for a search. A cell freed by a read goes straight into
the queue while the queue has room, and into the bitmap otherwise. At reset
the queue holds the cells that follow the tails, and the bitmap holds the
rest.

The bitmap is divided into groups, and the queue is refilled by a search in
two pipelined cycles. Stage 1 takes the lowest group with a free cell, and
stage 2 takes the lowest free cell of that group, clears it in the bitmap and
appends it to the queue. A new search starts in every cycle in which the
queue count plus a search in flight is at most 2, so the queue is refilled at
one cell per cycle. Stage 1 skips the group of the search in stage 2 when
that group has only one free cell left, because stage 2 is taking it. Both
stages are built from log-depth trees of the group size, so neither holds a
chain as long as the bitmap. The sizes are given below.

==========================  ===========  ===========
Parameter                   Large build  Small build
==========================  ===========  ===========
Cells                       1024         256
Groups                      32           16
Cells per group             32           16
Prefetch queue              4            4
==========================  ===========  ===========

While the bitmap holds a cell or a search is in flight, the queue count plus
the search in flight is at least 2, so the queue is empty only when no cell
is free. Section 13 gives the proof.

4.3 Accounting
--------------

Each domain has ``dom.min_cells`` reserved cells, and all domains share
``glb.pool_cells`` cells. A reservation of n cells takes what is left of the
domain's minimum first and the rest from the pool, and it is granted only
when both parts are available at once. A domain never uses another domain's
reserved cells. A cell is released when its reply is read for the upstream
lane, to the pool first while the domain holds pool cells. The unused cells
of a block read that ends early, and the cell of a discarded completion, are
released when the final reply is written.

The cell count of a domain (``sc_dom_cells``) is its reservations in use. The
pool count (``sc_pool_free``) is the shared cells not in use.

4.4 Write and read pipeline
---------------------------

One reply is written per cycle. In the select cycle a completion by the hub
has priority, otherwise one port's oldest staged reply is taken in round robin
order and its tag is looked up. The lookup updates the pool entry in the same
cycle, so a second word of the same block read in the next cycle sees the
decremented count. In the next cycle the reply is written into the tail cell
of its domain.

The reader keeps one reply register and reads one cell at a time, only in
cycles without a write. When a read waits for a write, the select stage
skips one cycle so that the read goes next. The cell is freed and its
reservation released when the data is loaded. No other stall or bypass is
needed, because the next pointer is written with the reply and a list is
never read past its count.

5 Reply Receive
===============

5.1 Staging
-----------

Each downstream port stages a window of replies (Section 1). A reply head is
held for one frame. If the next frame is not a body that passes CRC, or the
lane is lost, the head is discarded. A body without a held head is ignored. A
staging entry is freed when its reply is written or discarded.

A reply that finds every staging entry of its port occupied breaks the rule
of Section 10 on the window of the far end. It is discarded, counted as a
freed entry and handled as a lost reply, so the port fails and a credit reset
starts (Section 7).

5.2 Credits and sequence numbers
--------------------------------

The port's freed count, modulo 16, goes into the credit field of every frame
sent on the port. The far end keeps its own count of replies sent and may
start a reply only while (sent - credit) mod 16 is below the window, taking
the credit from the last frame that passed CRC. The window of a link is the
staging window of the receiving port, 8 on a large-build port and 4 on a
small-build port (Section 1), and the far end must use it (Section 10).

The far end numbers its replies modulo 8. The hub expects the next number.
A head whose number is k ahead (k from 1 to 7) shows that k replies were lost
to CRC errors, and k entries are counted as freed. A discarded head counts as
one lost reply.

A lost reply fails the port as a link loss does (Section 7). Without it, the
words of a block read that follow a lost word would take the wrong places, and
a late word could match a request that reuses the tag.

Every loss is detected, because a reply needs a credit and a credit is
returned only for a reply that the hub has received or counted as lost. A far
end can therefore lose at most a window of replies in a row before it stops.
A burst shorter than the window leaves a gap of 1 to 7, which the next reply
shows. A burst of a whole window leaves the far end without credit, so no
reply follows it and the port timer completes every outstanding request with
ST_TIMEOUT (Section 7). A longer burst cannot occur without a credit reset,
which restarts the numbering. The window of a link must never exceed the
modulus of 8. An earlier layout numbered replies modulo 4 with a window of 8,
and four replies lost in a row then put the following words of a block read
in the wrong places (Section 11).

6 Credit Reset
==============

A port starts a credit reset after its receive lane relocks, after every
timeout on the port and after a lost reply. During the reset no request is
admitted for the port.

The hub freezes the count it sends at its value at the start (the base),
toggles the reset identifier and sends CREDIT_RESET. It repeats the message
every sc_timeout cycles until the matching CREDIT_ACK arrives. A new cause
during a reset joins the reset in progress and keeps its identifier.

The far end, on a CREDIT_RESET with a new identifier, discards every request
it has not answered, sets its sent count to the base plus the window, resets
its sequence number to 0 and answers CREDIT_ACK after the replies it has
already started. A repeated identifier is answered with CREDIT_ACK only. The
sent count of base plus window makes the frozen base grant no credit, so the
far end waits until the hub has seen the ack.

Replies that arrive before the ack are processed as usual, but neither their
sequence numbers nor their freed entries are counted. On the ack the hub sets
its freed count to the base plus the window minus the staging entries still
occupied, clears the expected sequence number and resumes. The far end then
holds exactly as many credits as there are free entries.

The far end may keep the identifier of its last reset over a core reset of the
hub. The first credit reset of each port after a core reset therefore runs
twice, with identifier 0 and then 1, and the second starts on the first ack
with the base moved on by the same rule. One of the two is new to the far end
whatever it holds. In the same way a far end takes the first CREDIT_RESET
after its own reset as new, whatever its identifier.

7 Timeouts and Link Loss
========================

7.1 Timeouts
------------

Each request outstanding on a port has its own age in core cycles, started
at its admission. When the age of one of them reaches ``glb.sc_timeout``,
every request outstanding on the port is completed with ST_TIMEOUT, the
generation steps and a credit reset starts. A request admitted after the
expired one can therefore end with ST_TIMEOUT before its own age is reached,
because the credit reset makes the far end drop it. A port that answers some
requests does not hold off the timeout of one it dropped.

A value of 0 stops the timeouts. Ages saturate and keep counting while the
value is 0, so a request older than a new nonzero value expires at once.

During a credit reset the port runs a separate timer of ``glb.sc_timeout``
cycles, started with the reset, and sends CREDIT_RESET again on each expiry.

7.2 Link loss
-------------

When the receive lane of a port leaves LANE_UP, every outstanding request of
the port is completed with ST_LINK_DOWN and the generation steps. The credit
reset starts when the lane relocks. A lost reply (Section 5.2) has the same
effect, and its credit reset starts at once. A relock also completes any
request still outstanding on the port with ST_LINK_DOWN, because the credit
reset makes the far end drop it. After a link loss there is none.

A completion made by the hub for a block read is final and carries the words
not yet received as released cells. Words already written stay in the list
ahead of it.

7.3 Completion bound
--------------------

While ``glb.sc_timeout`` is not 0, every admitted request ends exactly once,
by the reply of the far end, by ST_TIMEOUT or by ST_LINK_DOWN. Its final reply
is written into the reply buffer at most ``glb.sc_timeout`` + 40 core cycles
after its admission. The
bound is made of three cycles from the expiry to the completion, and at most
two cycles for each of the 16 pool entries, because completions are taken
one at a time and give way to the reader every second cycle (Section 4.4).
The time from the reply buffer to the parent depends on the merge and the
upstream credits (Section 8) and is not part of the bound.

The counters ``SC_TIMEOUTS`` and ``SC_LINK_DOWNS`` count requests, as given
in the register map.

8 Upstream Replies
==================

8.1 Deficit round robin
-----------------------

The reader picks the next domain by deficit round robin. A reply costs 16. A
domain with replies in its list may send one reply per visit when its deficit
is at least 16. When no domain with replies has enough deficit, every domain
with replies gains four times its weight (``dom.weight``, 0 counts as 1) in
one cycle. A domain without replies has its deficit cleared. Over a long busy
period every domain gets a share of replies in proportion to its weight, and
one domain can delay another by at most one reply per round.

8.2 Credits and pacing
----------------------

The hub offers a reply body right after its head was taken, and the upstream
lane must take it in the next frame (Section 2.2). The hub sends a reply
upstream only while (sent - credit) mod 16 is below 8, with the credit from
the last upstream-lane frame that passed CRC. The parent must therefore stage
8 replies on the port that faces the hub (Section 10). The starts of two
replies are at least ``glb.reply_pace`` frames apart (0 and 1 do not pace).
Software sets the pace from the credit loop L of the uplink as ceil(L / 8)
(Section 8.3).

The sequence number of a reply head is a 3-bit counter of its own. It steps
with every reply head sent and is cleared by a credit reset from the parent
(Section 8.4). It is not derived from the sent count, because the base of
that count after a reset is whatever the parent had freed.

8.3 Latency under a flood
-------------------------

The upstream is credit-bound. With a window of 8 and a credit loop of L
frames, at most 8 replies start per L frames, and the pace spreads them so
that a flood cannot take the whole window in one burst.

The credit loop is the time from a reply head leaving the hub to its credit
reaching the sender. It contains both fiber passes (0.196 frames per metre
each), the serializer, deserializer and frame delays of both ends (about 2.4
frames), the parent's staging time (4 frames in the testbench) and the hub's
own receive and send pipelines (taken as 3 frames, not measured). A parent
hub built to this chapter writes one staged reply per cycle in round robin
over its ports and skips cycles for reads (Section 4.4), so its staging time
can reach about 24 frames and L grows by the same amount. The estimate for
the lengths of the uplink tests with the testbench parent is given below.

===========  =============  ==============
Uplink       Credit loop L  ceil(L / 8)
===========  =============  ==============
1 m          10 frames      2 frames
20 m         18 frames      3 frames
50 m         29 frames      4 frames
73.5 m       39 frames      5 frames
100 m        49 frames      7 frames
===========  =============  ==============

Of the stages that a reply passes inside the hub, only the wait of the
upstream sender for its credit and its pace slot depends on the uplink
length. The reader therefore binds a reply to the sender late. It picks the
next reply only when the reply register is empty and the send slot of that
reply, by credit and pace, is due within 3 frames, the time from a pick to
the send register. At a pace of 3 or less a reply may also be picked while
the send register waits for the lane, so a 1 m uplink keeps line rate.
Behind a flood, a reply of another domain waits for the slot of the flood
reply already in the send register and then for its own. When both registers
were loaded by the round robin whatever the credit or pace state, it also
waited behind a second flood reply, about 3 x ceil(L / 8) frames in all.

A flooding domain can still raise the 99th-percentile reply latency of
another domain above 8 frames on a long uplink. The rise measured at 100 m is
11 frames with late binding and was 16 frames without it (Section 12). Closing it needs an uplink window of about L / 2
entries (25 at 100 m), so that the flood cannot hold the whole window for a
credit loop. That needs a wider credit count and sequence field than the
frames carry, which is a change of the frame format.

Per-domain shares of the upstream credits in place of the pace were
specified and then rejected. As written they hung the upstream after a
parent credit reset, still missed the figure at 73.5 m and 100 m because the
window stays 8, and lost the weighted fairness beyond about 17 m
(``doc/design_review.rst``, R-8).

8.4 Credit reset from the parent
--------------------------------

On a CREDIT_RESET with a new identifier the hub applies Section 6 as the far
end. Requests not yet answered are marked as orphans. An orphan that has not
been admitted is dropped, and the final reply of an orphan already sent
downstream is discarded with its cells released. Replies already in the
buffer are skipped by the reader without being sent. A reply in the reply
register or the send register whose head has not left is discarded in the
same way. Its cell and reservation need no release, because both were
released when the reply was loaded (Section 4.4). A reply whose head has left
is completed with its body, and then CREDIT_ACK is sent. The reset sets the
sent count to the base plus 8 and clears the sequence number, so that no
credit is free until the parent has seen the ack and the first reply after it
carries sequence number 0.

8.5 Reset
---------

Both units are reset by ``rst_core_n`` alone. The reset empties the pool, the
domain FIFOs, the staging and the lists, and clears every count, timer and
generation. The reset identifier of every port is set to 1, so that its next
reset uses 0 (Section 6). Requests in flight are lost and are completed by the parent's own
timer. While the reset is asserted no frame is offered downstream or upstream
and no in-band access is made. The lanes relock after the reset, and each
relock starts a credit reset, so both ends of every link agree again.

9 Where Requests and Replies Meet
=================================

The outcome of operations that meet on one tag, cell, port or credit count is
given below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Reply and expiry for one request in one cycle
     - The reply is accepted and the port still fails. The expiry completes only the requests still outstanding after it.
   * - Far end drops one request and answers later ones
     - The dropped request expires by its own age, and every request still outstanding on the port ends with ST_TIMEOUT.
   * - Expiry on two ports in one cycle
     - Both ports fail. Their completions are taken one per cycle in round robin order over the pool entries.
   * - Late reply after a timeout, quota 1
     - Discarded as stale. The tag is not reused until the credit reset ends, and the far end has discarded the old request.
   * - Reply after a link loss or a lost reply
     - Discarded as stale, entry freed.
   * - Second reply for one request
     - Discarded as stale.
   * - Replies from two ports in one cycle
     - Staged on each port, written one per cycle in round robin order. Order between ports is free.
   * - Replies of one domain
     - Sent upstream in the order written.
   * - Replies of different domains
     - Order set by deficit round robin only.
   * - Reservation and release for one domain in one cycle
     - Both apply. The reservation is checked against the counts before the release.
   * - Completion by the hub and a staged reply in one cycle
     - The completion is written first.
   * - Two requests for one port
     - Admitted one per cycle in domain round robin order. The port sends them in admission order.
   * - Request and credit reset for one port
     - The reset is sent first. No request is admitted until the ack.
   * - CREDIT_RESET from the parent during a reply
     - The body follows, then CREDIT_ACK.
   * - CREDIT_RESET from the parent with a reply loaded but its head not sent
     - The reply is discarded as an orphan's. Its cell was released at the load.
   * - Reply on a port whose staging is full
     - Discarded and counted as freed. The port fails as on a lost reply.

10 Software Rules
=================

The settings below must hold for the guarantees of this chapter.

* The sum of ``dom.min_cells`` over the domains plus ``glb.pool_cells`` must
  not exceed the reply cells less NUM_DOMAINS.
* The parent's timeout must exceed the hub's ``glb.sc_timeout`` plus the time
  to drain the reply buffer, so that no request can be reused while the hub
  still holds it.
* ``glb.sc_timeout`` must exceed the longest round trip of a request on any
  port, or CREDIT_RESET is repeated before its ack can arrive. A repeat is
  harmless but costs a round trip.
* The far end of every port must use the staging window of that port as its
  reply window, 8 on the large build and 4 on the small build. An endpoint
  with a window of 8 must not be attached to a small-build hub.
* A hub sends up to 8 replies upstream, so its parent must stage 8 on the
  port that faces it. A small-build hub must not be the parent of a hub.

11 Protocol Model Checking
==========================

The protocol is checked with two Murphi models (``model/README.rst`` lists
their sizes and what each leaves out). The message model covers one link with
the grant count and sequence number of Section 5.2 scaled to a window of 2, a
grant count modulo 4 and a sequence modulo 2, so the count is still twice the
window and the modulus equals it. It has two domains and a quota of three
link tags, one reserved share per domain and one shared, counted as in
Section 3.6, and two requests of one or two words,
up to three lost frames (the window plus one, at most one of them
downstream), one link loss and the credit resets of Section 6. In each run
the far end either uses every credit it is granted or leaves one unused.
Bursts of one, two and three lost replies are reached, with the credit reset
of a gap, a timeout or a relock arriving between them. The pipeline model
covers one staging group of two ports with the holding registers, write slots,
staging reads and output register of Section 5.3, followed by the select,
write and read stages of Section 4.4, cycle by cycle, with two domains, two
pool entries, five cells and block reads of two words.

A timer that expires early, in the middle of a burst, is not in ``make
model``, because together with the choice of far end an earlier form of the
message model ran past five minutes. With a far end that uses every credit it found no
error (2,430,800 states in 98 s).

The results of the last ``make model`` run are given below (load average
about 18, with other jobs on the same two cores).

=====================  ==========  ==========  ==========
Model                  States      Run time    Result
=====================  ==========  ==========  ==========
Message model          1,816,806   52 s        No error
Pipeline model         314,598     20 s        No error
=====================  ==========  ==========  ==========

The models found the faults below, and each was fixed in this chapter before
the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Counterexample
     - Decision
   * - Zeroing both counts on the ack, with one reply staged before the ack, let the far end fill the window on top of it (staging overflow).
     - The sent count becomes the base and the grant count the base plus the free entries (Section 6). With the former freed count the sent count became the base plus the window.
   * - A relock during a reset toggled the identifier back, so the far end took the new reset for a repeat and kept its old count.
     - A new cause joins the reset in progress and keeps its identifier.
   * - A far end that answers an old request after the ack, with that late reply lost to CRC, left one credit missing with no timeout to restore it.
     - The far end discards unanswered requests on CREDIT_RESET, and the hub does the same toward its parent (Section 8.4).

The models treat a reply as one message. The unit testbench, with frame
errors on every link, then found the two faults below in the split into head
and body, and the rules of Sections 2.2 and 5.2 were changed. The message
model was run again with a lost reply failing the port.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Failure in the testbench
     - Decision
   * - A head whose body was lost was paired with the body of the next reply (write reply returned read data).
     - The body follows its head in the next frame, and a head is held for one frame only.
   * - A block read ended early by a lost word freed its tag, and its remaining words matched the next request on that tag.
     - A lost reply fails the port, so the generation steps and the far end discards the rest.

The message model was then given block reads, with the position of each word
checked where the hub appends it, and bursts of lost frames up to the window
plus one. With a sequence modulus below the window (modulus 1 and window 2,
the smallest case of the former modulus 4 and window 8) it found the fault
below, and Sections 2.2 and 5.2 were changed.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Counterexample
     - Decision
   * - A single read and a two-word block read were outstanding. Word 0 of the block read was lost, word 1 showed no sequence gap and was appended as word 0 (burst of a multiple of the modulus).
     - The sequence modulus must be at least the window of every link, and a burst of a whole window ends in a timeout because the far end has no credit left. The case is the test ``reply_burst`` (Section 12).

For the 32-reply window the message model was changed to the grant count and
the reserved link tags, and the pipeline model was given the staging memory.
The specified protocol passes. The pipeline model found the fault below
(counterexample 5) in the staging read of Section 5.3 as first written, and
the rule in the decision column is the one the RTL must follow.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Counterexample
     - Decision
   * - Ports 0 and 1 of one group each had a reply written in consecutive write slots. The group read port 1's entry, and in the next cycle, with the output register still empty, read port 0's entry. In the cycle after, the select stage took a completion by the hub for a timed-out request, so the second read overwrote the first in the output register and that reply was lost. The model has one group, but the select stage taking another group's output register in that cycle has the same effect.
     - A group starts a staging read only while no read is in flight and its output register is empty or taken by the select stage in that cycle. A read in flight counts as an occupied output register. The case is the test ``staging_overlap``.

The test for counterexample 5 is given below. It runs in the unit testbench
on both builds, with an assertion in the bound checker of ``nsk_sc_merge``
that the output register of a group is never loaded while it holds an entry
that the select stage does not take.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Item
     - Content
   * - Stimulus
     - Two ports of one staging group (ports 0 and 1 in shape A) each get a single-word read outstanding, and a third request on another port is set to expire. Both far ends reply in the same reply slot. The expiry is swept over the 8 cycles around the second staging read, once per run. A second set of runs replaces the expiry by a reply on a port of another group.
   * - Expected
     - Every read ends with ST_OK and the expired request with ST_TIMEOUT, each exactly once, and every reply reaches the upstream lane.
   * - Seen in the model
     - With the read rule as first written, the first reply was overwritten and its request got no final reply (4,275 states).

Protocol variants are kept as constants in the message model and are off in
the shipped sizes. The result of turning each on is given below.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Variant
     - Result
     - Rule it backs
   * - The far end sets its sent count to the base plus the window (``SENT_PLUS_WINDOW``).
     - After a relock with nothing outstanding, the grant count after the ack equalled the sent count, so the far end held no credit on a quiet link (3,858 states).
     - The sent count is set to the base (Section 6).
   * - Both counts zeroed on the ack (``LITERAL_RESET``).
     - The far end compared a sent count of 0 with the base of the CREDIT_RESET frame and held more than a window of credit (5,340 states).
     - The base is carried in CREDIT_RESET and the grant count is set from it (Section 6).
   * - Sequence modulus 1 with a window of 2 (``SEQ_MOD``).
     - Block-read word appended at the wrong place, as in counterexample 4 (2,669 states).
     - The sequence modulus is at least the window (Section 5.2).
   * - The far end keeps unanswered requests over a reset (``NO_FLUSH``).
     - A request sent before a relock was answered after the ack, and that reply was lost, so one credit stayed missing on a quiet link, as in counterexample 3 (38,967 states).
     - The far end discards unanswered requests (Section 6).

12 Verification
===============

The unit testbench (``dv/unit/sc``) runs both units together against an
endpoint model per port, a parent model and a register model, all written from
this chapter, with the bound checkers of both units. Each test is
self-checking on a fixed seed. The tests are listed below.

==============  ==============================================================
Test            Checks
==============  ==============================================================
basic           Reads and writes on every port and to the hub, backpressure
block           Block reads of 1 to 16 words, to ports and to the hub
errors          Bad route, disabled, fenced and unlocked ports, bad operation,
                register access error
timeout_late    Quota 1, reply after its timeout, next requests on the tag
timeout_drop    A request dropped by the far end times out by its own age
                while the port answers later requests
link_loss       Link loss with requests outstanding, requests while down,
                relock and credit reset
crc             2 % frame errors on every port in both directions, then
                clean traffic that must complete without timeouts
reset           Core reset under traffic with endpoints that keep their state
                and last identifier 1, relock of every port, parent reset
reset_first     Requests in the first frames after reset
relock_reset    Relock during a credit reset (model counterexample 2)
relock_traffic  Link loss and relock of every port in turn under reply load,
                replies staged at the ack (model counterexample 1), then clean
                traffic
parent_reset    CREDIT_RESET from the parent with replies buffered (model
                counterexample 3)
fairness        Weights 1, 3, 5 and 7 repeated, every domain backlogged by
                block reads, share within 3 % over 20,000 frames
flood           One domain flooding block reads, 99th-percentile latency of
                the others within 8 frames of the run without the flood
==============  ==============================================================

Every test passed in both builds on its seed. The measured figures are given
below (seed 1, 20,000 frames for fairness, 6,000 frames per flood run).

====================================  ======================  ======================
Figure                                Small build             Large build
====================================  ======================  ======================
Replies upstream in 20,000 frames     9,954                   9,965
Largest share error over domains      under 0.1 %             0.2 %
Reply latency p99, alone              19 frames               19 frames
Reply latency p99, with a flood       25 frames               23 frames
====================================  ======================  ======================

The fairness and flood tests use a parent that returns credits at once, so the
credit loop of a long uplink is not covered by them.

The tests below are specified for the sequence modulus of Section 5.2.
``reply_burst`` is a case of the unit testbench, in both builds. It starts
every burst at the first word of the block read on an idle port, so a burst
of a whole window or more always ends in ST_TIMEOUT and a shorter one in
ST_LINK_DOWN. Its top-level form is ``top_sc_lost_burst``. The lengths of
``uplink_lengths`` are run as ``top_sc_flood`` with ``+uplink_m``, and
``reply_burst_up`` is not written yet.

=================  ===========================================================
Test               Checks
=================  ===========================================================
reply_burst        On one port during a 16-word block read, k reply heads in
                   a row lost, for k from 1 to the window plus one, then k
                   bodies in a row. Every word is at its place or the request
                   ends with ST_LINK_DOWN or ST_TIMEOUT, a burst of a whole
                   window ends in ST_TIMEOUT, and clean traffic then
                   completes (model counterexample 4).
reply_burst_up     The parent model loses k upstream reply frames in a row
                   from the hub, k from 1 to 8, during block reads. The
                   parent model completes or fails each request as a hub
                   does, and no word is out of place.
uplink_lengths     The top-level flood test at 1, 20, 50, 73.5 and 100 m with
                   ``glb.reply_pace`` set from the credit loop, and the added
                   latency of domain 1 at each length.
=================  ===========================================================

The latency of the top-level flood test counts from the request head at the
hub's upstream pins to the reply body at the same pins, so the parent's
request queue and the uplink fiber are outside it. Of the stages inside, only
the wait of the upstream sender depends on the uplink length (Section 8.3).
The estimate below takes the pace that the test writes, a flood reply on the
lane, a flood reply in the send register and the reply's own start, which is
the sender without late binding. The test
computes the pace from the testbench loop without the hub's own pipelines
(3 frames), so its pace is one frame below ceil(L / 8) of Section 8.3 at some
lengths. The per-stage times were not measured, because the probe build did
not finish on the shared machine.

===========  ==========  ========================  ============  ============
Uplink       Test pace   Added latency, estimate   Rise, early   Rise, late
                                                   binding       binding
===========  ==========  ========================  ============  ============
1 m          1           up to 6 frames            2 frames      2 frames
20 m         2           up to 6 frames            not run       not run
50 m         4           up to 12 frames           not run       not run
73.5 m       5           up to 15 frames           8 frames      8 frames
100 m        6           up to 18 frames           16 frames     11 frames
===========  ==========  ========================  ============  ============

The rises are measured by ``dv/tb/run.sh top_sc_uplink_short 1``,
``dv/tb/run.sh top_fair 2 +flood=1`` and ``dv/tb/run.sh top_sc_uplink_long
1``, on the sequence modulo 8 with the models written for it. The p99 of
domain 1 went from 38 to 40 frames at 1 m in both runs, from 51 to 59 frames
at 73.5 m in both runs, and from 38 to 54 frames at 100 m without late
binding and 38 to 49 frames with it. The lengths of 20 m and 50 m were not
run.

The runs on the sequence modulo 8 are listed below (seed 1, small build).
Every run except ``top_sc_lost_burst`` was repeated with late binding and
gave the same result, apart from the rise at 100 m.

========================================  ============================
Command                                   Result
========================================  ============================
``dv/unit/sc/run.sh``                     22 passed, 0 failed, both
                                          builds, with ``reply_burst``
``dv/tb/run.sh top_sc 1``                 580 checks passed
``dv/tb/run.sh top_sc_lost_burst 1``      426 checks passed
``dv/tb/run.sh top_sc_uplink_short 1``    623 checks passed
``dv/tb/run.sh top_fair 1``               296 checks passed
``dv/tb/run.sh top_fair 2 +flood=1``      303 checks passed
``dv/tb/run.sh top_sc_uplink_long 1``     310 passed, 1 failed (rise
                                          above 8 frames, known failure)
========================================  ============================

13 Formal Check
===============

The free-cell supply of Section 4.2 is proved without bound by
``formal/sc/nsk_sc_free.sby`` (k-induction at depth 1, at 16 and 64
cells). The environment of that proof gives back only cells it holds and takes
a cell only while it holds fewer than all of them. Under that contract every
take finds a queued cell and every cell has exactly one owner.
``formal/README.rst`` lists the helper invariants.

``formal/sc/nsk_sc.sby`` checks ``nsk_sc_merge`` at 4 ports, 2 domains and 8
cells, with every lane input free and the forwarder replaced by its contract
(it completes or looks up at most the cells it reserved). The configuration is
free but fixed, with the minimums and the pool within the cells. The
properties are that every cell is free, queued, a tail, in a list or being
read, exactly once, that a write always finds a queued cell, that a read gives
back a cell that is neither free nor queued, that the reservations cover every
reply held and, at a write, the reply being written, that no domain holds more than its minimum outside the pool, and
that the pool is never exceeded. Together these give the contract of the
supply proof.

These properties are proved without bound by k-induction at depth 2 (task
``prove``), with helper invariants that follow each domain list through the
next pointers of the RAM model (``formal/README.rst`` Section 3). The task
``cover`` shows that every cell can be held, that a write can take the last
free cell and that a read can return a cell while the map holds others. The
proof runs on the dual-port RAM model of the small build only. The staging
overflow check (``a_no_overflow``) is not in it, because the harness has no
far-end credit model, and it is checked in simulation. An earlier version of the
harness, with the forwarder included, found the fault in the release count of
a block read completed at once by the hub (Section 3.1), which is fixed and
covered by the ``errors`` test.

The sequence numbers of Section 5.2 and the pace of Section 8.2 hold no cell,
so the properties above do not depend on them. They are checked by concurrent
assertions in the bound checker of ``nsk_sc_merge``, which runs in the unit
and top-level testbenches and not in the formal harness. The properties are
listed below.

* A reply head taken outside a credit reset either carries the expected
  sequence number or fails the port in the same cycle.
* No port stages more replies than its window, and a reply that finds the
  staging full fails the port.
* A reply head is taken upstream only while fewer than 8 replies are
  started and not credited.
* The first reply head after a reset from the parent carries sequence
  number 0, and each later head carries the previous number plus 1 modulo 8.
* No reply head is offered in the cycle of a reset from the parent, and the
  reply register is empty in the cycle after it.
