Known issues
============

This list holds every failing test, missed target and feature not yet built,
each with a line and its reason. Figures name the make target that measured
them.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - sch_fau meets 2.5 ns only by a thin margin
     - Synthesized alone (``make synth``), the unit meets the clock by 6 ps by
       the synthesis estimate. Synthesis trades spare time for area, so this
       margin stays small by design. By its own guess a build for speed would
       have about 1,060 ps to spare. The tag-bank write, the request-id free
       list, the host response pick and the pick for the tag lookup are now
       registered. The three latest paths all start at the scheduler's issue
       stage (``s1_way0`` to ``s1_rq`` with 6 ps, to ``s1_way1`` with 9 ps
       and to ``s1_way0`` with 25 ps). Before buffering, the worst endpoint
       is in ``sch_fau_eng`` (response buffer count, behind a net of 54
       loads). No layout has been run.
   * - Lookup rate, insert and load-factor targets
     - The lookup-rate window (``top_perf_lookup``, below) measures 140.9 M/s
       against 150 M/s. The insert rate and the 93% load fill have no
       top-level run yet (``make perf`` is not set up); the load factor is
       measured only on the software model of the hash rule
       (``make model``).
   * - Completion lines are mostly written partly full
     - sch_cpl writes a partial CQ line after 32 cycles. With uniform traffic
       from 16 queues at the lookup target, a queue gets an entry about every
       43 cycles, so nearly every entry is written as its own line (about
       0.375 line writes per cycle, against the 0.1 the port budget assumes).
       Contexts are also held until their CQ write is acknowledged, about 60
       more at the lookup target.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Top-level tests not yet written
     - The top-level bench has no test yet for SLVERR on either write of a
       move step, the stash, far tag reuse, ``TABLE_FULL``, the register
       access types, or a host update to one of two copies left by a reset.
   * - Planted faults not yet in the regression
     - ``make mutants`` runs the 30 drawn faults (``doc/mutants.rst``): 17
       are killed by their tests and 13 survive. The survivors need new tests
       or equivalence proofs before the target can join ``make test``'s
       regression run.
   * - ``make formal``, ``make coverage``, ``make mutants``, ``make perf``,
       ``make pnr``
     - Not set up. The SymbiYosys proofs of sch_fau, sch_mov and sch_qm, the
       coverage measurement, the mutant table and the layout come with later
       work.
   * - Whole-design synthesis
     - Only single units have been synthesized. sch_top has been read by the
       elaboration check (``make elab``) only.

Failing tests
-------------

These tests stay in ``dv/tests.list`` with a leading ``!`` and do not fail the
regression.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_perf_lookup``
     - Lookups of present keys from 16 queues on a 2,048-bucket inline table
       at 90% load, memory latency 120 cycles, complete at 0.352 per cycle
       (140.9 M/s at 400 MHz) against the 0.375 the 150 M/s target needs, so
       the test fails its rate check. The window measured 0.235 per cycle
       while an engine request that waited for a way held up every engine
       request behind it and fill reads issued at one every two cycles. With
       both fixed, memory ports run at 0.79 of their rate with up to 110
       reads in flight. A request waits about 150 cycles in sch_fau from
       allocation to issue against a fill latency of 125 cycles. The two
       fills of a pair read complete about 10 cycles apart, because waiting
       fills are picked by group and not by age, and the request issues
       about 8 cycles after the later one. sch_mem holds its fill-read ready
       low for about 13% of the window. Which of these limits the rest has
       not been found.
   * - ``top_smoke_vl``
     - The top-level smoke test under Verilator, which starts every register
       from a random value, stops at the first clock edge because checkers
       judge outputs that reset has not yet cleared (the bench holds reset
       low from time zero with no falling edge). The far-atomic unit's
       checkers now start one edge after reset is first seen low, as the
       memory unit's checker does, and stay quiet. Run with the error limit
       raised, the test passes its own checks, and only ``a_reset_quiet`` of
       the sch_hash and sch_cpl checkers and ``a_ready_in_reset`` of the
       sch_ctx checker fail, all at the first edge.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Move-step revert relies on the memory controller
     - A revert after a failed clearing write is safe only if SLVERR on a
       write means that nothing was written, which the specification now
       requires. A revert that first rewrites the source line and waits for
       its acknowledgment would not need the rule (design review DR-22).
   * - Search revisit filter is approximate
     - sch_bfs records reached buckets in a 1,024-bit filter per search. On a
       table of more than 1,024 buckets a bucket can be taken for one already
       reached and left out, which can send an insert to the stash where a
       path existed. The effect on the stash rate is not measured.
   * - Pointer-table compare rate
     - sch_cmp has 16 compare jobs for pointer tables because a record fetch
       tag has 8 bits. With a 140-cycle record fetch this caps pointer-table
       lookups that hit a tag near 45 M/s. The requirements give no pointer
       target.
   * - Stash rebuild rewrites empty stash slots
     - When a table is enabled, sch_ctx reads each stash slot with a
       compare-and-swap of zero over zero, because plain engine reads of a
       context are answered to sch_cmp. An empty slot is therefore written
       with zero.
   * - Memory unit test leaves the mover client idle
     - The mover's read and write clients of sch_mem are built from the same
       code as the other clients, but the unit test drives only the other
       clients.
   * - Regression runs a subset under Verilator
     - Every test runs under the event simulator. Verilator builds take
       several minutes per testbench, so only one or a few tests of each
       testbench run under it in ``make test``.
   * - Statistics reads under sustained load
     - Register reads of the statistics wait while more than eight statistics
       events are queued. Events are never lost.
   * - Small FIFOs written per unit
     - Several units have their own small flop FIFO module. They are not yet
       merged into one common module.
   * - Large far-atomic modules
     - ``sch_fau_alloc`` (about 1,000 lines), ``sch_fau_sched`` (about 1,070)
       and ``sch_fau_dp`` (about 1,050) still hold more than 600 lines of
       logic each. The intake, the error-log merge and the fill requests have
       been split out. The per-way state of the scheduler and the write
       acknowledgment stage of the datapath are the next boundaries.
   * - RAM wrapper warning
     - With a single row of macros, the read-row index of the macro branch of
       the RAM wrappers can pass the end of its array in synthesis. The index
       is always zero there, so the warning is harmless, but it is not fixed.
