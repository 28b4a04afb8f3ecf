==================
Verification Plan
==================

1 Design
========

The hub is verified at the top level against a transaction-level reference
model written from the specification (``doc/interface.rst``,
``doc/registers.rst`` and ``doc/slow_control.rst``). The testbench places
``nsk_top`` among behavioral models of the SerDes, fibers, a parent hub and
the endpoints. These models and the harness are described in
``dv/tb/README.rst``. The reference model, its scoreboard and the figure
collectors are in ``dv/ref``, and the tests that use them are in
``dv/tests/top``.

The model is fed from the pins only. It takes every upstream frame at the
edge where the hub's input register loads it, converts that edge into the
core capture cycle with the capture rule and the lane's readable path
selection, and takes the endpoint status words in the same way. Once per
frame it makes the selector decision of the hub and predicts, for every
downstream port, the commands in each position, the cycle in which word 0 is
presented and the fine code. The scoreboard compares these predictions with
the frames at ``dn_tx_word`` and ``up_tx_word``. No expected value is taken
from the design. The model reads only two things from the registers, the
capture path of each lane and whether a lane is up, because the specification
makes both readable for this purpose.

Every test runs on a fixed seed, with assertions on, from random initial
state, under a cycle watchdog, and ends with one line giving the number of
checks passed and failed.

2 Reference Model
=================

2.1 Predictions
---------------

The rules the model applies are listed in the table below, with the section
of the specification each one comes from.

.. list-table:: Predictions of the reference model
   :header-rows: 1
   :widths: 30 55 15

   * - Prediction
     - Rule
     - Section
   * - Frame base cycle
     - Word 0 of a depth-0 port leaves 16 cycles after the capture cycle of
       the upstream word 0. The selector decides 3 cycles earlier
     - 5.3
   * - Upstream commands
     - Taken only from frames that pass CRC, kept in their positions. Mask
       ``8'hFF`` is reduced to the domains whose broadcast accept is set, and
       a position whose mask is then empty is free. A code other than
       throttle-on in position 2 is dropped. A time sync is forwarded and
       does not load the counter
     - 4.4, 6.2, 7
   * - Local throttle-on
     - Merged into position 2 in the frame whose selector cycle is at least
       2 cycles after the capture of the almost-full word
     - 6.2, 8
   * - Local queue commands
     - Round robin over the domains, positions 0 then 1, at most
       ``POS_LIMIT``, equal codes merged. A throttle-off withdrawn by a
       throttle-on keeps its entry and is removed unsent at the head
     - 6.2
   * - Full local queue
     - A throttle-off or FIFO clear that finds 8 entries waits, in the order
       issued, and is counted once in ``DOM_DROPS``. Waiting commands are
       queued in the next frame with room. The domain stays throttling until
       its throttle-off is queued, and a waiting throttle-off is withdrawn
       when the release condition ends. ``DOM_CLEARS`` counts and the
       hold-off starts when a FIFO clear is queued
     - 8
   * - Timed commands
     - Insert rejected when not later than the last one or the current
       count of interface Section 7. Fires on its frame, and late when no
       position is free, when a reload or the extra step of a frame-phase
       move passes its frame, or when the frame it was taken into is cut.
       Never removed unsent
     - 7
   * - Per-port contents
     - Commands whose mask meets the port's domains, mask reduced to them.
       Disabled and fenced ports carry none
     - 6.3
   * - Exit cycle and fine code
     - Base plus 2D + P and fine code F of the setting in force. An update
       is carried out as a series of steps from its frame A, and the model
       predicts the depth chosen at the request and a refusal with
       ``RANGE``, every step and its frame, each carry and the frame lost at
       a downward carry
     - 9.1, 9.2, 9.4
   * - Update request
     - Cancelled, with the pending update kept, when frame A is fewer than
       64 or 32,768 or more frames ahead of the frame being assembled two
       cycles after the execution cycle of the ``EQ_SETTING`` write
       (registers Section 4.3), and refused under the other rules of
       interface Section 9.2. A request through ``eq_update`` of the test
       base carries no cycle and is taken as made just after the latest
       decision
     - 9.2
   * - Time message
     - In every frame with count bits [12:0] zero whose positions 1 and 2
       are empty at the port, from the frame that loads the counter on
     - 4.2, 7
   * - Upstream almost-full and error
     - OR over enabled, unfenced members whose latest frame, captured at or
       before the cycle of word 0, passed CRC
     - 8
   * - Domain controller
     - Throttle on at almost-full or fill at the threshold, off when neither
       holds and the fill is below the release level, one FIFO clear per
       hold-off
     - 8
   * - Slow-control replies
     - One reply per request, or one per word of a block read, matched by
       upstream tag and generation
     - slow control 2.2
   * - Lane leaving ``UP``
     - A port whose lock falls contributes no status from the next cycle.
       A port with ``LOSS_BAD`` frames in a row missing at its input pins
       contributes none from the cycle after the frame end of the last one.
       Its frames are ignored until a test reads the lane ``UP`` again
     - 3.2, 5.1, 8

2.2 Readings of the Specification
---------------------------------

Where the specification leaves a choice, the model takes the reading given
below. Each reading was sent to the specification owner as a question.

.. list-table:: Readings taken by the model
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Reading
   * - Round-robin pointer of the local queues
     - Moves past the last domain served in a frame. A local command that
       merges with a command already selected takes no position
   * - Fill-driven commands
     - The maximum fill is pipelined over up to two frames, so commands
       caused by the fill alone are accepted up to 4 cycles after the
       prediction
   * - Frame before a move of the frame phase
     - Not predicted, because the hub may shorten or drop it
   * - Upstream command emptied by the broadcast filter, and a local
       command of the same code
     - The position is free and the local command takes it as a new
       command, counted against ``POS_LIMIT``, as interface Section 6.2
       states (``top_fc_gaps``)
   * - Upstream mask that names only domains the build does not have
     - Used as it is, so the position stays taken (``top_fc_gaps``)
   * - ``DOM_WAITS``
     - Counts each local command that found no free position once, however
       many frames it waited, after the register description ("local
       commands that waited"). Interface Section 6.2 says only that the
       wait is counted
   * - Cycle of a carry at the transmit pins
     - A step takes effect in the cycle of word 0 of its frame. An upward
       carry presents the word before again with the new code, one cycle
       before word 0 of the step's frame, and a downward carry first
       presents the new code with word 1 of that frame, one cycle after its
       word 0 would have been (interface Section 9.3)
   * - First step of a series
     - ``SPACING`` frames after the port's previous step counts also when
       the series of that step has ended, so a request made less than
       ``SPACING`` frames after a series ends starts late
   * - Empty frame for a downward carry
     - Judged at the port: no command in any position after the port's
       masks, and count bits [12:0] not zero. Requests and echo requests
       are held, so they never make the frame busy
   * - Replaced series
     - Stops at the request without ``STOPPED`` and without a report. A
       replacing request that is then cancelled at its frame A by a command
       in the drop window reports one cancel and sets no ``STOPPED``
   * - ``PORT_EQ_STEPS`` and ``PORT_EQ_END`` before frame A
     - Not read by the tests, because the specification gives them only for
       a series that has started
   * - ``STOPPED``
     - Cleared by the next request that is taken, not by a refused one

3 Correctness Invariants
========================

The three invariants of the requirements are checked as shown in the table
below.

.. list-table:: Invariants
   :header-rows: 1
   :widths: 35 65

   * - Invariant
     - Check
   * - Each command exits each enabled port of its domain exactly once, in
       issue order, in the predicted frame
     - Every port has a list of predicted commands with exact exit cycles. A
       command never seen, seen twice, seen in another cycle or position,
       or seen on a port outside its domain is an error
   * - Each endpoint's reconstructed time is master time plus a constant
     - Every time message that reaches an endpoint gives its arrival less
       count x 25 ns, which must be the same for all messages of that
       endpoint. The same is checked at the pins for every port between
       equalization changes and counter loads. Tests that change a delay
       on purpose check the pins only, and ``top_cal`` checks numbered
       frames at the endpoints after calibration
   * - Every slow-control reply matches exactly one request
     - Replies are decoded at ``up_tx_word`` and matched by tag and
       generation against the requests sent. An unmatched, repeated or
       missing reply, or a wrong status or data word, is an error

4 Tests
=======

The top-level tests and the features they cover are listed below. Each test
is run with ``dv/tb/run.sh <test> <seed> [plusargs]``.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 18 30 52

   * - Test
     - Feature
     - Stimulus
   * - ``top_isolation``
     - Requirement 2
     - Random commands in all three positions for 600 frames, trunk ports
       with overlapping masks, one domain refusing broadcasts, slow-control
       reads to every port, one port babbling and one stuck at almost-full.
       With ``+babbler_sc=1`` the babbling port also gets requests once its
       lane has left ``UP``, and each must end with ``PORT_DOWN``
   * - ``top_dr1``
     - DR-1
     - Local throttle of domain 0 raised at 12 offsets against an upstream
       command for domain 0 in every frame. Then upstream commands in
       positions 0 and 1 for 200 frames while throttles of every domain
       switch on and off
   * - ``top_dr2``
     - DR-2
     - Trunk ports with masks 0x03, 0x06 and 0x0C. Three domains in the
       three positions, upstream, timed and local commands of three domains
       in one frame, a timed command with the code of an upstream command,
       and ``POS_LIMIT`` of 2
   * - ``top_r4``
     - R-4, requirement 3
     - Release of domain 0, clear level of domain 1 and almost-full of
       domain 2 in one frame, eight times, while upstream commands hold
       positions 0 and 1, so that the throttle-off and the FIFO clear wait
       together. Throttle-on of domain 2 within c+8
   * - ``top_reaction``
     - DR-5, DR-7, requirement 3
     - Almost-full on every port in turn. Upstream flag by c+2 and
       throttle-on at every port of the domain by c+8. With ``+odd=1`` every
       round trip is one word longer, so the endpoint frames arrive on the
       other parity
   * - ``top_all_full``
     - Corner case
     - Every port reports almost-full in one frame, three times
   * - ``top_crc_fc``
     - Corner case
     - Twelve single-bit errors on upstream frames that all carry a command.
       The command is dropped, no other frame moves, ``UP_CMD_DROPS``
       counts each loss
   * - ``top_timed``
     - Section 7, R-3, corner case
     - Timed commands on exact frames and a rejected insert, a downstream
       and the upstream relock while a command is pending, a sync that
       reloads the counter past the head's fire frame, after which the head
       leaves late
   * - ``top_r1``
     - R-1
     - The parent moves the uplink by one word three times. Latency stays
       16 and ``PHASE_MOVED`` is raised
   * - ``top_timed_reload``
     - Section 7, corner case
     - With ``AUTO_RESYNC`` set, one timed command 300 frames ahead and
       twelve for the frames V to V + 11, where V is the count of the
       parent's next time message. The reload passes the first command.
       All 13 must leave late in queue order, each exactly once at every
       enabled port of its mask, and ``TQ_FIRED`` and ``TQ_LATES`` must
       step by 13
   * - ``top_timed_move``
     - Sections 5.3 and 7, corner case
     - With ``LOCK_GOOD`` at 255, the parent moves its launch by 0.9 word
       four times, so that the upstream lane relocks with its capture one
       word later, earlier, later and earlier. The first earlier move gives
       the frames from the start of ``CHECK`` to the stepped-over count, and
       at the start of ``CHECK`` of the second, 24 timed commands are queued
       for consecutive counts around it. Each must leave once at every
       enabled port of its mask, in queue order. The commands from the
       stepped-over count on must leave late, and ``TQ_FIRED`` must step by
       24 and ``TQ_LATES`` by their number. From the first move on, the
       bench takes the frame counts from the gaps between frames at the pins
       of port 0
   * - ``top_timed_edge``
     - Section 7, registers Section 4.3, TQ-5
     - One timed command at a time into the empty queue, its ``TQ_CMD``
       write executed in each of 10 consecutive cycles, which covers 5
       frames, both frame phases and every selector decision. The fire
       frame is the current count of the cycle in which the insert reaches
       the queue (the frame of the first sel cycle at or after it, interface
       Section 7), one or two frames above it, or one or four frames below
       it. Two rounds of 50 inserts with random masks. The lead is counted
       from the execution cycle to the decision cycle of the fire frame, the
       cycle before its sel cycle (Section 6.2). An insert with a lead of 2
       cycles or more must leave in its fire frame at every enabled port of
       its mask, step ``TQ_FIRED`` and leave ``TQ_LATES`` and ``TQ_LATE``
       unchanged. One with a lead of 1 cycle or less (written in the
       decision cycle of the fire frame, in the cycle before it, or later)
       must never leave, must step ``TQ_REJECTS`` and must raise
       ``TQ_REJECT``. ``TQ_STATUS`` must read an empty queue after every
       insert
   * - ``top_eq_update``
     - Section 9.2, corner case
     - Increases on two ports, a decrease over commands (cancelled) and a
       decrease with the port's domain quiet around its frame (applied),
       all under a command in every frame
   * - ``top_cal``
     - Requirement 1, DR-8, corner case
     - Every second endpoint answers on a core edge, so its DDMTD samples
       sit at the 0/239 wrap. Calibration, then the arrival spread of
       numbered frames at the endpoints. With ``+helper_jitter_ps`` the
       samples straddle the wrap
   * - ``top_cal_spread``
     - Requirement 1, Section 9.5
     - Random fibers of 1 m to 100 m with a known skew each way, written to
       ``PORT_ASYM``. Calibration, then ``PORT_RTT``, ``PORT_ONEWAY`` and
       ``PORT_EQ`` against the fiber delays, the averaged phase of every
       lane, and the arrival spread of 200 tagged frames and one frame
       marker. A port's phase is read no earlier than five averaged phases
       (19,200 cycles) after its update was seen applied, because the
       follow window of Section 5.4 closes at the fourth. The spread must
       stay at most 100 ps once calibration uses the series of Section 9.6
   * - ``top_cal_jitter``
     - Requirement 1
     - As ``top_cal_spread``, with 10 ps of jitter on every recovered clock
       and the core and helper jitter given by ``+core_jitter_ps`` and
       ``+helper_jitter_ps``, which the test requires
   * - ``top_cal_wrap``
     - Requirement 1, DR-8
     - As ``top_cal_spread``, with three downstream lanes and the upstream
       lane placed at the 0/239 wrap. Latency 16 is checked before
       calibration, and the phases only before it
   * - ``top_sc``
     - Slow control 2 and 3
     - 300 requests of every kind: reads and block reads of endpoints,
       reads of the hub's ``ID`` and of an unaligned hub address, routes
       between ``NUM_PORTS`` and 62, and a hop 1 that the endpoint rejects
   * - ``top_reset_inband``
     - Section 3.2 of the interface
     - Each reset alone under tagged frames and a stream of in-band reads
       of ``ID``, ``CAL_TARGET`` and one endpoint. ``rst_helper_n`` is
       released 0 to 7 cycles after the capture of a request's last frame,
       eight times. One downstream lane and the upstream lane drop their
       lock, and ``rst_core_n`` is asserted once. Each release is followed
       by an APB access in its first cycle. Replies must be correct, except
       that requests to a lane out of ``UP`` must end with ``PORT_DOWN``,
       requests outstanding at a lane loss may end with ``LINK_DOWN``, and
       requests in flight at an upstream loss or a core reset may be lost
   * - ``top_reset``
     - Section 3.2 of the interface
     - Each reset alone under tagged frames, without slow control. Latency
       16 on every frame across ``rst_helper_n``, the almost-full of a
       relocked port's first frame in the next upstream frame, the first
       frame after the upstream lock sequence on every port at one capture,
       zero transmit words and ``PREADY`` low during ``rst_core_n``, and an
       APB access with its setup or its access phase in the first cycle
       after it
   * - ``top_reset_model``
     - Section 3.2 of the interface
     - ``rst_helper_n`` and the lock of one downstream lane under random
       commands and time messages checked by the reference model. The
       averaged phases are kept, the port leaves status aggregation while
       its lock is low, and an APB read falls in the first cycle after each
       release
   * - ``top_reset_first``
     - Section 3.2 of the interface
     - Each reset alone under tagged frames, time messages and a stream of
       in-band reads of ``ID`` and of one endpoint. When the reset ends, an
       APB access is made in the first cycle and in-band reads of the hub
       and of an endpoint are sent at once. The first upstream frame taken
       after the end, or after the lock sequence where there is one, must
       leave on every port 16 cycles after its capture. A read of a port
       whose lock has just risen must end with ``PORT_DOWN``, and the first
       read once its lane is ``UP`` must return the endpoint's data. After
       the upstream lock and ``rst_core_n`` the first reads sent once the
       lane is ``UP`` and the parent's credit reset is acknowledged must
       return their data
   * - ``top_upset``
     - Registers Section 3
     - Commands in all three positions, time messages, slow-control reads
       to every port and an equalization update on port 0, with
       ``POS_LIMIT``, trunk masks, broadcast accept and thresholds away from
       their reset values. At 24 random times one bit of one copy of a
       random voted register is flipped through the hook of Section 10, in
       the register block, the time unit or a domain controller. Each
       upset must raise ``VOTE_REPAIRS`` by exactly one, leave
       ``VOTE_FATALS`` alone and set its group bit in ``UPSET_STATUS`` and
       the ``VOTE_REPAIR`` interrupt. The written registers must read back
       unchanged and the scoreboard must stay clean. The bound checker
       asserts the repair at the next rising edge
   * - ``top_upset_double``
     - Registers Section 3
     - The same traffic, with two copies of one register flipped at
       different bits, eight times. Each event must raise ``VOTE_FATALS``
       by one, leave ``VOTE_REPAIRS`` alone, set the fatal bit of its group
       and the ``VOTE_FATAL`` interrupt, and leave the value unchanged
   * - ``top_fair``
     - Requirement 4
     - Weights 1 to ``NUM_DOMAINS``, every domain backlogged with 16-word
       block reads, reply share per domain over 20,000 frames. With
       ``+flood=1`` and ``REPLY_PACE`` set from the uplink credit loop, the
       99th-percentile reply latency of domain 1, counted from the frame in
       which its request reaches the hub, is measured alone and beside
       domain 0 flooding
   * - ``top_fc_corners``
     - Sections 6.1 to 6.3, Section 7, corner case
     - Upstream throttle-on and time sync in positions 0 and 1, and two
       generic codes beside an upstream throttle-on in position 2, with
       masks that share a domain. A local throttle-off of domain 0 in a
       frame whose upstream throttle-off of domain 2 is in position 1 and a
       generic code of domains 0 and 1 in position 0, and in another frame
       in position 0 beside a generic code of domain 0, three times each. A
       timed command whose fire frame and the 11 frames after it have
       positions 0 and 1 taken by upstream, so that it leaves late. Inserts
       50 frames and one frame before the current count, which must be
       rejected. The bench counts the port frames with commands in more than
       one position and in all three, and both counts must be above zero
   * - ``top_regs_meet``
     - Registers Section 2.3, interface Section 11
     - The cycle in which an in-band access executes is taken from the
       ``irq`` pin after an in-band write of ``IRQ_ENABLE``. An APB access
       to ``TQ_FIRE_LO`` is then executed from 5 cycles before to 4 cycles
       after an in-band access to the same register, for each pairing of
       read and write. The data must show the APB access first exactly when
       it executes no later than the in-band access would alone
   * - ``top_sc_corners``
     - Slow control 3.1, corner case
     - Hub requests with the undefined operations 5, 8, 12 and 15, which end
       with ``BAD_OP``. Sixteen reads outstanding on port 1 with ``QUOTA``
       16 and a reply delay of 300 frames. Three rounds of 16-word block
       reads of every domain with ``POOL_CELLS`` at 4, and ``POOL_FREE``
       reading 4 before and after them. Block reads of the domain registers
       that reserve every reply cell while the parent holds its staging
       entries for 4000 frames, so that the uplink has no credit. ``POOL_FREE``
       must read 0 with all 16 reads open, every reply must match once the
       credits return, and ``POOL_FREE`` must read its reset value after
   * - ``top_sc_admit_tag``
     - Slow control 3.1 and 3.6
     - Port 1 serves domain 1 with ``QUOTA`` 1, so it has no shared link
       tag. A read of domain 2 to port 1 must end with ``ST_BAD_ROUTE``
       within 400 cycles, and reads of domain 2 to port 2 and of domain 3
       to port 3, sent behind it, must end normally. ``SC_REJECTS`` steps
       by one
   * - ``top_sc_admit_cells``
     - Slow control 3.1 and 4.3
     - ``MIN_CELLS`` of domain 2 at 8 and ``POOL_CELLS`` at 4. A 16-word
       block read of domain 2 must end with ``ST_BAD_ROUTE`` within 400
       cycles, and reads of domain 2 to port 6 and of domain 3 to port 3,
       sent behind it, must end normally, as must a 12-word block read of
       domain 2 after them. ``SC_REJECTS`` steps by one
   * - ``top_sc_admit_quota``
     - Slow control 3.6, corner case
     - Port 1 serves domain 1 with ``QUOTA`` 2, and its one shared tag is
       held by a read of domain 3 that the endpoint answers after 1500
       frames. A read of domain 2 to port 1 must still wait 600 cycles
       later. A write of ``QUOTA`` 1 then leaves no shared tag, and the
       waiting read must end with ``ST_BAD_ROUTE`` within 400 cycles of the
       write. Reads of domains 2 and 3 sent after it and the read that held
       the tag must end normally. ``SC_REJECTS`` steps by one
   * - ``top_lane_states``
     - Interface Section 5.1
     - On port 2, with ``LOCK_GOOD`` at 255 so that ``CHECK`` lasts 255
       frames and ``LOSS_BAD`` at 4, SerDes lock losses during ``PHASE``
       and ``CHECK``. Then one frame with bit errors 150 frames into
       ``CHECK``, after which the lane must not be read in ``ALIGN`` or
       ``PHASE`` and must not be read ``UP`` until 255 frames (less 4
       frames of slack) after the errors were sent. Then bit errors in 6
       and then in 64 frames in a row during ``CHECK``. The fiber records
       the words sent with and without their flips, and the test applies
       the rule of Section 5.1 to them from the clean stream's word 0. When
       that gives 4 bad frames in a run, the lane must be read in ``ALIGN``
       or ``PHASE`` before it is read ``UP``. Otherwise it must stay out of
       ``ALIGN`` and ``PHASE`` and must not be read ``UP`` until 255 frames
       (less 4 frames of slack) after the last error. The check after the
       run of 6 is made only with ``+check_runs=1``
       (``top_lane_check_runs``). A capture
       reselect during ``CHECK`` follows. The lane must come back up, and
       ``PORT_RELOCKS`` and ``PORT_LOSTS`` must count. Then 8 bad frames
       while ``UP``, after which the lane must leave ``UP``, lock again and
       count one more loss in ``PORT_LOSTS``
   * - ``top_lane_drift``
     - Interface Section 5.2
     - The words of port 3 are delayed in 100 ps steps to 600 ps short of
       the low-margin zone of the path in use, then by 12 ps every 100
       cycles until the lane changes path. This is done into the zone of
       each path in turn. Each switch must raise ``CAP_SWITCH``, and the
       lane must come back up on the new path
   * - ``top_lane_wrap``
     - Interface Sections 5.1 and 5.2
     - Before reset release the words of port 3 and of the upstream lane
       are delayed so that each lane first locks 30 ps ahead of a
       ``clk_core`` rising edge, on the falling-edge path with
       ``CAP_LATE`` set. Both then drift later by 1 ps every 400 cycles,
       60 ps in all, through the wrap of the phase, under random commands,
       reads and block reads of port 3, and 8,000 cycles follow. Both
       lanes must be read ``UP`` at every read of ``PORT_STATUS``, taken
       back to back, and keep the falling-edge path. ``PORT_LOSTS``,
       ``PORT_RELOCKS`` and the error counters must stay at zero,
       ``LANE_LOST`` and ``CAP_SWITCH`` must stay low, every request must
       end with the reply of the far end, and the averaged phase of each
       lane must end above 3T/4. ``+start_ps`` and ``+port`` set the start
       phase and the port. Fails on the design as it stands (see
       ``doc/known_issues.rst``)
   * - ``top_eq_corners``
     - Section 9.2, corner case
     - With no commands, a fine-only update and a parity change on port 0,
       then on port 1 an increase, a fine-only update and a decrease, each
       replaced by a second push 10 frames later. Then on port 2 an
       increase, a fine-only update and a parity change, each for a frame 10
       frames past, which must raise ``EQ_CANCEL``. Then on port 3 increases
       requested 60, 68, 63 and 64 frames ahead at reset values of
       ``EQ_STEP``. Then, at ``SIZE`` 3 and ``SPACING`` 128, decreases with a
       drop of 40 frames to (10, 0, 0) requested 70, 72, 76 and 73 frames
       ahead, each after an increase to (50, 0, 100) whose first step leaves
       a fine code of 3 in force, so every decrease lowers the fine code and
       ends in one step at its frame A. The ``EQ_SETTING`` write of
       these is placed so that it executes in the cycle before a selector
       decision, so the frame being assembled is the same whether the
       request is taken in that cycle or in the next. ``EQ_CANCEL`` and
       ``EQ_DONE`` must be raised exactly when the model cancels or ends a
       series. ``PORT_EQ``, ``PORT_EQ_STEPS`` and ``PORT_EQ_END`` must match
       the model's setting in force, steps left and end frame 24 frames
       after frame A has left the buffer at its new depth, read where no
       step of the port is in its buffer. Only the requests 60 and 63
       frames ahead are cancelled, because the quiet frames ahead of a
       lower fine code are gone (interface Section 9.2). The
       leads 60, 68, 70 and 76 hold under either reading of the request
       cycle and any other one-frame offset. The requests 64 and 73 frames
       ahead are made only with ``+lead_edges=1`` (``top_eq_lead_edges``),
       which also writes the least lead, and one frame less, in the
       decision cycle itself. There a request taken one cycle late would
       count from the frame after and cancel at 64 frames
   * - ``top_eq_steps``
     - Sections 9.2 and 9.3, both builds
     - Under random commands and slow-control reads to every port. Writes
       of ``SIZE`` 0 and ``SPACING`` 5 must read back 1 and 128. Moves of
       1, 3, 128 and 255 codes at ``SIZE`` 3, of 1, 3 and 20 codes at
       ``SIZE`` 1 and of 3 and 40 codes at ``SIZE`` 2, all at ``SPACING``
       128, each group up and back down together. ``PORT_EQ``,
       ``PORT_EQ_STEPS`` and ``PORT_EQ_END`` of every port of the group are
       read 24 frames after every step and must match the model, and
       ``EQ_DONE`` must be raised. At ``SPACING`` 1024, 3 codes up and down
       at ``SIZE`` 2 and 1 code at ``SIZE`` 1 on one port, with ``EQ_DONE``
       low until the last step. A request 10 steps into a 90-code series
       replaces it and must end at its own setting without ``EQ_CANCEL``, a
       request 10 frames ahead 5 steps into a series must raise
       ``EQ_CANCEL`` and leave the series running, and a reload of the
       frame counter 8 steps into a series must stop it at the setting in
       force with ``STOPPED`` and ``EQ_CANCEL``. Two ports are walked to
       depth 1 and then 256 codes either way, where the walks of two depths
       tie and the later arrival must be taken (depth D' for +256, depth
       D' - 1 and a walk of +256 for -256). A port placed between offsets 72
       and 300 is moved to (0, 1, 255) by a walk of -1, and a request for
       (0, 0, 0) from there, a walk of -511 that would take the predicted
       offset above 576, must be refused with ``RANGE`` and ``EQ_CANCEL``
       and leave the setting alone. A walk of -5 then clears ``RANGE``. The
       cross of every move
       with every ``SIZE`` and ``SPACING`` is not run, to keep the run
       short. Run on the large build as ``top_eq_steps_large`` with
       ``+steps_short=1``, which moves 128 codes instead of 255 at ``SIZE``
       3.

       This test and the four below it run with the slipping CDR and the
       carry model of the serializer (``dv/tb/README.rst`` Sections 3.4 and
       3.8) and the series rules of the model. Each checks every command and
       time message at the pins and every reply against the model. From the
       end of bring-up it compares the almost-full and error bits of every
       upstream frame with the model, and fails if none was compared. It also
       checks every change of the code at a serializer against the model's
       steps (cycle and code), every command and frame marker at its endpoint
       at the arrival time predicted from its cycle and code within 1 ps,
       exactly one failed frame at the endpoint per downward carry and no
       realign, and no slip of any CDR. The model places every port's capture
       offset at selection from its fibers and the endpoint's transmit
       phase, and moves it by every step (with the jump at 64), so that the
       depth choice of interface Section 9.2 is predicted. ``PORT_CRC_ERRS``,
       ``PORT_HDR_ERRS``, ``PORT_RELOCKS`` and ``PORT_LOSTS`` of every port
       are cleared at the start and must read zero at the end, so no
       upstream frame is lost at a step
   * - ``top_eq_wrap``
     - Sections 9.3 and 9.4
     - Port 1 at ``SIZE`` 3 and ``SPACING`` 128, its domain kept free of
       random commands. Setting (0, 1, 249) from reset,
       which raises the depth to 1 at A and carries downward out of depth at
       once, then an upward carry into depth to (1, 0, 5). Back down with
       upstream commands for the port's domain in the carry's frame and the
       next 10, which must postpone the carry by 11 frames with
       ``CARRY_WAIT`` set, and up again. Commands in the carry's frame S and
       the 63 after it must postpone the carry to S + 64, and commands in S
       to S + 64 must stop the series in S + 64 with ``EQ_CANCEL``. Down
       once more with commands in 70 frames in a row, which must stop the
       series at its carry with ``EQ_CANCEL`` and ``STOPPED``. Then a depth decrease at A with a walk
       to (0, 0, 249), an upward carry into parity and a downward carry out
       of parity
   * - ``top_eq_scan``
     - Sections 5.2 and 5.4
     - Every port placed by its fiber length for a capture offset at
       selection of 66, 100, 130, 186, 190, 194, 250, 262, 300, 314 or 318
       (plus 7 codes for each further group of 11 ports), then every port
       walked 255 codes up, down and up again at ``SIZE`` 3 and
       ``SPACING`` 128 under commands and reads. A walk up from an offset
       o below 319 at selection takes the jump at 64 and ends at o + 1, so
       186 and 314 end just below 192 and 320. The walk down from 66 ends
       just above 320, or the next walk up does when the lane took the jump
       at 64 early. The offset at bring-up is computed from the
       fibers, and the averaged phase and late flag read from the lane must
       agree within 3 codes. The test predicts the selection from that
       offset and the rules of Section 5.4, and after every step compares
       ``CAP_FALL``, ``CAP_HOLD`` and the lane state, except within 30 codes
       of a change. That is the overshoot of the lane's prediction at
       ``SIZE`` 3 and ``SPACING`` 128 (27 codes, interface Section 5.4) and
       3 codes of DDMTD error. Because of that overshoot a port whose
       walk ends less than 30 codes above 64 may have taken the jump at 64,
       so the test keeps a second prediction with the jump taken and
       adopts it when a later read fits only that one. Every change of Section 5.4 must be predicted in both
       directions (192, 320 and 448) together with the jump at 64, and for
       each of 192, 320 and 448 a walk must end within 8 codes below it and
       one within 8 codes above it. The round trip after
       each series is not measured, because a calibration by series takes
       246,504 frames on the small build
   * - ``top_eq_load``
     - Sections 9.2 and 9.4, slow control Section 8
     - A command to every domain in every frame, block reads of 16 words to
       ports 0 to 3 (three requests in four to those ports) and single reads
       to every port as fast as the parent has tags. Ports 0 to 3, on fibers
       of 100 m, walk 64 to 184 codes up and back. Every request must
       complete as the model predicts. During the walk up the reply buffer
       keeps its reset size, and the replies of ports 0 to 3 must have
       waited for credit in at least one frame. Their four reply streams
       share one staging group, which takes one reply per frame, and at
       100 m about 25 of a port's 32 credits are on the fibers. Once every
       request has ended, ``POOL_CELLS`` is set to 4 and the parent holds
       its reply staging for 150 frames for the walk down. The parent must
       have sent its command to every domain in the frames it had
       free. Then port 4 is sent to (0, 1,
       249), whose first step is a downward carry, which under the commands
       must stop after 64 frames with ``EQ_CANCEL``
   * - ``top_eq_parent``
     - Interface Section 3.1
     - With ``+board_pll=1``, under random commands and reads to every
       port, the parent steps its fine code 85 times by +3 codes and then
       85 times by -3 codes, one step every 128 frames. No upstream frame
       may be missing, every lane must stay ``UP``, the latency must be 16
       cycles on every frame and every command must reach its endpoint at
       its predicted time
   * - ``top_eq_jump``
     - Interface Section 9.1, testbench
     - The serializer model of port 2 is forced 3 codes up and back, which
       the endpoint's CDR must follow, then 4 and 40 codes up and back, each
       of which must make it slip by the rounded bits, fail frames and
       realign. Then the hub's upstream serializer is forced 7 codes up,
       which must make the parent's CDR slip and realign, and released
   * - ``top_eq_reverse``
     - Sections 5.4 and 9.2
     - On the bench of the series tests above, port 9 placed at a capture
       offset of 312 is walked up to 480 in two series at ``SIZE`` 3 and
       ``SPACING`` 128. The second is timed from the averaged phases read
       during the first, so that its last step comes half a slot before an
       average, and a walk down of 54 codes starts at the next slot. The
       average between those two steps moves the predicted offset down
       through 448 without a step, and the step after it changes the
       selection from falling edge, held, to direct, held. No bound
       assertion may fail, and the upstream frames are compared as in the
       tests above
   * - ``top_fc_rules``
     - Sections 4.4, 6.1 to 6.3 and 7
     - The parent moves its count by more than 16,384 frames and sends a
       time sync to every domain 24 frames ahead of the moved message, once
       with ``AUTO_SYNC`` set and once with it cleared. The hub must forward
       the sync, keep its own count and count a mismatch. The same follows
       a ``SYNC`` written to ``TIME_CTRL``, after which the hub must load the
       moved count. The count each endpoint reconstructs from its time
       messages must continue across every message except the one after a
       time sync that follows a register sync, and must stay within one
       frame of its lag behind the model. Then upstream frames with throttle
       off, FIFO clear, time sync and generic codes in position 2, which
       must be dropped, in half the rounds beside a local throttle-on of
       domain 0. Then all-domain commands in position 0, and in position 1
       in half the rounds (a command of domain 3 in the others), while
       domains 1 and 2 reach their clear level, with broadcasts accepted by
       domains 0 and 1 (the local commands wait) and by no domain (the hub
       takes the freed positions). Last, ``POS_LIMIT`` 2 with a throttle-off
       of domain 0 and a FIFO clear of domain 1 pending together, in half
       the rounds with upstream holding position 0
   * - ``top_agg_hold``
     - Section 8
     - An endpoint of domain 0 reports almost-full, then single frames of
       its port are corrupted, then a run of ``LOSS_BAD`` - 1. The port must
       keep its status, the upstream almost-full bit must stay set and no
       throttle-off may leave. Then a run of ``LOSS_BAD`` corrupted frames
       takes the lane out of ``UP``, and the port must drop out of the
       reduction. Upstream bits and commands at the ports are checked
       against the model
   * - ``top_fc_gaps``
     - Sections 6.2 and 9.2, registers Section 6
     - Upstream commands hold positions 0 and 1 for 30 frames while a
       throttle-off of domain 0 and a FIFO clear of domain 1 come up, then
       20 frames follow. This is done four times: with masks that name only
       domains 4 and 5, which the small build lacks, with all-domain FIFO
       clear and throttle-off in the 20 frames while no domain accepts
       broadcasts (``POS_LIMIT`` 1, then 3 with a timed command of domain
       2 falling due in the crowd), and with ``POS_LIMIT`` 3 and the timed
       command alone. ``DOM_WAITS`` of every domain and ``TQ_LATES`` must
       equal the model. Then ``EQ_SETTING`` pushes for port 2 whose lead is
       counted from the frame being assembled in the request cycle, two
       cycles after the execution cycle, 32,767 frames ahead (pending),
       32,768 frames ahead (``EQ_CANCEL``, the first still pending) and 100
       frames ahead, which replaces the first without a report and is
       applied at its frame. Small build only
   * - ``top_fc_full``
     - Section 8 full local queue, registers ``DOM_DROPS``, ``DOM_CLEARS``
       and ``THROTTLING``
     - Upstream commands hold positions 0 and 1, with throttle-on of domain
       2 in position 2 every third frame, for 160 frames, then position 0
       alone for 12 frames. Meanwhile the fill of domain 1 (``DOM_HOLDOFF``
       2, one member fenced) rises to 250, so that FIFO clears fill the
       local queue and one more waits, and then falls to 100, so that the
       throttle-off waits too. In the first of two rounds a member reports
       almost-full while the throttle-off waits and until the queue has
       drained. ``THROTTLING``, ``DOM_DROPS`` and ``DOM_CLEARS`` must equal
       the model. Every enabled, unfenced member must receive a throttle-off
       after its last throttle-on and one FIFO clear per count of
       ``DOM_CLEARS``, and every port the upstream commands of its domains
       in their positions. Small build only
   * - ``top_fc_move``
     - Section 8 local commands across a frame-phase move (Section 5.3)
     - Domain 1 at ``THROTTLE_ON`` 255, ``THROTTLE_OFF`` 250,
       ``CLEAR_LEVEL`` 100 and ``DOM_HOLDOFF`` 0, ``LOCK_GOOD`` 255, idle
       parent frames. The upstream lock is dropped for 80 cycles while the
       parent moves its launch by 0.9 T, so that the capture lands one
       cycle earlier or later and the frame phase moves at ``UP``. From
       ``CHECK`` on, the first member reports fill 150 in every frame
       across one earlier and one later move, and every member must receive
       one FIFO clear per count of ``DOM_CLEARS``. Then its almost-full
       toggles every three frames across four moves, with a throttle-off
       and a throttle-on each placed in the cut frame of an earlier and of
       a later move. ``+throttle_moves=2`` keeps the first two moves, one
       of each command and direction, for the large build.
       Every member must receive the same throttle commands, alternating
       on, off, on, and end on the state of ``THROTTLING``.
       ``PHASE_MOVED`` is read after every move. Commands are counted at
       the hub pins, since the endpoints realign at the move
   * - ``top_time_status``
     - Section 7, registers Sections 4 and 5
     - ``TIME_CTRL`` reads its reset value and ``AUTO_SYNC`` is cleared
       before the first upstream time message. Two messages must leave
       ``TIME_STATUS`` idle, with no load, no mismatch and no time message at
       the pins. A ``SYNC`` must read armed, the next message must load the
       counter and read locked. The parent then moves its count, which must
       read mismatch, raise ``TIME_MISMATCHES`` with the model and set the
       ``TIME_MISMATCH`` interrupt and ``irq``. A written one clears both,
       the next message sets them again, and ``irq`` falls when the
       interrupt is disabled
   * - ``top_reset_short``
     - Section 3.2 of the interface
     - ``top_reset_first`` with ``rst_helper_n`` and ``rst_core_n`` low for
       one cycle of their own clock and each lock low for two ``rx_clk``
       cycles, the fewest the SerDes model gives. A hub read is sent so
       that its head reaches the upstream input register in the cycle
       before ``rst_helper_n`` or ``rst_core_n`` is asserted. After ``rst_helper_n`` it must be
       answered with its data. After ``rst_core_n`` it must be ended by the
       parent's own timer (set to 4000 frames), the transmit words must be
       zero and ``PREADY`` low in the reset cycle, and an APB write whose
       setup phase is in the reset cycle and access phase in the first
       cycle after it must complete. The first read after the parent's next
       acknowledged credit reset must return its data

The tests ``top_all_full``, ``top_reaction``, ``top_isolation`` (with
``+babbler_sc=1``), ``top_timed`` and ``top_reset_first`` also run on the
large build, with
``dv/tb/run.sh --large``, under the names ending in ``_large`` in
``dv/tests.list``. On the large build ``top_all_full`` puts all 47 ports at
almost-full in one frame, and ``top_timed`` relocks port 0 while a timed
command for its domain is pending.

Every test checks the invariants of Section 3 in addition to the checks
named above. The reference model has its own self-test, ``dv/ref/run.sh``,
which runs hand-worked cases through the model and makes sure that the
scoreboard reports a missing, repeated, late and cross-domain command.

Every reset is tested alone while traffic runs. The table below names, for
each reset, the tests that check the hub in the first cycle, the first
in-band access and the first frame after the reset ends.
``top_reset_inband`` is a known failure.

.. list-table:: Reset tests
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Reset
     - Traffic during the reset
     - APB access in the first cycle
     - First in-band access
     - First frame
   * - ``rst_core_n``
     - ``top_reset``, ``top_reset_inband``, ``top_reset_first``,
       ``top_reset_short``
     - ``top_reset`` (read and write), ``top_reset_inband``,
       ``top_reset_first`` (write, read back), ``top_reset_short`` (write
       with its setup phase in a one-cycle reset)
     - ``top_reset_first``, ``top_reset_inband``, ``top_reset_short``
       (caught by the reset)
     - ``top_reset_first``, ``top_reset_short``
   * - ``rst_helper_n``
     - ``top_reset``, ``top_reset_model``, ``top_reset_inband``,
       ``top_reset_first``, ``top_reset_short``
     - ``top_reset``, ``top_reset_model``, ``top_reset_inband``,
       ``top_reset_first``, ``top_reset_short``
     - ``top_reset_first``, ``top_reset_inband``, ``top_reset_short``
       (captured at the release)
     - ``top_reset``, ``top_reset_first``, ``top_reset_short``
   * - ``up_rx_lock``
     - ``top_reset``, ``top_reset_inband``, ``top_reset_first``,
       ``top_reset_short``
     - ``top_reset_inband``, ``top_reset_first``, ``top_reset_short``
     - ``top_reset_first``, ``top_reset_inband`` (after 64 cycles),
       ``top_reset_short``
     - ``top_reset``, ``top_reset_first``, ``top_reset_short``
   * - ``dn_rx_lock`` (one port)
     - ``top_reset``, ``top_reset_model``, ``top_reset_inband``,
       ``top_reset_first``, ``top_reset_short``
     - ``top_reset_model``, ``top_reset_inband``, ``top_reset_first``,
       ``top_reset_short``
     - ``top_reset_first``, ``top_reset_inband``, ``top_reset_short``
     - ``top_reset`` (upstream status), ``top_reset_first`` (transmit),
       ``top_reset_short`` (transmit)

Only ``top_reset_inband``, ``top_reset_first`` and ``top_reset_short`` run
slow control during the resets. Time messages are sent in every reset test
but are compared only in ``top_reset_model``. ``top_reset_first`` also runs
on the large build (``top_reset_first_large``). The specification gives no
shortest reset, so ``top_reset_short`` takes one cycle of the reset's own
clock. A lock low for one ``rx_clk`` cycle needs a change of the SerDes
model and is not tested.

The tests below cover the series of equalization steps of interface
Section 9 and are not yet written, because the series is not built. They
need two additions to the testbench. The SerDes model of each far end gets a
CDR that follows a phase step below half a unit interval and slips bits on a
larger one, so that the far end's header leaves its position and the link
relocks. The child-hub bench gets a first-order PLL model of 100 kHz between
the upstream recovered clock and ``clk_core``. Every test checks every
command, slow-control reply and echo against the reference model, the frame
lost at each downward carry and nothing else, the fine code at
``dn_tx_fine`` in every step frame, and no slip of any CDR model.

.. list-table:: Equalization series tests
   :header-rows: 1
   :widths: 18 30 52

   * - Test
     - Feature
     - Stimulus
   * - ``top_eq_steps``
     - Sections 9.2 and 9.3, both builds
     - Increases and decreases of 1, 3, 128 and 255 codes at ``SIZE`` 1, 2
       and 3 and ``SPACING`` 128 and 1024, under commands and slow control.
       ``PORT_EQ``, ``PORT_EQ_STEPS`` and ``PORT_EQ_END`` are read after
       every step, ``EQ_DONE`` must rise at the last. A new request in the
       middle of a series, a cancelled request and a frame-counter reload
       in the middle of a series, each checked for the setting in force,
       ``STOPPED`` and ``EQ_CANCEL``. Writes of ``SIZE`` 0 and ``SPACING``
       5 must read back 1 and 128. Run on the large build as
       ``top_eq_steps_large``
   * - ``top_eq_wrap``
     - Sections 9.3 and 9.4
     - Series across the fine-code wrap upward and downward, with carries
       into parity and into depth. An upward carry must lose no frame. A
       downward carry must lose exactly the step's frame, which must be
       empty, and the far end must stay ``UP``. Commands for the port's
       domain in the step's frame and in the next 10 frames must postpone
       the carry by 11 frames, with ``CARRY_WAIT`` set and the later steps
       moved with it. Commands in 64 frames in a row must stop the series
       with ``EQ_CANCEL``
   * - ``top_eq_scan``
     - Sections 5.2 and 5.4
     - Ports placed at capture offsets on both sides of 64, 192, 320 and
       448 and at the edges of every range of Section 5.2, each taken
       through series of 255 codes up and down. Each selection change must
       fall at its offset with no word lost or repeated, ``CAP_HOLD`` must
       read as predicted, and the round trip measured after each series
       must not change by more than the DDMTD error
   * - ``top_eq_load``
     - Sections 9.2 and 9.4, slow control Section 8
     - Full slow-control load on the ports in a series, 16-word block reads
       waiting for credit, several requests outstanding per port, and a
       command in every frame. No request may fail, and a downward carry
       under commands in every frame must stop as specified
   * - ``top_eq_parent``
     - Section 3.1
     - The hub as a child hub. The parent model steps the hub's upstream
       phase through series of 255 codes both ways at ``SIZE`` 3 and
       ``SPACING`` 128, with commands and slow control. No frame may be
       lost and the latency must be 16 cycles on every frame
   * - ``top_eq_jump``
     - Section 9.1
     - The testbench moves one port's serial stream by 4 codes at once,
       above half a unit interval. The CDR model must slip, the far end
       relock and the test see it, so that the checks of the other tests
       are shown to catch a slip

The reviews of equalization in steps, of the ordered lost-reply failure and
of the built design named the tests below. Those not yet written are listed
in ``doc/known_issues.rst`` Section 1.5. The cases of the unit benches are
there because the cycle of an event can be set exactly. The others run at
the top level, because they need
the transmit and receive lanes of a port, a far end that answers requests or
a tree of two hubs. The top-level tests need the CDR and PLL models above,
and ``top_eq_tree`` and ``top_eq_tree_steps`` also need a bench with a child
hub under the hub.

.. list-table:: Tests of the review of equalization in steps and lost replies
   :header-rows: 1
   :widths: 18 14 68

   * - Test
     - Level
     - Stimulus and checks
   * - ``eq_ladder``
     - Top level
     - A port selected at capture offsets 100, 200 and 300 takes a request
       from (0, 0, 0) to (0, 1, 44), then one to (1, 0, 88), then one to
       (0, 0, 0), with replies flowing. No ``CAP_SWITCH``, no upstream frame
       lost and no ``ST_LINK_DOWN``. A request that no depth keeps in range
       must be refused with ``EQ_CANCEL`` and ``RANGE``, leaving the series
       in force. A cover point records a candidate walk whose predicted
       offset passes 576 (interface Sections 5.4 and 9.2)
   * - ``eq_carry_hold``
     - Top level
     - Commands for the port's domain in every frame across a downward carry
       until its series stops, then the same with a replacing request and
       with a reload during ``CARRY_WAIT``, and the worst run of 192 held
       frames with ``SC_TIMEOUT`` at the longest round trip plus 384 cycles.
       Slow-control frames must resume in the next free frame and every
       request must complete without ``ST_TIMEOUT`` (interface Section 9.4)
   * - ``cal_replace``
     - Unit, ``cal_unit``
     - A software request on one port during a round, and another during the
       final series. ``CAL_DONE`` must follow, with that port in ``ERROR``
       and ``ERROR_PORT`` and every other port calibrated (interface
       Section 9.6)
   * - ``top_eq_tree``
     - Top level
     - Two levels of hubs with fibers drawn from 1 m to 100 m at both levels,
       the parent calibrated first and the trunk residual written to the
       child's ``CAL_TARGET``. Every endpoint's modelled marker arrival must
       lie within 100 ps of every other (interface Section 9.7)
   * - ``top_eq_tree_steps``
     - Top level
     - Parent and child series at ``SIZE`` 2, coincident steps of one sign
       and a CDR model that settles in 32 frames. No far-end bit slip is
       allowed. A run at ``SIZE`` 3 on the child must show the slip that the
       rule avoids (interface Section 9.2)
   * - ``eq_predict``
     - Unit, ``rx_lane_unit``
     - A series at ``SIZE`` 3 and ``SPACING`` 128, and one at reset values,
       through every threshold of Section 5.4 and the jump at 64. The true
       offset from the bench must lie at least 5 codes inside both ranges at
       each change at ``SIZE`` 3 and 27 codes at reset values
   * - ``eq_carry_busy``
     - Top level
     - Calibration of a port whose final series carries downward under a
       command for its domain in every frame, which must stop with
       ``CAL_ERROR`` and ``ERROR_PORT``, then the same with one frame in 64
       free of commands, which must complete (interface Section 9.4)
   * - ``sc_loss_order``
     - Unit, ``sc_unit``, both builds
     - The lost word of a 16-word block read and the cycle of the last
       select before the loss swept over eight cycles, some runs with the
       select stage stalled by hub completions. Every word before the loss
       in its place, no later word accepted, and the port failed once the
       counted replies have drained (slow control Section 5.2)
   * - ``sc_loss_expiry``
     - Unit, ``sc_unit``, both builds
     - An expiry and a link loss swept across the wait of a lost-reply
       failure. Both builds must deliver the same words, with one generation
       step and one credit reset (slow control Sections 5.2 and 7.3)
   * - ``sc_never_tag``
     - Unit, ``sc_unit``, both builds
     - Port 1 with ``port.dmask`` 0x02 and quota 1 leaves domain 2 no link
       tag. Its read must end with ST_BAD_ROUTE and one ``sc_reject``
       without reaching the port, while reads of other ports complete. A
       read of domain 2 that waits for the one shared tag of quota 2, held
       by a slow read, must go on waiting until quota 1 is written and then
       end the same way before the slow read. With quota 2 again the read
       completes (slow control Section 3.1)
   * - ``sc_never_cells``
     - Unit, ``sc_unit``, both builds
     - Domain 1 with ``dom.min_cells`` 8 and ``glb.pool_cells`` 4. A 16-word
       block read to a port and one to the hub must end with ST_BAD_ROUTE
       and one ``sc_reject`` each without reaching the port. A 12-word block
       read that waits for cells held by a slow 8-word read must go on
       waiting until ``glb.pool_cells`` 3 is written and then end the same
       way before the slow read. A read of a domain with no cells at all is
       dropped without a reply, counted and holds no pool entry. Once cells
       are set again the reads complete (slow control Section 3.1)
   * - ``sc_never_share``
     - Unit, ``sc_unit``, small build
     - Domains 0 and 1 of weights 1 and 3 are kept backlogged on the two
       shared tags of port 0 (quota 4, endpoint delay 100 frames). Each
       read of domain 0 is followed by a read that port 1 can never carry
       for it and by a 16-word block read beyond its 8 + 4 cells, both
       completed at once. Over 8,000 frames both FIFOs must hold a head in
       every cycle, the admission turns must alternate between the two
       domains, the deficit of domain 0 must be the same after each of its
       completions as before, apart from one gain round for the block read,
       and the shared tags must be granted within 3 % of the weights, at
       least 200 in all. Every completion ends with ST_BAD_ROUTE and one
       ``sc_reject`` (slow control Section 3.6)
   * - ``sc_crc_join``
     - Unit, ``sc_unit``, both builds
     - Six frames in a row on the upstream lane. The head of a write to
       port 0 passes CRC, its two bodies and the head of a read to port 1
       fail, and the two bodies of the read pass. No head may reach any
       port and no request any endpoint, at either address or at the joined
       one, ``sc_reject`` must not step and no reply may reach the parent.
       A 6-word block read to each port must then reach its endpoint with
       tag, generation, domain, operation, address and data intact and
       complete (slow control Section 2.1)
   * - ``sc_crc_between``
     - Unit, ``sc_unit``, both builds
     - A good head of a write to port 1, one frame of kind ``CMDS`` with a
       bad CRC and the two good bodies. The request must be dropped, with
       the checks of ``sc_crc_join`` (slow control Section 2.1)
   * - ``falling_edge_wrap``
     - Unit, ``rx_lane_unit``, both lanes
     - A falling-edge lane locked just past a core edge with the late flag
       set drifts through the wrap of phi and back in 40 updates. The late
       flag must change twice and the capture edge never, and the lane
       must stay ``UP`` without a relock and pass at least 1,200 frames
   * - ``follow_failed_frames``
     - Unit, ``rx_lane_unit``, downstream-facing lane
     - Three fine-code changes, each opening a follow window, and in each
       window two frames in a row with a bad CRC. Each failed frame must end
       one cycle late with a bad frame end (6 in all), and the lane must
       stay ``UP`` without a relock
   * - ``eq_turn_448``
     - Unit, ``rx_lane_unit``, downstream-facing lane
     - 57 steps up at ``SIZE`` 3 and ``SPACING`` 128 from offset 318 and 40
       down, with an averaged phase after the turn that carries the
       predicted offset across 448 between two steps. The change to the
       held direct path must come at the next step down, with the true
       offset at least 5 codes inside both ranges, and no bound assertion
       may fail (interface Section 5.4)


5 Cover Points
==============

5.1 Event Checks
----------------

Each test counts the events it exists for and fails when one did not occur.
These event checks are listed below.

.. list-table:: Event checks
   :header-rows: 1
   :widths: 45 20 35

   * - Event
     - Test
     - Counted by
   * - A local command waited for a free position
     - ``top_dr1``, ``top_r4``
     - Model, and ``DOM_WAITS`` in ``top_dr1``
   * - An upstream command left beside a local throttle-on
     - ``top_dr1``
     - Bench, at the pins
   * - A port carried commands in more than one position
     - ``top_dr2``
     - Bench, at the pins
   * - FIFO clears reached the endpoint
     - ``top_r4``
     - Endpoint model
   * - Timed command passed by a reload and sent late
     - ``top_timed``, ``top_timed_reload``
     - Model and ``TQ_LATE``
   * - Timed command passed by the extra step of a move and sent late
     - ``top_timed_move``
     - Bench, at the pins, and ``TQ_LATES``
   * - Equalization update cancelled and applied
     - ``top_eq_update``
     - Model and ``EQ_CANCEL``
   * - Frame phase moved
     - ``top_r1``
     - Bench and ``PHASE_MOVED``
   * - Series of steps taken to its end, not yet written
     - ``top_eq_steps``
     - Model, ``EQ_DONE`` and ``PORT_EQ_STEPS``
   * - Step across the fine-code wrap, upward and downward, not yet
       written
     - ``top_eq_wrap``
     - Model, bench at the far end and ``CARRY_WAIT``
   * - Holding register of the crossing in use, not yet written
     - ``top_eq_scan``
     - Model and ``CAP_HOLD``
   * - Upstream frame lost to a bit error
     - ``top_crc_fc``
     - Bench and ``UP_CMD_DROPS``

5.2 Covergroups
---------------

The cover points of the plan are also written as covergroups in
``rtl/chk/nsk_cov_*.sv``, bound to the units like the checkers and listed in
``rtl/nsk_chk.f``. Most of them sample the unit's interfaces only. The
quota bins sample the forwarder's outstanding count and the timed-merge bins
sample the selector's merge flags, because neither is on an interface.

The covergroups of the lanes and of the DDMTD averager take their values as
arguments of ``sample()``, called from a clocked block of the collector.
Verilator 5.052 binds the signals that a covergroup reads to one instance of
the module, so a covergroup that reads them directly counts that instance's
events and values in every instance. A new covergroup in a module with more
than one instance must be written in the same way. The covergroups and their
bins are listed below.

.. list-table:: Covergroups
   :header-rows: 1
   :widths: 24 16 60

   * - Covergroup
     - Unit
     - Bins
   * - ``cg_fc_arb_position``
     - ``nsk_fc_arb``
     - Kind of the command in positions 0 and 1 (none, throttle on,
       throttle off, FIFO clear, time sync, generic) and in position 2 (none,
       throttle on, any other kind illegal). Source of positions 0 and 1
       (upstream, hub, upstream merged with hub)
   * - ``cg_fc_arb_merge``
     - ``nsk_fc_arb``
     - Local command merged into an upstream command, into another local
       command, timed command placed and merged, throttle on in position 2
       from upstream, from a local domain, and from both
   * - ``cg_time_timed``
     - ``nsk_time``
     - Timed command fired on time, fired late after waiting for a
       position, fired late as a head that was already overdue (after a
       reload, a frame-phase step or a late head ahead of it), insert
       rejected as not after the current count, insert rejected as not after
       the last entry. A late report without a send is an illegal bin
   * - ``cg_time_move``
     - ``nsk_time``
     - Frame-phase move with the usual count step, and with the extra step
       of a move to an earlier capture
   * - ``cg_rx_lane_state``
     - ``nsk_rx_lane``
     - Each of the 12 transitions of the lock state machine
   * - ``cg_rx_lane_relock``
     - ``nsk_rx_lane``
     - Relock cause (first lock, SerDes or word loss, bad frames, capture
       edge moved), capture path and late capture at lock
   * - ``cg_rx_lane_switch``
     - ``nsk_rx_lane``
     - Low-margin path switch to the direct and to the falling-edge path
   * - ``cg_rx_lane_follow``
     - ``nsk_rx_lane``
     - Frame realigned, bad frame end cut, and a change of the late flag
       outside a follow window with the lane kept ``UP``
   * - ``cg_tx_lane_eq``
     - ``nsk_tx_lane``
     - Update that keeps, increases or decreases the depth, and one that
       changes the parity, each crossed with applied and cancelled
   * - ``cg_tx_lane_series``
     - ``nsk_tx_lane``
     - Not yet written. Series of more than one step taken to its end,
       replaced and stopped. Step with an upward carry, with a downward
       carry taken at once and after a postponement, and a carry that
       stopped the series
   * - ``cg_rx_lane_hold``
     - ``nsk_rx_lane``
     - Not yet written. Holding register taken into use and released, and
       each predicted selection change of interface Section 5.4
   * - ``cg_ddmtd_wrap``
     - ``nsk_ddmtd_avg``
     - Sample within 16 half counts below the 478 wrap or above 0, and
       consecutive samples of one lane on both sides of the wrap
   * - ``cg_sc_merge_status``
     - ``nsk_sc_merge``
     - Every reply status sent upstream
   * - ``cg_sc_merge_credit``
     - ``nsk_sc_merge``
     - Credit reset from upstream and towards a downstream port
   * - ``cg_sc_merge_drr``
     - ``nsk_sc_merge``
     - Reply of each domain sent while every domain holds reply cells
   * - ``cg_sc_merge_cells``
     - ``nsk_sc_merge``
     - Reservation taken from the pool after the domain's minimum is spent,
       reservation refused for lack of pool cells
   * - ``cg_sc_fwd_quota``
     - ``nsk_sc_fwd``
     - A port at its quota below 16 and at 16
   * - ``cg_regs_meet``
     - ``nsk_regs``
     - APB access to the register of an in-band access in flight, read and
       write from each side

5.3 Coverage Run
----------------

``make coverage`` (``dv/coverage.sh``) builds the small testbench once with
line, branch and user coverage and runs the tests of
``dv/coverage_tests.txt``, two at a time (``COV_JOBS``). It prints the line
and branch figures of every RTL file, then every covergroup bin with its
count. Checker and covergroup files are not counted in the line and branch
figures.

The run fails when lines or branches are below 90%, when a test leaves no
data, when an illegal bin is hit, or when any bin is unhit that is not listed
in ``dv/cov_exclusions.txt``. That file holds only bins that cannot be
reached at the top level, each with its reason, and a hit on such a bin also
fails the run. ``dv/cov_known_unhit.txt`` names, for each wanted bin that no
measured run has hit, the test meant to hit it. Those bins are printed as
``KNOWN UNHIT`` with that test. Like the tests in ``dv/known_failures.txt``
they do not fail the run, and each is listed in ``doc/known_issues.rst``. A
listed bin that is hit fails the run, so the list holds exactly the bins that
the last measured run left unhit.
A test that fails still gives its data to the run.

6 Figures
=========

The tests print each measured figure as one ``FIGURE`` line with its count,
minimum, maximum, mean and 99th percentile. The figures and their targets are
listed below.

.. list-table:: Figures
   :header-rows: 1
   :widths: 25 30 20 25

   * - Figure
     - Target
     - Unit
     - Test
   * - ``hub_latency``
     - 16 on every port
     - core cycles
     - every top test
   * - ``reaction_upstream``
     - at most 2 after c
     - core cycles
     - ``top_reaction``
   * - ``reaction_ports``
     - at most 8 after c, less equalization
     - core cycles
     - ``top_reaction``
   * - ``arrival_spread``
     - at most 100
     - ps
     - ``top_cal``
   * - ``reply_share_dom<d>``
     - within 3% of the weight share
     - replies
     - ``top_fair``
   * - ``reply_latency_dom1``
     - p99 raised by at most 8 by a flood
     - frames
     - ``top_fair +flood=1``

The hub latency over 200 upstream relocks and 200 relocks of every
downstream port, each at a random bit offset and, with ``+new_phase=1``,
which both targets pass, at a new random launch phase of the far end, is
measured by ``make latency`` on the small build and by
``make latency_large`` on the large build. ``make latency`` runs
``top_latency`` with ``+relocks=200 +new_phase=1`` on seed 1. ``make latency_large``
runs ``dv/tests/top/latency_runs.sh``, which starts ``top_latency`` with
``+relocks=25`` on seeds 1 to 8, two at a time, and passes only if every run
passes, the relocks add up to 200 upstream and 200 on every downstream port,
and every latency seen is 16. Each run starts from its own reset and first
lock, which are not counted. Both targets are kept out of continuous
integration because of their length.

7 Results
=========

The tests were last run on the small build, seed 1, with the unit RTL as it
stood while this plan was written. The results are listed below.

.. list-table:: Last results
   :header-rows: 1
   :widths: 28 12 60

   * - Test
     - Result
     - Figures and reason
   * - ``ref_selftest``
     - pass
     - 98 checks
   * - ``top_isolation``, ``top_dr1``, ``top_dr2``, ``top_crc_fc``,
       ``top_eq_update``
     - pass
     - ``hub_latency`` 16 in every sample
   * - ``top_r4``, ``top_all_full``, ``top_timed``
     - pass
     -
   * - ``top_reaction``, and with ``+odd=1``
     - pass
     - ``reaction_upstream`` 1 to 2, ``reaction_ports`` 6 to 7
   * - ``top_r1``
     - pass
     - three phase moves, ``hub_latency`` 16 in every sample
   * - ``top_cal``, and with ``+helper_jitter_ps=20``
     - pass
     - ``arrival_spread`` 41.2 ps and 34.2 ps
   * - ``top_cal_spread``
     - pass
     - 1103 checks, ``arrival_spread`` 37.2 ps, lane phases after
       calibration within 0.96 count of the prediction
   * - ``top_cal_jitter`` with ``+core_jitter_ps=4 +helper_jitter_ps=20``
     - pass
     - 1013 checks, ``arrival_spread`` 52.2 ps, lane phases after
       calibration within 0.23 count of the prediction
   * - ``top_cal_wrap``
     - pass
     - 8240 checks, ``arrival_spread`` 42.4 ps
   * - ``top_sc``
     - pass
     - 300 requests, 577 replies matched
   * - ``top_fair``
     - pass
     - 667, 1333, 2000 and 2666 replies for weights 1 to 4 over 20,000
       frames
   * - ``top_all_full_large``
     - pass
     - 47 ports at almost-full in one frame, three times, 1137 checks
   * - ``top_reaction_large``
     - pass
     - ``reaction_upstream`` 1 to 2 over 47 ports, ``reaction_ports`` 6 to
       7 over 277 samples
   * - ``top_timed_large``
     - pass
     - 2667 checks, port 0 relocked while a command for domain 0 was
       pending
   * - ``top_isolation`` on the large build
     - pass
     - 2462 checks without ``+babbler_sc=1``, and 2468 checks with it
       (``top_isolation_large``, 121 requests and 121 replies)
   * - ``top_sc`` on the large build (``make top_sc_large``)
     - pass
     - 2557 checks in 141.6 s of wall time and 121.7 s of CPU on a built
       testbench, and 616 s of wall time and 650 s of CPU with the build
       of the large testbench, measured with ``/usr/bin/time`` on two
       cores of a loaded machine. A later run of ``make top_sc_large`` on a
       more heavily loaded machine took 154.5 s of CPU and 630 s of wall
       time. It is not in ``dv/tests.list``, because
       continuous integration already spends about 1,300 s of CPU on the
       large build
   * - ``top_fair`` on the large build
     - stopped
     - Stopped after 282 s of wall time, still before the share window
       of 20,000 frames, so it has no result. It is not in
       ``dv/tests.list`` for its length
   * - ``top_fair`` with ``+flood=1`` on the large build, seed 2
     - pass
     - 2336 checks, ``reply_latency_dom1`` p99 54 frames alone and 57
       frames with the flood (9.1 m uplink, pace 2), in 957 s of wall time
       (313 s CPU). It is not in ``dv/tests.list``, because it takes more
       than 3 minutes on a loaded machine
   * - ``top_latency`` on the large build, eight seeds of 25 relocks
       (``make latency_large``)
     - incomplete
     - 8 of 200 upstream relocks (4 on each of seeds 1 and 2), each with a
       relock of every downstream port, with no latency error, when the
       runs were stopped. Two runs at a time took about 3 minutes per
       relock each on a loaded machine, after a build of about 100 minutes. An
       earlier single run of 200 relocks reached 70 with no latency error
       before it was stopped
   * - ``top_reset_first``
     - pass
     - 141,575 checks on seed 1 and 142,760 on seed 2. Latency 16 on
       every checked frame of every port. The first frame after
       ``rst_helper_n`` and after the lock of a port (2, then 5) was taken
       2 cycles after the event and left every port 16 cycles later. The first frame forwarded after the upstream
       lock and after ``rst_core_n`` was taken between the last status
       read that showed the lane down and the first that showed ``UP``.
       The read of the port just after its lock rose ended ``PORT_DOWN``,
       and every first read after a reset returned its data. Of the
       background reads, 6 were lost at the upstream lock and 34 and 43
       at ``rst_core_n``, where losses are allowed
   * - ``top_reset_inband``
     - pass
     - 312,904 checks. A request in flight at ``rst_core_n`` may end
       ``LINK_DOWN``, because the parent model ends its open requests so
       when the hub's upstream words go to zero (interface Section 3.2)
   * - ``top_upset``, ``top_upset_double``
     - pass
     - 648 and 445 checks. Their earlier failures came from the loss of
       port 0's receive lane after the test's equalization update, which
       the follow window now prevents
   * - ``top_isolation_sc``
     - pass
     - Seed 2, 460 checks (Section 11.4)
   * - ``top_fair`` with ``+flood=1``, seeds 2 and 5
     - pass
     - ``reply_latency_dom1`` p99 51 to 59 frames (73.5 m uplink, pace 5)
       and 47 to 50 frames (20.9 m uplink, pace 2). Seed 2 is at the limit
       of 8
   * - ``top_fc_rules``
     - pass
     - 775 checks on seed 1 and 568 on seed 2, with no scoreboard error over
       2407 commands and 88 time messages. The hub kept its count after
       both upstream time syncs and loaded once after the register sync.
       68 position-2 codes were dropped, 10 freed positions were taken by
       the hub (168 to 170 local waits while domains 0 and 1 accepted
       broadcasts), and 3 frames carried two hub commands at
       ``POS_LIMIT`` 2

7.1 Coverage Results
--------------------

``make coverage`` was run by ``.ci/run`` on the small build, from the runs
of the tests that the test stage made on the shared coverage build. The
results are listed below.

.. list-table:: Coverage results
   :header-rows: 1
   :widths: 40 20 40

   * - Measure
     - Target
     - Result
   * - Lines of ``rtl/`` outside the checkers
     - 90%
     - 97.6%
   * - Branches of ``rtl/`` outside the checkers
     - 90%
     - 96.9%
   * - Covergroup bins
     - every bin hit or excluded
     - 106 of 106 hit, none excluded, none known unhit

The run before it gave 96.7% of lines, 95.6% of branches and 88 of 106
bins, and was made before the lane and DDMTD covergroups passed their values
to ``sample()``. Its 18 unhit bins were the relock causes ``edge_moved`` and
``serdes``, the lane transitions out of ``CHECK`` and ``PHASE`` and from
``UP`` to ``CHECK``, both capture-path switches, an empty free-cell map, and
every ``cg_tx_lane_eq`` bin of an applied update or a decrease. The lane and
DDMTD bins of that run counted the events of one lane only, so its hits on
them are not evidence either. ``cg_tx_lane_eq`` also gave a cancel in the
cycle after a push to the update before it. A replaced update ends without a
cancel pulse (``top_eq_corners`` replaces three and sees none), so a cancel
is now counted with the latest push.

After these changes the bins were measured with the coverage model, one test
at a time, by ``COVERAGE=1 dv/tb/run.sh <test> 1`` and ``verilator_coverage``
on the data files. The runs were ``top_eq_corners``, ``top_lane_states``,
``top_cal_wrap``, ``top_cal``, ``top_eq_update``, ``top_crc_fc``,
``top_isolation``, ``top_smoke``, ``top_sc_corners``, ``top_lane_drift``,
``top_reset``, ``top_timed``, ``top_r1`` and ``top_dr1``, all passing. Every
bin of ``cg_tx_lane_eq``, ``cg_rx_lane_state``, ``cg_rx_lane_relock``,
``cg_rx_lane_switch`` and ``cg_ddmtd_wrap``, and the empty free-cell map,
was hit, so ``dv/cov_known_unhit.txt`` is empty. The tests that hit the 18
bins and the bins that only the new stimulus reaches are listed below.
``make coverage`` has not been run since, so the figures in the table above
are still those of the earlier run.

.. list-table:: Bins hit after the sampling change
   :header-rows: 1
   :widths: 55 45

   * - Bins
     - Tests
   * - ``cg_tx_lane_eq``: ``cp_end.applied``, ``cp_step.decrease``,
       ``x_step_end.increase_x_applied``, ``decrease_x_applied``,
       ``x_parity_end.kept_x_applied``
     - ``top_eq_update``, ``top_eq_corners``
   * - ``cg_tx_lane_eq``: ``x_step_end.decrease_x_cancelled``
     - ``top_eq_update``
   * - ``cg_tx_lane_eq``: ``x_step_end.same_x_applied``,
       ``x_parity_end.changed_x_applied``
     - ``top_eq_corners``
   * - ``cg_tx_lane_eq``: ``x_step_end.increase_x_cancelled``,
       ``same_x_cancelled``, ``x_parity_end.changed_x_cancelled``
     - ``top_eq_corners`` (updates for a passed frame)
   * - ``cg_rx_lane_state``: ``check_align``
     - ``top_lane_states`` (64 bad frames in ``CHECK``, 6 were not enough)
   * - ``cg_rx_lane_state``: ``check_down``, ``check_phase``,
       ``phase_down``. ``cg_rx_lane_relock``: ``serdes``
     - ``top_lane_states`` (``phase_down`` and ``serdes`` also
       ``top_reset``, ``serdes`` also ``top_timed``)
   * - ``cg_rx_lane_relock``: ``bad_frames``
     - ``top_lane_states`` (bad frames while ``UP``), ``top_r1``,
       ``top_cal``, ``top_cal_wrap``
   * - ``cg_rx_lane_state``: ``up_check``. ``cg_rx_lane_relock``:
       ``edge_moved``. ``cg_rx_lane_switch``: ``to_direct``, ``to_falling``
     - ``top_lane_drift``
   * - ``cg_ddmtd_wrap``: ``cp_straddle.high_to_low``
     - ``top_cal_wrap``
   * - ``cg_sc_merge_free``: ``cp_map_empty.empty``
     - ``top_sc_corners`` (every reply cell held)

8 Formal Proofs
===============

``make formal`` runs the SymbiYosys proofs and their simulation twins. The
harnesses, properties, sizes and methods are given in ``formal/README.rst``.
The proofs cover the bounded wait of the command selector, the alignment of
a receive lane, the reply buffer bookkeeping of the merger, and the staging
of the merger against a far end that keeps the credit rule.

The alignment proof holds without a bound in time for one lane of a
4-port configuration, at every bit offset and every phase, with the idle
frame and a held phase. With phase updates at most 8 core cycles apart, the
lane locks within 2560 core cycles of reset, with the header at the fixed
bit position, and stays locked. Word 0 then leaves the lane 2 core cycles
after the serializer presented it, or 3 when ``cap_late`` is reported.
Safety is proved by k-induction at depth 12. The search is proved by
induction over bitslips from two bounded lemmas of depth 66, one from reset
and one from the state that every bitslip leaves. The cycle relation is
checked modulo one frame, because the idle stream repeats. The argument and
what the proof leaves out are given in ``formal/README.rst``.

The reply buffer proofs hold without a bound in time at 4 ports, 2 domains
and 8 cells, by k-induction at depth 2. With a far end on every port that
starts a reply only while it holds a credit and answers every credit reset,
no reply finds the staging full and every holding register is written out
before the port's next reply. This holds at a staging window of 2 and of 32,
with the grant count modulo 64 and the sequence number modulo 32, from a
core reset through the double credit reset that follows it. The staging
runs as one group of four ports. The far end, its link and the cases left
out are given in ``formal/README.rst`` Section 3.

9 Not Yet Written
=================

The following parts of the plan do not exist yet:

* the description of the calibration and reset tests in
  ``dv/tests/top_cal`` (DR-3, DR-4, R-2), which use the same model and bench
  and are listed in ``dv/tests.list``. Those that fail are listed in
  ``doc/known_issues.rst``;
* the tests of the review of equalization in steps and of the ordered
  lost-reply failure (Section 4);
* the equalization series tests of Section 4 and the covergroups
  ``cg_tx_lane_series`` and ``cg_rx_lane_hold``, with the CDR and PLL
  models they need, which wait for the series in the RTL;
* make targets that collect every figure. ``make latency``,
  ``make latency_large``, ``make flood_sweep`` and ``make cal_spread`` print
  theirs, the others are read from the test logs.

10 Upset Injection
==================

10.1 Registry
-------------

Every ``nsk_tmr_reg`` instance has the checker ``nsk_tmr_reg_chk`` bound to
it as ``u_tmr_chk`` through ``rtl/nsk_chk.f``, so the hook exists in every
simulation that compiles the checkers and never in the product. At time 0
each checker adds its register to the class ``nsk_upset_pkg::registry``
(``rtl/chk/nsk_upset_pkg.sv``) with the hierarchical path of the
``nsk_tmr_reg`` instance and its width. The order of registration is not
defined, so a test must look registers up by path. The members of the
registry are listed below. All of them are static.

.. list-table:: Registry members
   :header-rows: 1
   :widths: 42 58

   * - Member
     - Use
   * - ``size()``
     - Number of registered registers
   * - ``name(index)``, ``width(index)``
     - Path and width of one register, index 0 to ``size() - 1``
   * - ``find(path)``
     - Index of the register with exactly this path, or -1
   * - ``match(text, found)``
     - Fills the queue ``found`` with the index of every register whose path
       contains ``text``
   * - ``flip(index, copy, bit_index)``
     - Queues an inversion of bit ``bit_index`` of copy ``COPY_A``,
       ``COPY_B`` or ``COPY_C``. Returns 0 and queues nothing if the index or
       bit is out of range
   * - ``injections``
     - Injection events applied so far, one per register per falling edge
   * - ``single_injections``, ``multi_injections``
     - Events that changed one copy, and two or three copies
   * - ``events[index]``
     - Injection events applied to one register
   * - ``log``
     - One ``flip_record_t`` (``sim_time``, ``index``, ``copy``,
       ``bit_index``) per inverted bit, in order

A path is the testbench path of the register, for example
``nsk_tb_top.dut.u_regs.g_lane[5].u_port.g_down.u_steer`` for the
steering bits of port 5. The register block contains the registers of
``doc/registers.rst`` Section 3.1 (``u_glb``, ``g_dom[d].u_dom`` and
``g_lane[p].u_port`` below ``u_regs``). The lock state machine of each
receive lane (``u_state`` in ``nsk_rx_lane``), the state of ``nsk_time``
(``u_time.u_state``) and the automatic fence state of ``nsk_dom``
(``u_dom.u_autofence``) are ``nsk_tmr_reg`` instances with ``load`` tied
high and are reached the same way. Other units that triplicate their state machines with
``nsk_tmr_reg`` join the registry without any change to the hook.

10.2 Timing
-----------

Every flip queued for a register is applied at the first falling edge of
that register's clock after the call, all together. Two copies are upset in
one event by two calls in the same time step. A call made in the time step of
a falling edge may wait for the next one, so a test should call ``flip``
after a rising edge (``@(posedge clk_core); #1``). The copy holds the
inverted value until the next rising edge, which rewrites all copies from the
vote. The effect of one event is given in the table below.

.. list-table:: Effect of an injection event
   :header-rows: 1
   :widths: 40 30 30

   * - Flips
     - Value after the rising edge
     - Counted in
   * - One copy, any bits
     - unchanged
     - ``VOTE_REPAIRS``
   * - Two or three copies, no bit in more than one copy
     - unchanged
     - ``VOTE_FATALS``
   * - One bit in two copies
     - that bit inverted
     - ``VOTE_REPAIRS``
   * - One bit in all three copies
     - that bit inverted
     - nothing

For a register of the register block, ``VOTE_REPAIRS``, ``VOTE_FATALS``,
``UPSET_STATUS`` and the interrupt bits have changed after the second
rising edge that follows the falling edge of the flip. Injection events in
different registers at the same falling edge count once, and events at
different falling edges count separately. Every unit drives its upset pulses, so a register of any unit is
counted.

10.3 Assertions
---------------

The checker asserts that a difference between the copies is gone at the next
rising edge unless the hook injected again in between, and that after a
single upset the vote equals the value written at the previous edge. The
second assertion is not checked in the cycle after an event that changed two
or three copies. A test that forces a copy itself in two consecutive cycles
breaks the first assertion.

11 Slow-Control Tests
=====================

11.1 Bench
----------

The slow-control tests in ``dv/tests/top_sc`` share the base class
``nsk_sc_base``. Requests are sent through the parent model, and replies are
decoded at ``up_tx_word``. Each reply is matched by tag and generation to
exactly one open request, and every request and reply is also passed to the
reference model ``nsk_ref_sc``, which holds the status and data expected for
every word. An endpoint register that was never written reads as its address
XOR (port << 24) XOR 0x005A0000, so a word taken from a wrong address shows
as a data mismatch. A request marked as allowed to fail may end with
ST_TIMEOUT, ST_LINK_DOWN or ST_PORT_DOWN after any number of correct words.

The model rules that the tests depend on are given below.

.. list-table:: Model rules for slow control
   :header-rows: 1
   :widths: 20 80

   * - Model
     - Rule
   * - Endpoint
     - Word n of a READ_BLOCK is read at the request address plus 4n
   * - Endpoint
     - ``drop_replies`` breaks the CRC of the next n reply heads. The bodies
       are sent unchanged, so the lane never sees four bad frames in a row
   * - Endpoint
     - ``ignore_requests`` takes the next n requests in and never answers
       them
   * - Endpoint
     - ``hold_replies`` keeps every executed reply queued until it is
       cleared, so that ports cleared together reply in the same frame
   * - Endpoint
     - ``drop_acks`` breaks the CRC of the next n ``CREDIT_ACK`` frames
   * - Endpoint
     - ``break_body`` and ``break_frames`` break the CRC of a run of frames
       that starts with the body of a given reply
   * - ``nsk_ref_sc``
     - ``staged_before_loss`` gives the replies a port stages before its
       first loss from reply frames sent in consecutive frames. Every frame
       ends a held head, whether it passed CRC or not and also in a follow
       window, and the head is kept only when that frame is a body that
       passed (slow control 2.2 and 5.1)
   * - Endpoint
     - ``in_flight_at_reset`` is the learned window less the credits the
       endpoint held when the last ``CREDIT_RESET`` with a new identifier
       arrived
   * - Parent
     - A request still open ``timeout_frames`` frames (16,000 by default)
       after its head was sent ends with ST_TIMEOUT, together with every
       other open request, and a credit reset follows
   * - Parent
     - A credit reset of any other cause, and the loss of the receive lane,
       end every open request with ST_LINK_DOWN
   * - Parent
     - The tags of requests ended by the parent are held until the matching
       CREDIT_ACK

Under uplink errors the parent can end a request that the hub still holds.
Such a request leaves the check at the pins once the parent has received the
ack, because the hub drops it on the credit reset (slow control 8.4) and no
reply may follow. The parent's own view is then checked separately. Every
request must be completed once, and every word it took must be the word sent
for that place of the request.

11.2 Tests
----------

The slow-control tests are listed below. Each is run with
``dv/tb/run.sh [--large] <test> <seed> [plusargs]``.

.. list-table:: Slow-control tests
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Stimulus
     - Checks
   * - ``top_sc_writes``
     - Writes to every endpoint and to the hub, read back by block reads,
       operations 4, 9 and 14 to the hub, hop 62, a disabled and a fenced
       port, APB and in-band reads of the former ``REPLY_PACE`` offset
     - Data read back, statuses made by the hub, ``SC_REJECTS``, the former
       offset unmapped, unpaced block reads completing
   * - ``top_sc_timeout``
     - A silent port, a port that drops one read while answering a read
       every 200 cycles, a reply after its timeout on quota 1 over 100 m, and
       a lock loss with three reads outstanding followed by a relock.
       ``SC_TIMEOUT`` is 3,000 cycles
     - Every request ends once with the status of slow control 7, within
       ``SC_TIMEOUT`` + 40 cycles of admission (measured at the pins with a
       margin of 64 cycles), and ``SC_TIMEOUTS``, ``SC_LINK_DOWNS`` and
       ``SC_STALE`` rise by one per request
   * - ``top_sc_errors``
     - Bit error rate 1.25e-4 on both directions of every link including the
       uplink for 50,000 frames, reads and 3-word block reads to random
       ports, two equalization updates, relocks of two ports and of the
       uplink, parent timeout of 3,000 frames. With ``+reset_in_relock=1``
       the uplink runs without errors from the slow reads of port 5 to the
       start of its relock, which waits until the hub holds a credit, and
       the parent repeats ``CREDIT_RESET`` until the uplink is UP again
     - Every word at the pins and at the parent is the word sent, every
       request completes once at the parent, and after the errors a full
       window of reads completes on every port
   * - ``top_sc_lost_burst``
     - Three 16-word block reads on port 1, and from the fourth reply on a
       burst of 1 to 33 reply heads lost (window + 1), then a clean block
       read. Small build and large build (``top_sc_lost_large``)
     - Every word at its address, every reply matched to one request, every
       request ended once. The block read hit by the burst ends after its
       three words with ST_LINK_DOWN for a burst shorter than the window and
       with ST_TIMEOUT otherwise (slow control 5.2)
   * - ``top_sc_follow_pair``
     - A series of 40 steps of 1 code every 128 frames on port 1, which
       keeps its follow window open. In the series three 16-word block
       reads of port 1, in each of which the frame with the body of reply k
       and the next frame, with the head of reply k + 1, fail CRC (k = 0, 6
       and 14), each followed by a read. With ``+series=0`` the same reads
       run outside a follow window
     - The block read ends with the words that ``staged_before_loss``
       gives (k) at their addresses, checked word by word at the pins and
       at the parent, then ST_LINK_DOWN. ``PORT_CRC_ERRS`` steps by 2, the
       lane stays ``UP`` with ``PORT_LOSTS`` unchanged, the series still
       has steps left, and the read after it completes. Fails on the
       design as it stands (see ``doc/known_issues.rst``)
   * - ``top_sc_flood``
     - Domain 1 reads single words, alone and then beside domain 0 flooding
       16-word block reads with every link tag the parent grants, uplink
       length from ``+uplink_m``
     - Rise of the 99th-percentile reply latency of domain 1 within 8
       frames, printed on a ``FLOOD_RISE`` line
   * - ``top_sc_uplink_short``, ``top_sc_uplink_long``
     - ``top_sc_flood`` at 1 m and at 100 m
     - As ``top_sc_flood``
   * - ``top_sc_flood_weighted``
     - ``top_sc_flood`` at 100 m with the flooding domain at weight 15 and
       the victim at weight 1 (finding SC-2)
     - As ``top_sc_flood``
   * - ``top_sc_flood_start``
     - The flood starts inside the measured window, on six ports of the
       other staging group (SC-5)
     - As ``top_sc_flood``
   * - ``top_sc_flood_group``
     - The victim's port shares its staging group with flooding ports
     - As ``top_sc_flood``
   * - ``top_sc_lost_uplink``
     - Bursts of 1 to 33 reply heads lost on the uplink by the parent during
       block reads
     - Every word against the reference model; a burst below the window ends
       with ST_LINK_DOWN at the parent, a burst of the window or more with
       ST_TIMEOUT
   * - ``top_sc_parent_window``
     - A credit reset from the parent with a whole window of replies in
       flight
     - Every credit returns and the hub spends its whole window again
   * - ``top_sc_few_credits``
     - Endpoints that keep fewer replies in flight than they are granted
     - Every reply matched, and the same endpoints use their whole window
       afterwards
   * - ``top_sc_reserve_drift``
     - The request sequence of finding SC-1, then a flood of another domain
       on every shared tag the parent allows
     - No request dropped (``SC_REJECTS`` unchanged)
   * - ``top_sc_parent_orphans``
     - Sixteen requests outstanding on slow ports, a credit reset from the
       parent, then a new request (SC-3)
     - ``CREDIT_ACK`` only after the last orphan, and the new request
       completes
   * - ``top_sc_staging_overlap``
     - One read on every port of staging group 0 (ports 0 to 5), all
       answered in the same frame, beside a read on port 7 that its
       endpoint drops. ``SC_TIMEOUT`` steps by one cycle per round, so the
       expiry falls from 8 cycles before to 31 cycles after the first reply
       of the group at the hub's pins (40 rounds). Then 14 rounds with a
       read on port 9 released up to 3 frames before or after the group,
       the last 7 with the parent holding its whole window so that the
       upstream reader waits
     - Every read ends once with ``ST_OK`` and its data, every dropped read
       with ``ST_TIMEOUT``, and ``SC_TIMEOUTS`` counts 40
   * - ``top_sc_reserve_weights``
     - Port 1 with all four domains in its mask and a quota of 6, weights
       1, 3, 5 and 7. One read of each domain is never answered, so every
       domain holds its reserved tag for the whole run, and the parent
       keeps its pool as full as its rule allows with reads of port 1,
       fewest held first. Small build only
     - Every request head at the port's pins after the four held reads
       takes a shared tag. Shares of the shared tags over 20,000 frames
       within 3 % of the weights, at most 6 tags and 2 shared tags in use
       at the pins, ``SC_REJECTS`` unchanged
   * - ``top_sc_reset_no_timeout``
     - ``SC_TIMEOUT`` at 0, a relock of port 3 and its endpoint's first
       ``CREDIT_ACK`` sent with a bad CRC, a read sent during the reset
     - ``CREDIT_RESET`` repeated 4,096 to 4,120 cycles after the first with
       the same identifier and base, the read answered after the repeat,
       ``SC_TIMEOUTS`` unchanged, then twice the window of reads
   * - ``top_sc_expiry_lookup``
     - Port 8 at 10 m with a reply delay of 20 frames. The time from the
       request head to the reply body at the pins is measured once, and
       ``SC_TIMEOUT`` is then set to it plus -6 to 28 cycles, one round each
     - Each read ends once, with ``ST_OK`` and its data and no count, or
       with ``ST_TIMEOUT``, ``SC_STALE`` and ``SC_TIMEOUTS`` one higher and
       a ``CREDIT_RESET``. One change from stale to accepted over the
       sweep, and at least one accepted round in which the port still fails
   * - ``top_sc_staging_group``
     - Every port of staging group 0 at 1 m holds two 16-word block reads,
       and port 0 four, with the replies held at the endpoints and then
       released together
     - The first 32 replies of every port arrive at line rate, port 0 runs
       out of credit with 32 replies in flight, no port of the group fails,
       every reply reaches the uplink with heads at least 4 cycles apart,
       and ``SC_LINK_DOWNS``, ``SC_STALE`` and ``SC_TIMEOUTS`` stay 0
   * - ``top_sc_window_reset``
     - Port 2 at 100 m holds four 16-word block reads while the other ports
       of its group reply beside it. Once its endpoint has 32 replies in
       flight, a credit reset is started by a timeout (``SC_TIMEOUT`` from
       0 to a value that only port 2's requests exceed) and, in a second
       round, by a relock
     - The endpoint has 32 replies in flight at the timeout reset (31 is
       accepted, see Section 11.5) and 32 at the relock, holds at most 32
       credits after the ack and exactly 32 once the staging is empty, one
       new reset identifier per round, no other port fails, then twice the
       window of reads
   * - ``top_sc_flood_staging``
     - ``top_sc_flood`` at 100 m with the parent freeing each staged reply
       17 frames after it arrives instead of 2 (``free_delay``), so that
       the credit loop is 64 frames (Section 11.3)
     - As ``top_sc_flood``
   * - ``top_fair_large``
     - ``top_fair`` on the large build, weights 1 to 8, 20,000 frames
     - Every share within 3% of its weight

CI runs ``top_sc_flood`` on seed 1 at 20 m, 50 m and 73.5 m as
``top_sc_flood_20m``, ``top_sc_flood_50m`` and ``top_sc_flood_73m``, besides
the 1 m and 100 m cases above.

Model counterexample 5 (slow control Section 11) cannot occur in the built
staging shape. Shape B gives a group its read slots two cycles apart, so no
read is in flight at the next read slot, and the pins cannot show a staging
read. ``top_sc_staging_overlap`` therefore reaches only the surroundings of
the case: back-to-back replies on every port of one group, a completion by
the hub swept over every cycle from 8 cycles before to 31 cycles after the
group's first reply at the pins (the expiry is taken as the request head at
the pins plus ``SC_TIMEOUT``, so it lies a few cycles earlier), a reply of
another group up to 3 frames either side, and the same with the upstream
reader held by the parent's credits. The bound checker of ``nsk_sc_merge``
runs throughout. Slow control Section 11 places the check of the case
itself in the unit testbench (``staging_overlap``), which ``dv/unit/sc``
does not contain yet.

``top_sc_expiry_lookup`` cannot see the staging or the lookup cycle either.
It sweeps the expiry in steps of one cycle across the reply's arrival, so
the rounds just after the change from stale to accepted include those
whose reply was staged before the expiry and looked up after it, but which
of them these are is not known at the pins.

11.3 Flood Sweep
----------------

``make flood_sweep`` runs ``top_sc_flood`` on seeds 1 to 5 at uplink lengths
of 1, 20, 50, 73.5 and 100 m on the small build and at 100 m on the large
build. It prints the rise of every run and the worst rise per build and
length, and it fails when a worst rise is above 8 frames or a run printed no
figure. Runs that ended with failed checks are counted beside the worst rise.
The logs and ``results.txt`` (build, length, seed, rise, exit status, p99
alone, p99 with the flood, ``REPLY_PACE`` and wall time per run) are kept in
``build/flood_sweep``.

The environment variables below select the runs.

.. list-table:: Flood sweep settings
   :header-rows: 1
   :widths: 30 25 45

   * - Variable
     - Default
     - Meaning
   * - ``FLOOD_SEEDS``
     - ``1 2 3 4 5``
     - Seeds of every length and build
   * - ``FLOOD_LENGTHS``
     - ``1 20 50 73.5 100``
     - Uplink lengths in metres, small build
   * - ``FLOOD_LARGE_LENGTHS``
     - ``100``
     - Uplink lengths in metres, large build (a blank skips it)
   * - ``FLOOD_JOBS``
     - 1
     - Runs at once

Two runs of one build and seed never overlap, even with ``FLOOD_JOBS`` above
1, because ``dv/tb/run.sh`` writes the same log file for every length and
reads its verdict from it.

With reply windows of 32 and no pace, ``make flood_sweep`` gave the rises
below (frames, limit 8), every run with exit status 0.

.. list-table:: Flood rise in frames with 32-reply windows
   :header-rows: 1

   * - Build
     - Uplink
     - Seeds 1 to 5
     - Worst
   * - Small
     - 1 m
     - 2, 3, 1, 0, 1
     - 3
   * - Small
     - 20 m
     - 2, 1, 2, 2, 2
     - 2
   * - Small
     - 50 m
     - 2, 1, 2, 1, 3
     - 3
   * - Small
     - 73.5 m
     - 3, 2, 1, 2, 3
     - 3
   * - Small
     - 100 m
     - 3, 1, 2, 2, 1
     - 3
   * - Large
     - 100 m
     - -1, -8, 1, 1, 2
     - 2

A negative rise means that the 99th percentile with the flood was below the
one without it, which the small number of victim replies per window allows.

``make flood_staging`` (``dv/tests/top_sc/flood_staging.sh``) runs
``top_sc_flood_staging`` on seeds 1 to 5 on the small build at 100 m, with
the parent model freeing each staged reply 17 frames after it arrives
instead of 2. Its staging time is then 19 frames and the credit loop 64
frames, the longest that a window of 32 covers (Section 11.5). The script
fails when a run printed no figure, ended with failed checks or rose above
8 frames, and it keeps its logs and ``results.txt`` in
``build/flood_staging``. ``FLOOD_SEEDS`` and ``FLOOD_JOBS`` select the runs
as for the sweep. The rises are given below, every run with exit status 0.

.. list-table:: Flood rise in frames at the parent's longest staging time
   :header-rows: 1

   * - Build
     - Uplink
     - Parent staging
     - Seeds 1 to 5
     - p99 alone
     - Worst
   * - Small
     - 100 m
     - 19 frames
     - 3, 1, 2, 2, 1
     - 39, 53, 64, 57, 49 frames
     - 3

On seed 1 the p99 alone and with the flood (39 and 42 frames) equal those
of ``top_sc_flood`` at 100 m with the parent's default staging. A single
run at 24 frames of parent staging, a 69-frame loop, gave the same 39 and
42 frames (``dv/tb/run.sh top_sc_flood_staging 1 +parent_free_delay=22``).

The tables that follow were measured on the former format with a window of
8.

The rise measured on the small build is given below for each uplink length
and seed. The runs used the testbench binary built from commit ``1c63c7d``
(reply sequence modulo 4, ``REPLY_PACE`` set from the credit loop without
the 3 frames of the hub's pipelines), each started as
``dv/tb/run.sh top_sc_flood <seed> +uplink_m=<length>``.

.. list-table:: Flood rise in frames, small build, limit 8
   :header-rows: 1
   :widths: 16 12 12 12 12 12 24

   * - Uplink
     - Seed 1
     - Seed 2
     - Seed 3
     - Seed 4
     - Seed 5
     - Worst, pace
   * - 1 m
     - 2
     - 2
     - 2
     - 4
     - 2
     - 4, pace 1
   * - 20 m
     - 3
     - 3
     - 3
     - 5
     - 3
     - 5, pace 2
   * - 50 m
     - 9
     - 9
     - 9
     - 14
     - 9
     - 14 (missed), pace 4
   * - 73.5 m
     - 11
     - 8
     - 8
     - 17
     - 9
     - 17 (missed), pace 5
   * - 100 m
     - 16
     - 15
     - 15
     - 22
     - 12
     - 22 (missed), pace 6

The sweep was then run with the reply path of the modulo-8 sequence and
``REPLY_PACE`` from the credit loop of slow control 8.3, on the small build
only, as ``FLOOD_LARGE_LENGTHS=" " make flood_sweep``. The rise is given
below.

.. list-table:: Flood rise in frames, modulo-8 reply path, small build, limit 8
   :header-rows: 1
   :widths: 16 12 12 12 12 12 24

   * - Uplink
     - Seed 1
     - Seed 2
     - Seed 3
     - Seed 4
     - Seed 5
     - Worst, pace
   * - 1 m
     - 3
     - 3
     - 3
     - 5
     - 3
     - 5, pace 2
   * - 20 m
     - 5
     - 6
     - 6
     - 7
     - 6
     - 7, pace 3
   * - 50 m
     - 9
     - 9
     - 9
     - 14
     - 9
     - 14 (missed), pace 4
   * - 73.5 m
     - 11
     - 8
     - 8
     - 17
     - 9
     - 17 (missed), pace 5
   * - 100 m
     - 17
     - 14
     - 14
     - 23
     - 15
     - 23 (missed), pace 7

In the runs at 50 m, 73.5 m and 100 m on seeds 3 and 4 of both sweeps, the
bound checker of the upstream receive lane also reported ``a_slip_settles``
at 298 us to 545 us. It is not a slow-control check.

The sweep was repeated on the small build with late binding in the upstream
sender and the receive-lane checker that is disabled while the lane's reset
source is low, on a testbench built from commit ``8fccfe8``. It was run with
``FLOOD_JOBS=2`` and ``FLOOD_LARGE_LENGTHS=" "``, in parts selected by
``FLOOD_SEEDS`` and ``FLOOD_LENGTHS`` so that the runs most likely to miss
came first. The rise is given below.

.. list-table:: Flood rise in frames, late binding, small build, limit 8
   :header-rows: 1
   :widths: 16 12 12 12 12 12 24

   * - Uplink
     - Seed 1
     - Seed 2
     - Seed 3
     - Seed 4
     - Seed 5
     - Worst, pace
   * - 1 m
     - 3
     - 3
     - 3
     - 5
     - 3
     - 5, pace 2
   * - 20 m
     - 5
     - 6
     - 6
     - 7
     - 6
     - 7, pace 3
   * - 50 m
     - 7
     - 7
     - 7
     - 11
     - 7
     - 11 (missed), pace 4
   * - 73.5 m
     - 5
     - 8
     - 8
     - 11
     - 9
     - 11 (missed), pace 5
   * - 100 m
     - 10
     - 6
     - 6
     - 15
     - 7
     - 15 (missed), pace 7

The limit is met at 1 m and 20 m on every seed and missed at 50 m, 73.5 m
and 100 m on at least one seed. Seed 4 gives the largest rise at every
length, as in both earlier sweeps. No run of this sweep reported a failed
assertion, and every run printed its figure. The p99 of domain 1 alone
depends on the seed more than on the length (38 frames on seed 1, 62 frames
on seed 3), because the p99 of about 188 samples is their second largest
value. Beside the flood, domain 1 completes only 109 to 188 replies in the
same window, against 188 alone. A read of domain 1 is not sent when the
parent model has no free tag, so the delay that the flood adds through the
parent's 16 tags is not part of the figure.

On the large build at 100 m, seed 1 gave a rise of 20 frames (p99 of 71
frames alone and 91 frames with the flood) and seed 2 a rise of 6 frames
(54 and 60 frames), both with ``REPLY_PACE`` 7, so the limit is missed there
too. They were run as ``FLOOD_LENGTHS=" " make flood_sweep`` after the
small-build parts. The large testbench took 88 minutes to compile on the
loaded machine, and the sweep was stopped before seeds 3 to 5.

11.4 Results
------------

The slow-control tests were run on seed 1 with the reply path of the
modulo-8 sequence (merged from the merger redesign) and the forwarder as it
stands on this branch, unless stated otherwise. The results are listed
below.

.. list-table:: Slow-control results
   :header-rows: 1
   :widths: 26 12 62

   * - Test
     - Result
     - Figures and reason
   * - ``top_sc``, ``top_sc_writes``, ``top_fair``
     - pass
     - 580, 651 and 296 checks
   * - ``top_sc_errors``
     - pass
     - 6,758 requests, 7,625 replies matched, 1,008 bits flipped on the
       uplink. The parent ended 27 requests by its timer and 1,868 by link
       loss, and 1,563 of them were withdrawn at the pins
   * - ``top_sc_lost_burst``
     - pass
     - Bursts 1 to 3 end the block read with ST_LINK_DOWN after its three
       words, bursts 4 and 5 with ST_TIMEOUT
   * - ``top_sc_lost_large``
     - pass
     - 2203 checks, window 8. Bursts 1 to 7 end the block read with
       ST_LINK_DOWN after its three words, bursts 8 and 9 with ST_TIMEOUT,
       and no word is out of place. Run with late binding and the
       receive-lane checker disabled during the lane's reset. On the
       modulo-4 reply path (commit ``1c63c7d``) a burst of 4 had put 11
       words of the block read 4 places early
   * - ``top_sc_timeout``
     - fail
     - The read dropped on a busy port ended with ST_TIMEOUT after 12,275
       cycles, and ``SC_TIMEOUTS`` and ``SC_LINK_DOWNS`` rose once per
       event. With the forwarder of the timeout redesign the test passed
       (463 checks)
   * - ``top_sc_uplink_short``, ``top_sc_flood`` at 20 m, 50 m and
       73.5 m, ``top_sc_uplink_long``
     - pass, pass, pass, pass, fail
     - With late binding, rise 3, 5, 7, 5 and 10 frames with
       ``REPLY_PACE`` 2, 3, 4, 5 and 7, from the flood sweep of
       Section 11.3
   * - ``top_isolation_sc`` (``top_isolation`` on seed 2 with
       ``+babbler_sc=1``)
     - pass
     - 460 checks, 115 requests and 115 replies. Run on the design with
       late binding and the receive-lane checker disabled during the
       lane's reset

The tests of the 32-reply windows below were run on the small build, seed
1, each with ``dv/tb/run.sh <test> 1``, and again with every other
slow-control test by ``TEST_JOBS=2 dv/run_tests.sh top_sc``. That run gave
26 passes and the listed failure of ``top_sc_lost_large``, in 750 s of CPU.
The results are listed below.

.. list-table:: Results of the staging and credit-reset tests
   :header-rows: 1
   :widths: 26 12 62

   * - Test
     - Result
     - Figures and reason
   * - ``top_sc_staging_overlap``
     - pass
     - 1985 checks, 398 requests and 608 replies matched. The expiry fell
       from 8 cycles before to 31 cycles after the group's first reply at
       the pins, the first replies of the six ports reached the hub within
       4 cycles of each other in every round, and ``SC_TIMEOUTS`` counted
       the 40 dropped reads
   * - ``top_sc_reserve_weights``
     - pass
     - 2929 checks. 2500 shared grants of 156, 469, 781 and 1094 for
       weights 1, 3, 5 and 7, at most 0.16 % off the weight shares
   * - ``top_sc_reset_no_timeout``
     - pass
     - 516 checks. ``CREDIT_RESET`` at cycles 15,818 and 19,914, exactly
       4,096 apart, both with identifier 0 and base 1
   * - ``top_sc_expiry_lookup``
     - pass
     - 706 checks. Request head to reply body 60 cycles at the pins. With
       the timeout at the reply plus -6 to 10 cycles the read ended with
       ``ST_TIMEOUT`` and ``SC_STALE`` and ``SC_TIMEOUTS`` rose by one, at
       plus 11 it was accepted and the port still failed, and from plus 12
       on it was accepted with no failure
   * - ``top_sc_staging_group``
     - pass
     - 553 checks. The first 32 replies of every port arrived in 124
       cycles, port 0 had 32 replies in flight and the others 23. The 224
       replies left the uplink 5.35 cycles apart on average (129 gaps of 4
       cycles, 37 of 6 and 57 of 8), which the specification does not
       bound (Section 11.5)
   * - ``top_sc_window_reset``
     - pass
     - 1117 checks. 32 replies in flight at both resets. After the ack the
       endpoint held 7 credits in the timeout round, so 25 entries were
       still taken, and 32 in the relock round. ``SC_STALE`` read 49 after
       both rounds
   * - ``top_sc_flood_staging``
     - pass
     - Rise 3, 1, 2, 2 and 1 frames on seeds 1 to 5 (Section 11.3)

11.5 Readings of the Specification
----------------------------------

The tests rest on the readings below where slow control leaves room.

.. list-table:: Readings taken by the slow-control tests
   :header-rows: 1
   :widths: 40 60

   * - Point
     - Reading
   * - Timer of the parent
     - Per request from its head, and an expiry ends every open request
       with ST_TIMEOUT, as a hub does on a port (slow control 7)
   * - Status of requests ended by a lost reply
     - ST_LINK_DOWN, as for a link loss
   * - Burst of lost replies with no reply after it
     - Found only by the timeout, so the requests end with ST_TIMEOUT
   * - Completion bound at the pins
     - The bound of slow control 7.3 ends at the reply buffer. The test
       measures to ``up_tx_word`` on a quiet hub and allows 64 cycles for
       assembly, admission, the reader and the lane
   * - Longest staging time of a parent hub
     - Slow control 8.3 gives no figure. It is taken as the staging time at
       which the credit loop of a 100 m uplink reaches the 64 frames that a
       window of 32 covers, 15 frames above the testbench's 4, so the
       parent model frees a staged reply 17 frames after it arrives instead
       of 2 (``top_sc_flood_staging``)
   * - Replies in flight at a credit reset under traffic
     - A credit granted in the frame in which the hub starts the reset
       reaches the far end with ``CREDIT_RESET`` and is never used, so
       ``top_sc_window_reset`` accepts 31 replies in flight at its timeout
       reset. The relock round must see 32
   * - Reader rate with few domains backlogged
     - Slow control Section 1 says the upstream lane runs at line rate, and
       Section 8.1 gains four times the weight per cycle against a cost of
       16. At weight 1 a lone backlogged domain therefore needs four gain
       cycles per reply. ``top_sc_staging_group`` records the head gaps and
       checks only the shortest gap of 4 cycles
   * - Stale replies of a credit reset with a window in flight
     - Slow control 9 calls them discarded and uncounted, and Section 3.2
       counts every stale reply in ``sc_stale_reply``. The test takes
       "uncounted" to mean their credits and reads ``SC_STALE`` without
       checking it

12 Continuous Integration
=========================

12.1 Stages
-----------

``.ci/run`` installs what it needs, checks that every tool is present and
then runs the stages listed below. Each stage writes its log, its wall time
and its CPU time (user and system over every child process) to
``build/ci``, and the run ends with a table of the three per stage.

.. list-table:: CI stages
   :header-rows: 1
   :widths: 16 34 50

   * - Stage
     - Command
     - Notes
   * - ``test``
     - ``make test``
     - Every line of ``dv/tests.list``, one job per core, in the order of
       the list (testbench builds and the longest runs first)
   * - ``lint``
     - ``make lint``
     - Both builds, Verilator and slang, beside ``test``
   * - ``elab``
     - ``make elab``
     - Both builds, beside ``test`` after ``lint``
   * - ``formal``
     - ``make formal``
     - Beside ``test`` after ``elab``
   * - ``mutants``
     - ``dv/mutants/run_mutants.sh ci``
     - One mutant per core, from the end of ``test``, waived rows first
   * - ``coverage``
     - ``make coverage``
     - Beside ``mutants``, takes the runs of the test stage from the run
       store

``dv/run_tests.sh`` prints the wall and CPU time of every test, with a
build counted in the first test that needs it, and the total at the end.

12.2 Testbench Builds
---------------------

Every testbench is built once per run and shared by all the tests that use
it. A run waits on a lock in its build directory, so that tests started
together build once, and builds again only when a source is newer than the
binary. The builds are listed below.

.. list-table:: Testbench builds of CI
   :header-rows: 1
   :widths: 24 24 32 20

   * - Testbench
     - Directory
     - Shared by
     - C++ optimization
   * - Top level, small build, coverage model
     - ``build/tb_small_cov``
     - Every small-build line of ``dv/tests.list`` and ``make coverage``
     - ``-Os``
   * - Top level, large build
     - ``build/tb_large``
     - Every ``--large`` line
     - ``-O1`` (fast path)
   * - ``cmd``, ``regs``, ``sc``, ``rx_lane``, ``tx_lane`` units
     - ``build/unit_<unit>``
     - The lines of the unit, including the named runs of
       ``dv/unit/sc/run.sh``
     - ``-O0``
   * - ``cal``, ``ddmtd``, ``sc_stage`` units
     - ``build/unit_<unit>``
     - The lines of the unit
     - ``-O1`` (fast path)

With ``NSK_TB_SHARED_COVERAGE=1`` (set by ``.ci/run``) every small-build run
of ``dv/tb/run.sh`` uses the coverage model, so the small testbench is built
once for the tests and the coverage run. Each run on that model keeps its log
and coverage data under ``build/tb_small_cov/runs``, keyed by test, stimulus
seed, initial-state seed and plusargs, and a later run with the same key on
the same binary takes both from there instead of simulating again. The key is
complete because these are the model's only inputs. The testbench sources
carry ``verilator coverage_off``, because ``make coverage`` counts the RTL
alone.

The unit testbenches compile at ``-O0`` where their runs last seconds and the
build minutes. ``cal`` and ``ddmtd`` stay at ``-O1``, because their runs take
longer than the build saves.

Every Verilator build compiles through ccache (``OBJCACHE=ccache``, cache in
``build/ccache``). From a clean clone the cache is empty, so ccache saves only
what is compiled twice in one run: the Verilator runtime of each build and
the unchanged modules of each mutant. Every compile was cacheable in the
measured test stage, and 14 % of them hit.

12.3 Initial State
------------------

The testbenches of CI are built with ``--x-initial unique`` and
``--x-assign unique`` and run with ``+verilator+rand+reset+2``, so every
variable without a reset starts from a random value. The initial-state seed
(``+verilator+seed``) is fixed per test and written to the test's log as
``initial-state seed``. The reference model self-test (``ref_selftest``)
holds no RTL and is built as before. The seeds are listed below.

.. list-table:: Initial-state seeds
   :header-rows: 1
   :widths: 30 70

   * - Testbench
     - Initial-state seed
   * - Top level (``dv/tb/run.sh``)
     - The stimulus seed of the test, or ``INIT_SEED`` when set
   * - ``cal``, ``ddmtd``, ``pkg``, ``regs``, simulation twins of
       ``make formal``
     - 1
   * - ``sc_stage``
     - 3
   * - ``cmd``
     - 7
   * - ``rx_lane``, ``tx_lane``
     - 11 for the downstream-facing lane, 12 for the upstream-facing lane
   * - ``sc``
     - The seed of the test case

``make init_seeds`` runs every top-level line of ``dv/tests.list`` once on
each of the initial-state seeds 101 to 105 (``INIT_SEEDS``), with the
stimulus seed and plusargs of the line, and ends with the summary of
``dv/run_tests.sh``. A listed failure of ``dv/known_failures.txt`` counts as
expected on every seed. The target is outside CI and has not been run whole.
Of it, ``top_smoke`` was run on initial-state seed 101 and passed (155,106
checks).

The ``cal`` testbench runs ``clk_helper`` only in its DDMTD case, and it
also runs it while ``rst_helper_n`` is low at the start. The helper reset is
synchronous (Section 3.2 of ``doc/interface.rst``), so without those edges
the samplers would keep their random initial values until the DDMTD case
and pass on a sample out of range.

12.4 Flops Without Reset
------------------------

``make elab`` lists, on each build, every flop of ``rtl/units`` and
``rtl/lib`` that has no reset. Yosys reads the design with its hierarchy
kept and every register array as flops, runs ``proc``, and finds the
synchronous and asynchronous resets with ``opt_dff``. A flop counts as reset
when its reset or its D input comes from a reset input (``rst_*``,
``*_rst_*``) through gates alone. The RAM models are read on their own,
because their arrays are SRAM macros in synthesis and only their read data
registers are flops.

Each register found must be listed in ``syn/unreset_flops.txt`` by module
and name, with the reason it is written before it is read. The step fails on
a register that is not listed, on a listed register that is no longer found,
and on an entry without a reason. The list holds the registers below, the
same on both builds. None of them is control state.

.. list-table:: Registers without reset
   :header-rows: 1
   :widths: 26 20 54

   * - Module
     - Register
     - Kind
   * - ``nsk_ram_sp``, ``nsk_ram_dp``
     - ``rdata``, ``a_rdata``, ``b_rdata``
     - Read data of the RAM models
   * - ``nsk_sc_fwd_port``
     - ``ser_req``
     - Copy of the admitted request
   * - ``nsk_sc_fwd_queue``
     - ``ent_next``
     - Link of a pool entry
   * - ``nsk_sc_merge_stage``
     - ``hold_entry``
     - Holding register before the staging macro
   * - ``nsk_rx_cross``
     - ``fall_q``
     - Falling-edge capture stage
   * - ``nsk_reset_reg``
     - ``level_q``
     - Reset tree stage
   * - ``nsk_agg``, ``nsk_sc_merge``
     - ``valid_q``, ``wr_meta``
     - Reset in the RTL, one bit of each kept by Yosys as a plain flop

12.5 Time on Two Cores
----------------------

The last passing run of ``.ci/run`` under ``taskset -c 0,1`` on an otherwise
idle machine took 110 min 53 s and 11,996 s of CPU. Its test stage took
87 min and 9,321 s of CPU, with the proofs (28 min) beside it, and the mutants
took 14 min. The same run took about 24 minutes on eight cores.

The changes of this section were measured per test with ``dv/run_tests.sh``,
in the environment of ``.ci/run`` (``NSK_TB_SHARED_COVERAGE=1``,
``OBJCACHE=ccache`` from an empty cache), under ``nice -n 10 taskset -c 0-4``
on a machine whose load average stood at 40 to 52 from other work. Before is
``TEST_JOBS=4 make test`` on the preceding state, and after is
``TEST_JOBS=5 dv/run_tests.sh _unit`` on this one. The figures are listed
below. ``cmd_unit``, whose build and run did not change, moved by 41 s, which
gives the scatter of CPU times on the loaded machine.

.. list-table:: CPU time of the unit tests
   :header-rows: 1
   :widths: 40 20 20 20

   * - Test
     - Before (s)
     - After (s)
     - Change
   * - ``regs_unit``
     - 294
     - 192
     - ``-O0``
   * - ``sc_unit``
     - 469
     - 214
     - ``-O0``, large build left to the named run
   * - ``sc_unit_reserve_weights_large``
     - 283
     - 116
     - Builds the shared large binary at ``-O0`` instead of its own
   * - ``sc_unit_flood_weighted``
     - 11
     - 5
     - Shares the small binary
   * - ``rx_lane_unit``
     - 90
     - 84
     - ``-O0``
   * - ``tx_lane_unit``
     - 54
     - 46
     - ``-O0``
   * - ``cal_unit``
     - 78
     - 62
     - None
   * - ``cmd_unit``
     - 174
     - 133
     - None
   * - ``sc_stage_unit``
     - 9
     - 16
     - Random initial state
   * - Sum
     - 1,462
     - 868
     -

``make elab`` took 24 s of CPU on the small build and 99 s on the large
build with the scan of Section 12.4, against 59 s for both in an earlier
measured run.

The large testbench was timed file by file, with a timing wrapper in place of
ccache (``OBJCACHE``) and ``dv/tb/run.sh --large top_all_full 1``. Its
sixteen fast-path groups took 4 to 28 s of CPU each, the group of the
testbench classes (``Vnsk_tb_top_vm_classes_15.cpp``) 50 s, and all C++ 327 s,
with Verilator itself taking 66 s more. No class file takes minutes, so the
class files were left as they are.

The test stage before the change spent, among the tests measured,
``top_fair_large`` 793 s (254 s of simulation, the rest the large build),
``top_smoke`` 404 s (9 s of simulation, the rest the small coverage build),
``top_eq_steps_large`` 315 s, ``top_reset_first_large`` 194 s,
``top_reaction_large`` 153 s, ``top_timed_large`` 138 s,
``top_sc_lost_large`` 125 s, 82 to 89 s on each of the five ``top_cal`` runs,
and 11 to 48 s on each of the other eight.

The time of ``.ci/run`` on two cores was not measured after the change. It
is estimated from the CPU time of the last passing run, less the 594 s saved
by the unit tests and plus the 64 s added by ``make elab``, which gives
11,466 s. Half of that is 5,733 s, and the last run spent 655 s beyond half
its CPU time in its serial parts and tails, so the estimate is 6,388 s
(106 min). The saving of the mutant stage, whose builds of the ``sc``,
``regs``, ``rx_lane`` and ``tx_lane`` benches now compile at ``-O0``, is not
counted. The aim of 60 minutes on two cores is not met. The measured unit
tests and the few small ones not yet measured leave about 7,700 s of the
9,321 s of the test stage to the top-level tests and their two builds, and
shorter cases of the longest of them are needed.

A later run of ``.ci/run`` from a fresh clone with an empty HOME, on eight
cores of which a layout run took three, with ``top_fair_large`` cut to
5,000 frames in CI (the whole window is ``make fair_large``), took 27 min
13 s. Its stages took the CPU times below.

.. list-table:: CPU time per stage, eight-core run
   :header-rows: 1
   :widths: 40 30 30

   * - Stage
     - Wall (s)
     - CPU (s)
   * - ``lint``
     - 65
     - 33
   * - ``elab``
     - 238
     - 135
   * - ``formal``
     - 1,077
     - 772
   * - ``test``
     - 1,281
     - 6,302
   * - ``coverage``
     - 5
     - 3
   * - ``mutants``
     - 352
     - 1,638

The 8,883 s of CPU give 74 minutes on two cores before the serial parts,
which were not measured on two cores for this revision.
