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
   * - A flooding domain raises another domain's 99th-percentile reply
       latency by at most 8 frames, uplinks of 1 m to 100 m
     - 10 frames at 100 m (``top_sc_uplink_long``, seed 1). Within 8 at
       1, 20, 50 and 73.5 m on seed 1 (``top_sc_uplink_short``,
       ``top_sc_flood`` at each length, ``top_fair +flood=1``)
     - The stage that grows is the upstream sender's wait for credit and
       pace. The 8-entry uplink window carries at most 8 replies per credit
       loop (about 49 frames at 100 m), so the pace is ceil(loop / 8) frames.
       Pacing (two attempts), per-domain credit shares (rejected in review,
       ``doc/design_review.rst`` F1 to F4) and late binding of the next reply
       (16 to 10 frames at 100 m) do not close it. Closing it needs an uplink
       window of about 25 entries, which needs a wider credit count and
       sequence field than the frames carry. Over five seeds the sweep before
       late binding gave worst rises of 5, 7, 14, 17 and 23 frames at 1, 20,
       50, 73.5 and 100 m (``make flood_sweep``). The sweep has not been
       repeated with late binding.
   * - ``make pnr`` of the small build, whole
     - Stopped at macro placement (first run), in clock tree synthesis when
       the second run was stopped, -19.15 ns worst setup slack after
       placement
     - Synthesis gives 264,432 cells (124,457 without ABC buffers, 17,497
       flops, 13 macros). At 1800 x 1800 um the macro placer found no room
       (``MPL-0065``); the die is now 2400 x 2400 um. No routed, DRC or
       slack figure exists (``syn/README.rst`` Section 7).
   * - ``make pnr_reduced`` (three ports, same configuration and SDC)
     - Clock tree synthesis done, -7.11 ns worst setup slack, in global
       routing when stopped
     - 58,561 cells without ABC buffers, 5 macros placed. Routing was not
       finished, so no DRC, unrouted-net or sign-off slack figure exists.
   * - No negative setup or hold slack at the slow and fast corners
     - -4.09 ns slow, +2.23 ns fast on the reduced build after gain
       buffering (``syn/time_buffered.sh``)
     - The one failing path is the search for the first free reply cell in
       ``nsk_sc_merge`` (262 cells, a ripple chain), worse in the large
       build. It needs a search tree or a free cell found one cycle ahead.
       The frame-phase fanout is fixed by a phase register per transmit
       lane. The small build after gain buffering and the large build have
       not been timed.
   * - ``make synth`` of the large build
     - Not completed
     - The run passed the memory check that stopped the previous one and was
       still in Yosys optimization after 100 minutes when it was stopped.
   * - Hub latency over 200 relocks per port, large build
     - 70 of 200 relocks, latency 16 on every frame (``make latency_large``)
     - The run was stopped at 70 relocks on a loaded machine. A full run
       takes several hours.

1.2 Failing Tests
-----------------

The tests in ``dv/known_failures.txt`` are listed below.

.. list-table:: Failing tests
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Reason
   * - ``top_eq_traffic``
     - A fine-code change of 200 steps (9.8 ns) on port 1 moves the arrival
       of the port's upstream words by the same amount, because the
       endpoint launches from its received clock. The port's receive lane
       leaves ``LANE_UP`` and takes about 93 us to relock, so requests in
       that time are answered ``ST_PORT_DOWN``. The fix lies in the
       transmit or receive lane (smaller fine-code steps, a capture path
       that follows the port's own scheduled change, or a specification
       that calls such a change disruptive).
   * - ``top_sc_uplink_long``
     - The flood limit above.
   * - ``top_sc_lost_large``
     - Its first run on the modulo-8 reply path stopped on the receive-lane
       assertion ``a_slip_settles`` before the bursts. The checker now
       disables that assertion while the lane's reset source is low, because
       a synchronizer with random initial state can read as released before
       the first ``rx_clk`` edge. The test has not been rerun.
       ``top_sc_lost_burst`` passes on the small build.
   * - ``top_upset``, ``top_upset_double``
     - Written from the upset-injection section of ``doc/verification.rst``.
       In their first run a slow-control reply ended with ``ST_LINK_DOWN``
       where the reference model expected data. The cause is not yet
       analysed. They flip only register-block, time and domain registers.
   * - ``top_isolation_sc``, ``top_isolation_large``
     - With ``+babbler_sc=1``, their first run stopped on the same
       receive-lane assertion as ``top_sc_lost_large``. Not rerun.
   * - ``top_reset_inband``
     - In-band reads of the hub sent around ``rst_core_n`` end with
       ``ST_LINK_DOWN`` where the test expects data. Whether the test or the
       design is wrong is not yet analysed.

1.3 Proofs
----------

The state of the required proofs is given below.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 35 65

   * - Property
     - State
   * - Arbiter bounded wait, 4 domains
     - Proved by k-induction (``make formal``)
   * - Alignment invariant to bitslip
     - Bounded at depth 80 for one lane, every bit offset and both capture
       paths (``formal/rx``). A bitslip may jump to any bit in the proof, and
       depth 80 covers one lock attempt from any offset plus one more, not a
       full search of 79 one-bit slips. Phases from 3T/4 up are checked by
       the simulation twin only. The unbounded run did not converge in 20
       minutes.
   * - Reply buffer loses and duplicates nothing and keeps every reserved
       minimum, 4 ports
     - Bounded proof to depth 9 (``formal/sc/nsk_sc.sby bmc``), with no
       argument that this depth covers the longest sequence through the
       buffer. k-induction at depth 10 did not finish in 7 minutes. That an
       admitted reply never waits for a cell rests on assertions in
       simulation, and the staging overflow check is left out of the proof.

1.4 Design Limitations
----------------------

The limitations below are known in the design as it stands.

.. list-table:: Design limitations
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - State not triplicated
     - The receive capture-path selection, the transmit lane's applied
       settings and the calibration per-port flags are single copies. An
       upset there can disturb one lane or one calibration until it
       recovers. The credit-reset repeat timer of the forwarder is single,
       because an upset only moves a repeat.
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
   * - Calibration and software updates
     - Software must not schedule its own equalization updates on ports that
       are being calibrated. Their steps are then cancelled and reported as
       calibration errors.
   * - Area
     - The small build has about 124,000 cells without ABC buffers before the
       triplication of every setting and link state machine, which adds
       several thousand flops. The per-unit table is in ``syn/README.rst``.

1.5 Verification Gaps
---------------------

The gaps in the verification are listed below.

.. list-table:: Verification gaps
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Cover points not hit
     - The bins of ``dv/cov_known_unhit.txt`` are hit by no test in the
       coverage run, each listed with the test that would hit it: command
       kinds in positions 0 and 1, APB and in-band access meeting on one
       register, some lane transitions and relock causes, a switch to the
       direct capture path, quota 16, a refused pool reservation,
       ``ST_BAD_OP``, late and past timed commands and some equalization
       steps.
   * - Mutants of the new lane code
     - The header search and lock logic were rewritten for triplication. The
       two rows on them whose lines are gone (M24, M28) left the table, and
       three rows were drawn in their place across the units. No row lies in
       the rewritten search.
   * - Gate-level test
     - The synthesized small netlist leaves reset with every control output
       known and passes a directed register and frame check in Icarus
       (``syn/gate_sim.sh``), but no test of ``dv/tests`` has run on a
       netlist.
   * - Lost reply bursts
     - Only lost reply heads on downstream ports are tested at top level.
       Lost bodies are tested in ``sc_unit``, and bursts of lost frames on
       the uplink are not tested.
   * - Flooding figure
     - The 99th percentile is taken from about 190 samples, and one length
       varies by several frames between seeds.
   * - Covergroup binding
     - The quota and timed-merge bins read internal signals of the
       forwarder and the selector.
