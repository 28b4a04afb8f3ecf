============
Known Issues
============

1 Open Issues
=============

Every missed target, failing test, unproven property and feature not yet
built is listed below with its reason. Tests named here that fail are listed
in ``dv/known_failures.txt``, so they run in every landing but do not stop
it. Cover-point bins that no test hits yet are listed in
``dv/cov_known_unhit.txt`` in the same way.

1.1 Targets Missed
------------------

The targets of the requirements that are not yet met are listed below with
the best figure measured and the command that measured it.

.. list-table:: Targets missed
   :header-rows: 1
   :widths: 25 20 55

   * - Target
     - Best figure
     - Reason and state
   * - ``make pnr``: every unit of the small build routed with no router
       DRC violation and no negative slack at the slow and fast corners,
       and the synthesized netlist passing the gate-level checks
     - Each of the thirteen unit layouts passes sign-off, with the smallest
       margins +0.020 ns setup and +0.027 ns hold in ``sc_merge``. They were
       laid out from one synthesis in steps while the scripts were being
       finished. ``top_smoke`` passes on the synthesized netlist with the
       hierarchy kept (155,106 checks)
     - The gate-level run from X fails (next row), so the target fails
       whatever the layouts give. No single run of the target went from
       start to end on this revision (``syn/README.rst`` Section 7.1).
   * - Synthesized small netlist started from X in Icarus leaves reset with
       every control output known (``syn/gate_sim.sh``, run by ``make pnr``)
     - Fails on the netlist of this revision, flat and with the hierarchy
       kept alike: ``dn_tx_word`` is unknown in 292 of the 301 cycles
       checked and none of the eleven downstream lanes sends a good frame.
       The upstream lane, the registers and every other output are known
     - A probe of every flop of downstream lane 0 found the read data of
       its equalization buffer macro unknown from the start and then the
       word-0 CRC register (``crc0_q``) and ``tx_word`` from the first
       frame. At depth zero the buffer is written but never read, so the
       macro model keeps its unknown output, and the lane must not use it.
       Whether the netlist lets that unknown into the CRC through the
       parity check of the read data or the cell models propagate it
       pessimistically has not been found. The check passed on a flat
       netlist before the transmit lane's step sequencer and buffer parity
       were added. The RTL tests, which start from random values, pass.
   * - ``make pnr_reduced`` (three ports, same configuration and SDC)
     - Seven runs, none routed to sign-off. The seventh, on commit
       ``4ad8fc0`` with routing tracks on the cell pin grid and the repair
       after global routing followed by a full reroute, ended clock tree
       synthesis at -0.023 ns setup and +0.200 ns hold, global routing with
       no overflow at 24.9 % use and the repair after it at -0.404 ns setup
       (-0.291 ns and -0.061 ns hold after the reroute). Its detailed
       routing had 97,012 violations after the first iteration and 61,458
       after the second, against 161,547 and 105,314 in the sixth run, and
       was stopped 30 % into the third iteration at 61,059 (``syn/README.rst``
       Section 7.6)
     - The track file of the installed flow's platform holds the pitches of
       the older cell library, which put the pin vias off the tracks and
       let global routing count 32 % more Metal2 than the layer holds.
       ``syn/make_tracks.tcl`` replaces it. The flow's incremental routing
       after its repair stopped on a router fault (``GRT-0183``) in the
       sixth run, so ``syn/grt_repair.tcl`` repairs and then routes every
       net again. The antenna repair with jumpers after global routing is
       lost, and antennas are repaired with diodes after detailed routing.
       The worst setup endpoint is the word-0 CRC register of a transmit
       lane, which needs the proposed read register on the transmit buffer.
   * - No negative setup or hold slack at the slow and fast corners, after
       layout, and a quarter of the period (3.1 ns) of setup slack on core
       paths after gain buffering
     - Reduced build after gain buffering, on commit ``14358fd``: the worst
       core path group, from a transmit buffer macro to the word-0 CRC
       register of its lane, keeps +1.701 ns over 23 cells
       (``syn/time_buffered.sh reduced``, ``syn/README.rst`` Section 7.5.1).
       The merger's pool total has been pipelined and has left the ten
       worst groups. On the clock tree database of the seventh reduced run
       the receive crossing fails its present budget by 0.037 ns at the
       slow corner, 4 of 451 endpoints (``syn/time_layout.sh reduced``,
       Section 7.6)
     - A read register on the transmit buffer is proposed and not built.
       Every unit of the small build meets both corners after its own
       layout (``make pnr``), the transmit lanes with their series
       sequencer included. The large build has not been timed on the design
       of this revision. The seventh layout was repaired against the
       present crossing budget, and its setup repair at clock tree synthesis
       stopped 0.023 ns short at a receive crossing register.
   * - Receive crossing insertion within 0.2 ns of ``DDMTD_OFFSET`` in every
       lane (interface Section 5.2)
     - +/-0.333 ns about a centre of -0.382 ns over the lanes and both
       corners, on the clock tree database of the seventh reduced run
       (``syn/clock_insertion.sh reduced``, ``syn/README.rst`` Section
       7.6)
     - The core sampler sees ``clk_core`` within the insertion of the
       capture flops, but each lane sampler sees its clock 0.4 to 0.7 ns
       (slow) or 0.2 to 0.5 ns (fast) before the launch flops, because the
       clock tree synthesis balances no delay into the branch that feeds
       it. Nothing in ``syn/`` places the lane samplers on the tree of
       their lane yet. Sign-off fails on this check until it does. The unit
       layouts of ``make pnr`` cannot show it, because the samplers
       (``nsk_ddmtd``) and the crossing flops (``nsk_rx_lane``) are laid out
       apart, so only a whole-hub layout (``make pnr_reduced``) checks it.
   * - Continuous integration within half an hour (60 minutes on two
       cores)
     - 75 min 2 s and 8,845 s of CPU on two cores (``taskset -c 2,3``),
       with the test stage (coverage included) 62 min 28 s of it, from a
       fresh clone with an empty HOME
     - The unit benches now share their builds and compile at -O0, and the
       large-build fairness run in CI covers 5,000 frames (the whole window
       is ``make fair_large``). The top-level tests and their two
       testbench builds still take most of the test stage, and shorter
       cases of the longest runs have not been written.
   * - Frame count after a whole-word upstream move
     - Not measured. ``top_r1`` makes such moves but does not compare counts
     - A far end that moves its frames by a whole word at the same launch
       phase leaves the capture offset unchanged, so the hub cannot tell an
       earlier move from a later one (interface Section 5.3). After such a
       move one word earlier the count stays one behind the parent's until a
       sync or ``AUTO_RESYNC``, and ``TIME_MISMATCHES`` counts every later
       message.
   * - Hub latency over 200 relocks per port, large build
     - 16 cycles on every frame of every port over 200 relocks at random
       phases, with every content check passed, but five of the eight seeds
       failed the DDMTD engine's ``a_no_overrun`` assertion at a relock
       (``make latency_large LATENCY_JOBS=4``, about 32 minutes of one core
       per seed)
     - Two samples of one lane came closer than the averaging engine serves
       them when a relock jumped the lane's phase. The detector now passes an
       edge only one beat period after the previous one (interface Section
       5.5, ``ddmtd_unit`` ``phase_jump``). The run was made before that
       change and before the registered reset tree, and has not been
       repeated.

1.2 Failing Tests
-----------------

The tests in ``dv/known_failures.txt`` are listed below.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - ``sc_unit_flood_weighted``
     - ``flood_weighted`` of the slow-control unit bench (small build)
       offers three weight-1 domains 0.1 requests per frame against a
       weighted share of 0.083 replies per frame at 15 to 1, more than
       their share. The 8-frame latency limit does not apply to it, because
       a domain that offers more than its share is served at most at its
       share while the flooder is backlogged, so its list grows for as long
       as it offers more, under any rule that keeps the weights (slow
       control 8.3). The test now checks the shares and prints the rise
       (19 to 201 frames on seed 1). Its share check fails: the flooder
       gets 0.810 of the replies against 0.833 and each light domain 0.062
       to 0.065 against 0.056. The light domains are held back by the
       parent's link tags, so their lists empty between requests, and each
       empty spell gains them a store of rate credit, so they are not
       backlogged in the sense of the share requirement.
   * - ``sc_unit_rate_idle_large``
     - ``rate_idle`` of the slow-control unit bench on the large build: one
       protected domain of weight 1 against a flooder of 15, the other six
       domains idle at 15. The p99 rises by 26 frames on seed 1 (limit 8),
       and its lowest credit falls to -22. A protected domain that spends
       its store of 255 gains only up to H - 1 while it holds replies, so
       its reads then go to deficit round robin behind the flooder's
       quantum. The cap cannot rise above 255 without breaking the 3 %
       share requirement (slow control 8.1 and 8.3). The small build passes
       on seed 1 (rise 2), and so do ``rate_heavy`` (rise 4 small, 2 large)
       and ``rate_light`` on both builds. On an earlier revision the small
       ``rate_idle`` rose by 376 frames on seed 2, so the limit at 15 to 1
       is not met in general.

1.3 Proofs
----------

The state of the required proofs is given below.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 35 65

   * - Property
     - State
   * - Arbiter bounded wait, 4 domains
     - Proved by k-induction at depth 4 (``make formal``, ``fc_arb_wait
       prove``) on ``nsk_fc_arb`` as the hub instantiates it, with the
       decision register, the frame phase and a free timed input. The timed
       command is a candidate of the one selector. A head is taken within 4
       decisions in which upstream leaves position 0 or 1 free and
       ``POS_LIMIT`` is not zero. 8 domains and the per-port slices are not
       in the proof
   * - Alignment invariant to bitslip
     - Proved for the last downstream lane of a 4-port configuration and
       for the uplink instance, at every bit offset and phase
       (``formal/rx``). Safety holds without bound by k-induction at depth
       12: once up, the lane stays up with the header at the fixed
       position, delivers the frame sent with a good CRC, and delivers word
       0 two core cycles (three with the late flag) after the serializer.
       The search is proved by induction over bitslips from two bounded
       lemmas of depth 66 (``rx_align reset`` and ``rx_align attempt``), so
       with phase updates at most 8 cycles apart the lane locks within 2560
       core cycles. The proof sends the idle frame only, so the cycle
       relation is checked modulo one frame. It holds the phase, so path
       switching, reselection, forced paths and the follow window are not
       covered. It runs ``rx_clk`` and ``clk_core`` as one clock with a
       harness model of the falling-edge flop, has no upsets and no reset
       after start. The uplink search lemmas pass but are not in ``make
       formal``. The proof passes on the lane as it stands, with the follow
       window closed because the harness makes no fine-code change.
   * - Reply buffer loses and duplicates nothing and keeps every reserved
       minimum, 4 ports
     - Proved without bound by k-induction at depth 2 (``formal/sc/nsk_sc.sby
       prove``) at 4 ports, 2 domains and 8 cells, on the dual-port RAM
       model of the small build, with every cell owned exactly once and a
       write always finding a cell. The free-cell supply is proved without
       bound at 16 and 64 cells (``nsk_sc_free``), and at 256 cells its
       induction step did not finish in 15 minutes. With a far end on every
       port that keeps the credit rule and leaves reset with the hub, the
       staging never overflows (``prove_far`` at a window of 2 and
       ``prove_far_32`` at 32). A far end that keeps its counts over a core
       reset of the hub overflows the staging (``bmc_kept``, listed in
       ``formal/known_failures.txt``). The overflow check now holds outside a
       credit reset of the port only, as the specification accepts a dropped
       reply during that reset, but the bounded check still fails at step 13
       in a trace where the first credit reset has not started, because the
       harness lets replies arrive before the relock that starts it. Reply contents, the discard of stale replies and the sender
       are outside the proof.

1.4 Design Limitations
----------------------

The limitations below are known in the design as it stands.

.. list-table:: Design limitations
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - State not triplicated
     - The credit-reset repeat timer of the forwarder is single, because an
       upset only moves a repeat. Counters, measured values and the
       calibration accumulators are single, as they hold no setting.
   * - Equalization update during traffic
     - The specification carries out a change as a series of steps of at
       most 3 codes (``doc/interface.rst`` Sections 5.2, 5.4 and 9), which
       closes W1 to W3, W6, W7, W9 and W17 of ``doc/design_review.rst``.
       Both lanes of a port are built for it, the transmit side as given in
       interface Section 9.8. The limits that remain are those of the next
       row.
   * - Equalization series as specified
     - A downward carry across the fine-code wrap loses one empty frame at
       the far end, because the lane must skip one word index. Only a PHY
       that rotates its own load clock behind its FIFO would avoid it. During
       a series that carries downward the port's domains must leave one
       frame in 64 free of commands, or the carry stops its series and
       calibration fails the port. A move for which no depth choice of
       interface Section 9.2 keeps the predicted capture offset at or below
       576 is refused (``RANGE``). Slow control held at a carry needs
       ``SC_TIMEOUT`` 192 frames above the longest round trip, and only one
       replacement during a carry wait is covered. A hub whose core clock
       follows a stepping parent must use ``SIZE`` 2 or less, and
       ``CAP_FORCE`` must not be set on a port with a series. The 100 ps
       agreement across two levels needs the trunk residual passed to the
       child's ``CAL_TARGET`` through the new fraction bits, and its
       averaged-phase and interpolator terms (interface Section 9.7) are
       allocations, not measured. The predicted offset runs up to 27 codes
       ahead of the true one at ``SIZE`` 3 and ``SPACING`` 128, which leaves
       5 codes of the 32 inside each range. The calibration time of interface
       Section 9.6 (8.0 ms on the large build) is worked out, not measured.
   * - Frame counter reloads and updates
     - A reload of the frame counter that changes the count cancels every
       pending equalization update (interface Section 9.2), so calibration
       fails the ports whose update was pending. A request made between the
       reload at the selector and the next slot is cancelled as well. A
       reload while an increase inserts its fill frames loses the frames
       those fill frames replaced. The time unit's reload event is held in
       two unvoted registers, so an upset of either cancels every pending
       update, which is reported. ``EQ_CANCEL`` does not tell a request
       refused for its lead from a cancelled pending update. ``RANGE`` and
       ``STOPPED`` in ``PORT_EQ_STEPS`` mark a refusal for the capture
       range and a cancelled replacing update (not built).
   * - Status of a lost port
     - A port whose lane leaves ``UP``, for example after ``LOSS_BAD``
       failed frames in a row, drops out of status aggregation, so its
       domain can be released by throttle-off while the lane relocks
       (interface Section 8). ``DOM_HOLDOFF`` must exceed the clear round
       trip plus ``LOSS_BAD`` frames, which the hub does not check, and a
       shorter hold-off can give a second FIFO clear on a held fill. No
       register shows that a port contributes held status.
   * - Uplink credits after a short core reset
     - After a core reset the hub sends no reply upstream until its parent
       sends ``CREDIT_RESET``. After a reset too short to make the parent's
       receive lane relock, that is the parent's timeout, so the parent's
       ``sc_timeout`` must not be 0 (``doc/slow_control.rst`` Section 10).
   * - Flood bound and shared ports
     - The 8-frame flood bound assumes that the victim shares no port or
       trunk with the flooding domain, because a far end answers in order
       (``doc/slow_control.rst`` Section 8.3).
   * - Reply ahead of its request
     - A reply that frees a request's pool entry before the last frame of
       the request has been sent leaves the serializer sending the request
       it admitted, not the entry's new content. Only a far end that
       answers a request it has not fully received can cause this.
   * - Upset reporting
     - Upsets of the receive-domain search are not reported while the
       receive domain resets or in the first two core cycles after it
       becomes active. A receive and a transmit upset of one lane in the same
       cycle count once, and upsets of different registers in one cycle
       count once. The same bit upset in two copies gives a wrong value
       reported as corrected, which triple redundancy cannot tell apart.
   * - Relock time
     - A relock takes about 93 us, because the lock sequence waits for two new
       averaged phases.
   * - Timed queue across a reload or the count wrap
     - Queued commands keep their fire frames. After a resync to an earlier
       count they wait for those frames again, and inserts for the new run
       are rejected behind them until they leave. Only ``rst_core_n``
       clears the queue. A head that comes due just before the 48-bit count
       wraps and finds no position waits a whole count period. With
       ``POS_LIMIT`` 0 a due timed command leaves only by merging with a
       command of the same code (``doc/design_review.rst`` TQ-2, TQ-3,
       TQ-8)
   * - Commands at a frame-phase move
     - The downstream frame that a frame-phase move cuts (interface Section
       5.3) is not sent whole. Its local and timed commands are kept and
       leave three cycles later, so a throttle on decided into it reaches
       the ports at c+9 or c+10, beyond the four-frame figure (c+8) of the
       reaction requirement. The upstream commands of that frame, and at a
       move to an earlier capture those of the upstream frame that has no
       downstream frame, are never queued and leave no port. Receivers at
       the old parity realign after the move, and the frames they pass over
       meanwhile are lost to them with their commands
       (``doc/design_review.rst`` KM-1, KM-4)
   * - Reload during calibration
     - Found by reading ``nsk_cal_ports``, not run: if a reload cancels a
       port's old pending update just after the calibration pushed a new
       one to the same port, the calibration takes that cancel as its own
       and fails the port.
   * - Orphan mark at a credit reset
     - Found by reading the forwarder, not run: with the input register of
       request assembly, a request whose last frame arrives just before the
       parent's ``CREDIT_RESET`` is still marked as an orphan, with no cycle
       to spare. No test targets that cycle.
   * - Area
     - The small build has 145,294 cells without ABC buffers and 13 macros
       with every setting and link state machine triplicated (``make pnr``,
       synthesis step). The per-unit table in ``syn/README.rst`` was taken
       on an earlier version of the design.
   * - Pool size lowered below the cells in use
     - The specification does not say what a write of ``glb.pool_cells``
       below the shared cells in use does (slow control Sections 4.3 and
       9). A probe version of ``top_eq_load`` that lowered it from 188 to 4
       during a block-read load failed the merger checker's
       ``a_pool_kept`` in every cycle from the write on (400 failures on
       seed 1). The committed test lowers it only once every request has
       ended, and no test makes such a write
   * - Completions at once behind a waiting head
     - A completion at once waits behind a head of its domain that waits
       for a shared tag, and holds its pool entry and the parent's tag
       meanwhile. A domain that sends long runs of them cannot keep reads
       queued, so its FIFO empties after each grant and its deficit starts
       again at 16 (slow control Section 3.6), which is more than its
       weight gives. A probe version of ``never_share`` with eight
       completions for port 1 per read (small build, seed 1, 8,000 frames,
       endpoint delay 100 frames) gave the
       domain of weight 1 a share of 0.63 of the shared tags against 0.25,
       with its FIFO empty in 19 % of the cycles, and the domain of weight 3
       0.37. The shares of Section 3.6 are stated only for domains that stay
       backlogged, and ``never_share`` with two completions per read keeps
       them within 3 %

1.5 Verification Gaps
---------------------

The gaps in the verification are listed below.

.. list-table:: Verification gaps
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Flood limit at a parent hub's longest staging time and at unequal
       weights
     - ``make flood_sweep`` passes on five seeds with the testbench parent's
       staging time of 4 frames, and ``make flood_staging`` passes at 100 m
       on five seeds with 19 frames (worst rise 3 frames). Slow control
       Section 8.3 gives no longest staging time for a parent hub, so 19
       frames is the time that fills a window of 32 at 100 m. One run at 24
       frames (seed 1) rose by the same 3 frames, and longer staging is not
       tested. At unequal weights the
       limit holds for protected traffic (slow control 8.3) with one
       protected domain and with a light flooder, and with three protected
       domains of weight 1 against a flooder of 15 on seed 1, but not with
       one protected domain among idle domains of weight 15 on the large
       build (``sc_unit_rate_idle_large``, Section 1.2). It does not apply to a domain
       that offers more than its share (``sc_unit_flood_weighted``). The
       rate credit cases were run on the small build and seed 1 only.
   * - Flood sweep and latency on the design of this revision
     - ``make latency`` passes on the design with the series of steps
       (commit ``14358fd``). ``make flood_sweep``, ``make flood_staging``
       and ``make latency_large`` were last run before the reader's rate
       credit and the series of steps. The shorter cases in ``make test``
       (``top_sc_flood_*``, ``top_sc_uplink_long``, ``top_latency_phase``,
       ``top_latency_move``) pass on it.
   * - Cover points not hit
     - ``cg_sc_fwd_pool.cp_accept.dropped``: the parent model now follows
       the reservation rule, so no top-level test drops a request, and a
       test with a parent that breaks the rule is not written. The bin is
       listed in ``dv/cov_known_unhit.txt``, and so is
       ``cg_sc_fwd_never.cp_end.dropped``, the drop of a head of a domain
       with no reply cell at all, which only settings that slow control
       Section 10 forbids can make. ``cg_sc_merge_free.cp_queue.level[0]``
       is hit only by ``top_eq_load``, twice on seed 1 with its present
       stimulus (``COVERAGE=1 dv/tb/run.sh top_eq_load 1``).
       ``cg_time_move.cp_step.extra``
       is now hit by ``top_latency_move`` and has left the list.
   * - Slow-control tests of the specification at the top level
     - Every test of slow control Section 12 now has a top-level form, but
       ``top_sc_staging_overlap`` reaches only the surroundings of model
       counterexample 5, because shape B never has a staging read in flight
       at a read slot. The unit test ``staging_overlap`` that slow control
       Section 11 names is not in ``dv/unit/sc``. ``top_sc_expiry_lookup``
       cannot tell at the pins which of its stale rounds were staged before
       the expiry. ``top_sc_reserve_weights`` passes on the large build
       with two contenders (``dv/tb/run.sh --large top_sc_reserve_weights
       1``), but its run takes 217 s of CPU after the build, so it is
       left out of ``dv/tests.list``. ``top_sc_reserve_drift`` has run on
       the small build only. The cover bins
       for a full port staging, a reserved pool entry or tag in use and a
       credit reset with a whole window in flight are not yet in the
       covergroups.
   * - Covergroups of many instances
     - In Verilator 5.052 a covergroup in a module with several instances
       reads the signals of one fixed instance. The lane and DDMTD
       collectors therefore pass their values to ``sample()``. The
       collectors of single units still sample on their clocking event.
   * - Mutant table
     - Rows whose lines are gone left the table: M24 and M28 in the
       rewritten header search and lock, and M31 in the merger's old port
       search. M34 left it because it does not build. Rows were drawn in
       their place (M32, M33, M35), so the table keeps 30 rows. No row lies
       in the rewritten search or in the follow window of the receive lane.
   * - Gate-level test
     - The synthesized small netlist leaves reset with every control output
       known and passes a directed register and frame check in Icarus
       (``syn/gate_sim.sh``). ``top_smoke`` passes on a synthesized small
       netlist in Verilator with Liberty cell models (``make gate_top``),
       without the bound checkers, coverage collectors and upset hook. No
       other top-level test has run on a netlist, and the run is outside
       continuous integration.
   * - Equalization series tests
     - The covergroups ``cg_tx_lane_series`` and ``cg_rx_lane_hold`` are
       specified in ``doc/verification.rst`` and not written. Of the tests
       named in the review of equalization in steps, ``cal_replace``,
       ``top_eq_tree`` and ``top_eq_tree_steps`` are not written, and
       ``top_eq_tree`` also needs a bench with a child hub. The others are
       covered by the unit cases named in ``doc/design_review.rst``. The
       series tests send no echo request, so echoes are checked against the
       model only in the calibration tests.
   * - Lost reply bursts
     - Only lost reply heads on downstream ports are tested at top level.
       Lost bodies are tested in ``sc_unit``, and bursts of lost frames on
       the uplink are not tested.
   * - Flooding figure
     - The 99th percentile is taken from about 190 samples, and one length
       varies by several frames between seeds.
   * - Reference model rules
     - The model takes an equalization request as made in the frame being
       assembled two cycles after the execution cycle of the
       ``EQ_SETTING`` write, and carries it out as the series of steps of
       interface Sections 9.2 to 9.4, with the carries and the frame lost at
       a downward carry. It does not model the holding of quiet frames. The
       testbench endpoint loads its frame count only after a time sync, but
       ``top_fc_rules`` still works out endpoint time from the message logs
       with a load at every message.
   * - Lost lanes in the reference model
     - The bench tells the model when a port's lock falls and when
       ``LOSS_BAD`` frames in a row are missing at its pins. A return to
       ``CHECK`` on a change of the capture edge cannot be seen at the pins,
       and a port counts as ``UP`` again only once a test reads it.
       ``top_r1`` does not read its ports again after they relock.
   * - Covergroup binding
     - The quota and timed-merge bins read internal signals of the
       forwarder and the selector.
   * - Resets
     - ``top_reset_short`` runs one-cycle ``rst_core_n`` and
       ``rst_helper_n`` and two-cycle lock drops. A lock low for one cycle
       is not tested, because the SerDes model cannot give one. At
       ``rst_core_n`` ``top_reset_first`` accepts the loss of every
       background request sent before its first focused read.
   * - Bad runs in ``CHECK``
     - ``top_lane_check_runs`` predicts the outcome of its flips from the
       recorded words, so every seed checks the lane. On seeds 1 to 10 the
       flips hit at most two word 0 headers before the fourth bad frame, so
       every run predicted ``ALIGN``, and the stay in ``CHECK`` after three
       or more hits was not seen. Seed 9 fails the register block's
       ``a_no_ready_in_reset`` assertion at reset under its random initial
       state, before the lane checks, which all pass.
   * - Seeds of the listed tests
     - The listed tests that run on a seed other than 1 (``top_cal_jitter``
       on seed 3, ``top_fair_flood``, ``top_upset_double``,
       ``top_reaction_odd`` and ``top_isolation_sc`` on seed 2) were run
       once on seed 1 on the design before the series and pass there, so
       none of them keeps a seed because it passes. The tests listed on
       seed 1 have not been run on other seeds.
   * - Slow control on the large build
     - ``top_sc`` (2557 checks, ``make top_sc_large``) and ``top_fair``
       with ``+flood=1`` pass on the large build but took 122 s to 155 s of
       CPU on a built testbench and 957 s of wall time on a loaded machine,
       so they
       are not in continuous integration. ``top_fair`` on the large build
       was stopped before its 20,000-frame window.
   * - Equalization series tests
     - The reference model follows the series rules by default, as the
       lane now takes its changes in steps. Its rules for the lane before
       the series are kept for the model's self-test only. ``top_eq_scan`` does not measure the round trip after
       each series, because a calibration by series takes 246,504 frames on
       the small build. ``top_eq_steps`` runs a subset of the moves, sizes
       and spacings of the plan, and on the large build it leaves out the
       255-code move (``+steps_short=1``). The far-end CDR model follows
       every step below half a unit interval at once, so it cannot tell a
       series spaced too closely for a real CDR. No series test sends echo
       requests. The slipping CDR and the carry model of the serializer are
       off by default (``+cdr_slip=1`` turns them on), so the other tests
       still see a far end that follows every jump.
