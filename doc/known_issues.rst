============
Known Issues
============

1 Open Issues
=============

Every missed target, failing test, unproven property and feature not yet
built is listed below with its reason. Tests named here that fail are listed
in ``dv/known_failures.txt``, so they run in every landing but do not stop
it.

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
   * - Small build within 40,000 standard cells, macros excluded
     - 124,376 cells (``syn/synth.sh small``)
     - Measured before the per-lane area cuts (receive lane 1,555 to 997
       generic gates, transmit lane 2,685 to 1,747, lane counters narrowed to
       8 bits). The transmit lanes (12 x about 1,750 gates plus buffer
       logic), the receive lanes, the per-lane counters of the register block
       and the calibration engine dominate. The per-port reply staging of the
       large build alone is about 16,000 flops. Not met after two rounds of
       cuts.
   * - ``make pnr`` of the small build
     - Global placement reached by hand with a 2,400 um die
     - ``syn/pnr.sh`` stops at the cell budget check, as designed. Clock tree
       synthesis and routing were not reached.
   * - No negative setup or hold slack at the slow and fast corners
     - -60.3 ns (slow), -20.1 ns (fast) before placement
     - Dominated by the frame phase register, which drives 1,210 loads through
       one unbuffered net before placement. Timing after placement has not
       been measured.
   * - ``make synth`` of the large build
     - Not measured
     - The last run failed on a 21,504-bit inferred memory of the reply
       staging. Each port now has its own store of at most 336 bits, but
       synthesis has not been run again.
   * - A flooding domain raises another domain's 99th-percentile reply
       latency by at most 8 frames
     - 16 frames on a 100 m uplink (``top_sc_uplink_long``)
     - Met with 8 frames on a 73.5 m uplink and 3 frames on a 20.9 m uplink
       (``top_fair +flood=1``) and 5 frames on a 1 m uplink
       (``top_sc_uplink_short``), with ``REPLY_PACE`` set from the uplink
       loop. The pacing of a 100 m uplink is not yet enough.

1.2 Proofs
----------

The state of the required proofs is given below.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 35 65

   * - Property
     - State
   * - Arbiter bounded wait, 4 domains
     - Proved by k-induction (``make formal``)
   * - Reply buffer loses and duplicates nothing and keeps every reserved
       minimum, 4 ports
     - Bounded proof to depth 9 (``formal/sc/nsk_sc.sby bmc``, about three
       minutes). The unbounded ``prove`` task did not finish and is not run.
   * - Alignment invariant to bitslip, 4 ports
     - Not written. The receive-lane unit test sweeps all 80 word-boundary
       offsets on two fibers and checks identical latency instead.

1.3 Design Limitations
----------------------

The limitations below are known in the design as it stands.

.. list-table:: Design limitations
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Four or more replies lost in a row on one port
     - The 2-bit reply sequence number cannot show the gap, so the lost
       credits are found only by the reply timeout, and a block read can then
       return words in the wrong place. This is data corruption in that case
       and must be removed before a release (``doc/slow_control.rst``).
   * - Link tags are request-pool indices
     - The forwarder keeps no per-port slot table and pre-writes no cell at
       admission. A reply cell is taken from a free map when the reply is
       written, against the reservation made at admission. The architecture
       describes a per-port slot table and a pre-write.
   * - Silent port and its counters
     - Reads of a silent port get no timeout reply within 12,000 cycles, and
       ``SC_TIMEOUTS`` and ``SC_LINK_DOWNS`` rise once per event, while
       ``doc/registers.rst`` says they count completed requests
       (``top_sc_timeout``).
   * - Reads around an equalization update
     - In ``top_eq_traffic`` reads to a port whose equalization is being
       updated are answered with ``ST_PORT_DOWN``. Every command around the
       updates matches the reference model. The cause has not been analysed.
   * - Relock time
     - A relock takes about 93 us, because the lock sequence waits for two new
       averaged phases.
   * - Calibration and software updates
     - Software must not schedule its own equalization updates on ports that
       are being calibrated. Their steps are then cancelled and reported as
       calibration errors.
   * - Source files over the size guide
     - ``nsk_sc_merge.sv`` (about 815 lines) and ``nsk_sc_fwd.sv`` (about 680
       lines) are not yet split.

1.4 Verification Gaps
---------------------

The gaps in the verification are listed below.

.. list-table:: Verification gaps
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Mutants of ``nsk_rx_lane`` and ``nsk_cal`` outside CI
     - Their own tests pass, but M26, M28 and M30 (receive-lane reset values
       whose effect ends before any frame is checked) and M29 (a calibration
       port whose echo was lost stays selected) survive. Each needs a new test
       or an equivalence proof, and the two allowed waivers are taken by M01
       and M12. Until then these units' rows run only in ``make mutants``.
   * - Cover points
     - Covergroups are not written yet, so the cover points of
       ``doc/verification.rst`` are event checks inside the tests. Line and
       branch coverage is measured by ``make coverage``.
   * - Flooding figure at its limit
     - ``top_fair +flood=1`` seed 2 raises the other domain's 99th-percentile
       reply latency by exactly 8 frames, the limit. Only two seeds were run.
   * - Bit errors on the uplink
     - ``top_sc_errors`` puts bit errors on every downstream link only, since
       the parent model has no request timer.
   * - Block-read addresses in the endpoint model
     - The endpoint model steps block-read addresses by 1, while
       ``doc/slow_control.rst`` gives 4 per word. The hub forwards the request
       unchanged, so no hub check depends on it.
   * - Large build
     - Only the smoke test and ``top_sc`` were run on the large build.
