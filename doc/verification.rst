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
       ``8'hFF`` is reduced to the domains whose broadcast accept is set
     - 6.2
   * - Local throttle-on
     - Merged into position 2 in the frame whose selector cycle is at least
       2 cycles after the capture of the almost-full word
     - 6.2, 8
   * - Local queue commands
     - Round robin over the domains, positions 0 then 1, at most
       ``POS_LIMIT``, equal codes merged, waiting throttle-off withdrawn
     - 6.2
   * - Timed commands
     - Insert rejected when not later than the last one or the current
       count. Fires on its frame, late when no position is free, removed
       when a reload passes its frame
     - 7
   * - Per-port contents
     - Commands whose mask meets the port's domains, mask reduced to them.
       Disabled and fenced ports carry none
     - 6.3
   * - Exit cycle and fine code
     - Base plus 2D + P, fine code F, from frame A of a scheduled update on.
       A decrease with a command in the drop window, or a skipped frame A,
       cancels the update
     - 9.1, 9.2
   * - Time message
     - In every frame with count bits [10:0] zero whose positions 1 and 2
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
   * - Upstream position 2 with a code other than throttle-on
     - Not sent by any test
   * - Time-sync command and a time message in one frame
     - The message loads the counter only from the next frame on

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
       reloads the counter past the head's fire frame
   * - ``top_r1``
     - R-1
     - The parent moves the uplink by one word three times. Latency stays
       16 and ``PHASE_MOVED`` is raised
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
   * - ``top_upset``
     - Registers Section 3
     - Commands in all three positions, time messages, slow-control reads
       to every port and an equalization update on port 0, with
       ``POS_LIMIT``, trunk masks, broadcast accept and thresholds away from
       their reset values. At 24 random times one bit of one copy of a
       random voted register is flipped through the hook of Section 9, in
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

The tests ``top_all_full``, ``top_reaction``, ``top_isolation`` (with
``+babbler_sc=1``) and ``top_timed`` also run on the large build, with
``dv/tb/run.sh --large``, under the names ending in ``_large`` in
``dv/tests.list``. On the large build ``top_all_full`` puts all 47 ports at
almost-full in one frame, and ``top_timed`` relocks port 0 while a timed
command for its domain is pending.

Every test checks the invariants of Section 3 in addition to the checks
named above. The reference model has its own self-test, ``dv/ref/run.sh``,
which runs hand-worked cases through the model and makes sure that the
scoreboard reports a missing, repeated, late and cross-domain command.

5 Cover Points
==============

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
   * - Timed command removed after a reload
     - ``top_timed``
     - Model and ``TQ_LATE``
   * - Equalization update cancelled and applied
     - ``top_eq_update``
     - Model and ``EQ_CANCEL``
   * - Frame phase moved
     - ``top_r1``
     - Bench and ``PHASE_MOVED``
   * - Upstream frame lost to a bit error
     - ``top_crc_fc``
     - Bench and ``UP_CMD_DROPS``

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
downstream port, each at a random bit offset and so at a random recovered
phase, is measured by ``make latency`` on the small build and by
``make latency_large`` on the large build. Both run ``top_latency`` with
``+relocks=200`` and are kept out of continuous integration because of
their length.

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
     - 86 checks
   * - ``top_isolation``, ``top_dr1``, ``top_dr2``, ``top_crc_fc``,
       ``top_eq_update``
     - pass
     - ``hub_latency`` 16 in every sample
   * - ``top_r4``, ``top_all_full``, ``top_timed``
     - pass
     -
   * - ``top_reaction``, and with ``+odd=1``
     - pass
     - ``reaction_upstream`` 1 to 2, ``reaction_ports`` 5 to 6
   * - ``top_r1``
     - pass
     - three phase moves, ``hub_latency`` 16 in every sample
   * - ``top_cal``, and with ``+helper_jitter_ps=20``
     - pass
     - ``arrival_spread`` 41.2 ps and 34.2 ps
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
     - ``reaction_upstream`` 1 to 2 over 47 ports, ``reaction_ports`` 5 to
       6 over 277 samples
   * - ``top_timed_large``
     - pass
     - 2667 checks, port 0 relocked while a command for domain 0 was
       pending
   * - ``top_isolation`` on the large build
     - pass
     - 2462 checks, run without ``+babbler_sc=1``. The run with it has
       not been made
   * - ``top_latency`` with ``+relocks=200`` on the large build
       (``make latency_large``)
     - incomplete
     - 70 of 200 upstream relocks, each with a relock of every downstream
       port, with no latency error when the run was last read. The run
       takes several hours on a loaded machine
   * - ``top_reset_inband``
     - fail
     - 1,689,593 checks passed and 21 failed, all from two testbench
       faults. The watch of request frames kept a capped queue whose size
       stopped changing, so the first wait for a request under
       ``rst_helper_n`` timed out, and each phase checked its replies
       while the last five requests were still in flight. Both are
       corrected and the test has not been run since. Every reply checked
       was right, ``LINK_DOWN`` and ``PORT_DOWN`` included, and every
       tagged frame left with latency 16
   * - ``top_upset``, ``top_upset_double``, ``top_isolation_sc``
     - not run
     - The injection hook is not yet on this branch
   * - ``top_fair`` with ``+flood=1``, seeds 2 and 5
     - pass
     - ``reply_latency_dom1`` p99 51 to 59 frames (73.5 m uplink, pace 5)
       and 47 to 50 frames (20.9 m uplink, pace 2). Seed 2 is at the limit
       of 8

8 Not Yet Written
=================

The following parts of the plan do not exist yet:

* the description of the calibration, reset and slow-control error tests
  in ``dv/tests/top_cal`` and ``dv/tests/top_sc`` (DR-3, DR-4, DR-6, R-2 and
  R-6), which use the same model and bench and are listed in
  ``dv/tests.list``. Those that fail are listed in ``doc/known_issues.rst``;
* covergroups, so the cover points are the event checks of Section 5 only;
* make targets that collect every figure. ``make latency``,
  ``make latency_large`` and ``make cal_spread`` print theirs, the others
  are read from the test logs.

10 Continuous Integration
=========================

10.1 Stages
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
   * - ``lint``
     - ``make lint``
     - Both builds, Verilator and slang
   * - ``test``
     - ``make test``
     - Every line of ``dv/tests.list``, one job per core
   * - ``elab``
     - ``make elab``
     - Both builds
   * - ``coverage``
     - ``make coverage``
     - Takes the runs of the test stage from the run store
   * - ``formal``
     - ``make formal``
     - Runs beside ``lint``, ``test``, ``elab`` and ``coverage``
   * - ``mutants``
     - ``dv/mutants/run_mutants.sh ci``
     - One mutant per core

Three measures keep the run short. With ``NSK_TB_SHARED_COVERAGE=1`` every
small-build run of ``dv/tb/run.sh`` uses the coverage model in
``build/tb_small_cov``, so the small testbench is built once for the tests
and the coverage run. Each run on that model keeps its log and coverage
data under ``build/tb_small_cov/runs``, keyed by test, seed and plusargs,
and a later run with the same key on the same binary takes both from there
instead of simulating again. The key is complete because the model's only
inputs are the seed and the plusargs. Every Verilator build compiles
through ccache (``OBJCACHE=ccache``, cache in ``build/ccache``), so the
Verilator runtime is compiled once per run and a mutant recompiles only its
own module. The testbench sources carry ``verilator coverage_off``, because
``make coverage`` counts the RTL alone.

CPU time of every test is printed by ``dv/run_tests.sh`` beside its wall
time, and the total at the end, with the build counted in the first test
that needs it.

10.2 Time on Two Cores
----------------------

A run of the previous ``.ci/run`` pinned to two cores (``taskset -c 0,1``)
took 4143 s and passed. The stages took the wall times below, read from
the file times of that run.

.. list-table:: Previous CI on two cores
   :header-rows: 1
   :widths: 20 20 60

   * - Stage
     - Wall time
     - Largest parts
   * - lint
     - about 65 s
     -
   * - test
     - 2044 s
     - Large testbench build 970 s (``top_smoke_large`` 1050 s in all),
       small build 563 s, unit tests with their builds 1489 s
   * - elab
     - 68 s
     -
   * - formal
     - 204 s
     -
   * - coverage
     - 954 s
     - Coverage build 853 s, seven runs 100 s
   * - mutants
     - about 810 s
     - 18 rows, one at a time

The tests added in this plan cost the CPU times below on the large build,
measured on a loaded machine. The time of the small-build tests is given
in Section 7.

.. list-table:: CPU time of the large-build tests
   :header-rows: 1
   :widths: 40 60

   * - Test
     - CPU time
   * - ``top_all_full_large``
     - 20 s
   * - ``top_reaction_large``
     - 111 s
   * - ``top_timed_large``
     - 63 s
   * - ``top_isolation`` on the large build
     - 38 s
