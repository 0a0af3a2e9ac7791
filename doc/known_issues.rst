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
     - Synthesized alone (``make synth``), the unit first missed the clock by
       816 ps by the synthesis estimate. The way picks of the scheduler and
       the conflict-table count were pipelined, and it now meets the clock by
       3 ps by the estimate. Before buffering, the host response pick and the
       request-id free list still show about -600 ps, and the limiting path
       is the allocation commit into the tag-bank write. No layout has been
       run.
   * - Lookup rate, insert and load-factor targets
     - The lookup-rate window (``top_perf_lookup``, below) measures 94.1 M/s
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
     - The top-level bench has no test yet for far tag reuse, ``TABLE_FULL``
       or the register access types.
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
       at 90% load, memory latency 120 cycles, complete at 0.235 per cycle
       (94.1 M/s at 400 MHz) against the 0.375 the 150 M/s target needs, so
       the test fails its rate check. Memory ports run at about half their
       rate with 87 reads in flight. The likely limit is that the oldest
       waiting engine request stalls the whole engine source while it waits
       for a way in a crowded set. This is the first attempt at the target.
   * - ``top_smoke_vl``
     - The top-level smoke test under Verilator, which starts every register
       from a random value, stops at the first clock edge: the far-atomic
       unit's reset checkers (``a_reset_quiet`` of the maintenance checker
       first) see outputs that have not yet been reset, because the bench
       holds reset low from time zero with no falling edge. The same test
       passes under the event simulator. The checkers should skip the first
       reset edge, as the memory unit's checker does, but that is not done.
   * - ``top_smoke_rand``
     - From a random initial state with reset held low from time zero, the
       far-atomic unit's checkers report ready and valid outputs high in
       reset and, on one seed, responses that were not outstanding. The
       unit-level random-state tests pass. Whether the bench or the unit is
       at fault has not been found.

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
   * - Conflict table not filled at the top level
     - ``top_path_lct_full`` holds the bucket fills of 128 lookups, but the
       engine holds only 92 lines (46 pair reads) of the 112 entries open to
       it, so the host bound is checked beside a busy but not full conflict
       table. Why the engine stops at 46 pair reads has not been found. The
       full table is covered by the sch_fau unit test ``fau_lct_full``.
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
   * - Error records can be dropped inside sch_fau
     - The merge of the submodules' error records into the one record port
       holds two records per source and has no overflow count.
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
   * - RAM wrapper warning
     - With a single row of macros, the read-row index of the macro branch of
       the RAM wrappers can pass the end of its array in synthesis. The index
       is always zero there, so the warning is harmless, but it is not fixed.
