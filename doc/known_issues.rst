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
   * - Lookup rate
     - ``make perf`` measures 79.7 M/s (0.199 lookups per cycle over 100,000
       lookups) against 150 M/s on the 2^20-bucket table at 90% load. The
       contexts run out first. All 128 are in use nearly all the time (127.6
       on average), although a context is freed when its completion is handed
       to sch_cpl and CQ lines are written mostly full (0.36 line writes per
       lookup, where full lines would give 0.25). The sch_ctx request port of
       sch_fau is stalled in 76% of cycles, and a request waits there for a
       way in 78%. Each lookup therefore holds its context about 640 cycles,
       more than five times the memory latency of its one pair read. The
       memory ports carry 0.44 lines per cycle each. A lookup moves 4.4 lines
       (two command lines, two bucket lines and 0.36 CQ line writes), so the
       ports alone would allow about 0.46 lookups per cycle, and the target
       needs 82% of their rate. The smaller window of ``top_perf_lookup``
       (below) measures 94.1 M/s.
   * - Insert rate
     - ``make perf`` has run the fill on 2^12 to 2^16 buckets only, because
       the bench simulates about 4,000 cycles per second and a fill of 2^20
       buckets takes about 38 M cycles. On 2^16 buckets the fill from empty to
       90% runs at 32.1 M/s (0.080 inserts per cycle) against 40 M/s, the same
       as on 2^14, and on 2^12 at 32.9 M/s. The rate is 0.16 to 0.19 inserts
       per cycle up to 55% load and falls to 0.043 and 0.022 in the last two
       tenths of the fill, as more inserts need a path (21,690 of 235,929 took
       1 to 3 kicks). Through most of the fill all 128 contexts are in use.
       Filled on to 93%, no insert of 243,793 went to the stash on 2^16
       buckets, and the statistics registers match the completions.
   * - CQ line writes per completion
     - In the lookup-rate window (``make test TEST=top_perf_lookup``), 3,840
       lookups from 16 queues gave 1,243 CQ line writes at the memory ports,
       0.32 per completion, where full lines would give 0.25.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Planted faults not yet in the regression
     - ``make mutants`` runs the 30 drawn faults (``doc/mutants.rst``): 17
       are killed by their tests and 13 survive. The survivors need new tests
       or equivalence proofs before the target can join ``make test``'s
       regression run.
   * - ``make formal``, ``make coverage``, ``make mutants``, ``make pnr``
     - Not set up. The SymbiYosys proofs of sch_fau, sch_mov and sch_qm, the
       coverage measurement, the mutant table and the layout come with later
       work.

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
       at 90% load, memory latency 120 cycles, complete at 0.362 per cycle
       (144.9 M/s at 400 MHz) against the 0.375 the 150 M/s target needs, so
       the test fails its rate check. The limit is the pool of 128 operation
       contexts in sch_ctx. A temporary probe, which is not part of the
       project, found no free context in about 63% of the window's cycles,
       an average of 127.6 contexts in use, and so about 353 cycles from a
       command's hand-over to its completion. The target needs about 341. A
       fill read of sch_fau takes 126.5 cycles on average from sch_mem's
       acceptance to its response. Per-port request buffers in sch_mem and
       fills picked in allocation order raised the rate from 0.355 to 0.362.
       In sch_fau a fill is written into the bucket buffer 3.3 cycles after
       its response on average, and a request issues 8.7 cycles after the
       later of its fills is written, against 2 cycles when the unit is
       nearly idle. The rest of the 353 cycles lies in the context's own
       steps, which the probe did not split.
   * - ``top_smoke_vl``
     - The top-level smoke test under Verilator builds (about 30 minutes with
       ``NPROC=4``) but stops at time zero with ``Null pointer dereferenced``
       at the ``wait (streams_done == 4)`` of the ``path_lct_full`` test in
       ``dv/top/tb_top_tests_path.svh``, which the smoke test never calls.
       That wait is on an automatic variable of the task, written by the
       processes it forks. Every unit checker now starts one edge after reset
       is first seen low, and the smoke test passes from a random start under
       the event simulator (``top_smoke_rand`` and its two other seeds, and
       with the seed column set to each of 3 to 11).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``top_queue_share`` checks past the fence's start
     - The test counts the commands that ``SQ_HEAD`` shows as fetched at or
       past the fence, against a limit of 32, for as long as the fenced
       command has no CQ entry. The limit holds only until the fenced command
       starts, after which the queue may fetch again. The test passes, with a
       largest count of 32. Before the fill and memory changes of the lookup
       rate it failed at 33: the fenced command left the buffer at cycle
       14,882, every sample before then read 32 or less, and the first
       sample of 33 came at cycle 15,022. A change of timing can therefore
       fail the test without a fault in the design.
   * - ``top_queue_share`` misses commands still being read
     - The test takes the queue's share of the fetch buffer from ``SQ_HEAD``,
       which passes a command only once its lines have arrived. A buffer
       entry is taken when the read is issued, so a queue that holds 33
       entries with two reads in flight reads as 31 and passes. Counting the
       SQ line reads at the memory ports would close this (design review
       DR-23).
   * - Move-step revert relies on the memory controller
     - A revert after a failed clearing write is safe only if SLVERR on a
       write means that nothing was written, which the specification now
       requires. A revert that first rewrites the source line and waits for
       its acknowledgment would not need the rule (design review DR-22).
   * - Search index sets can fill
     - sch_bfs records the buckets a search reads in 128 sets of eight. When
       nine buckets that one search reads share bits 6:0, the ninth is not
       recorded and can be read again, which costs budget, and a path through
       both reads is refused. By a Poisson estimate, about 3% of searches
       that read 256 buckets of a large table have such a set, and it matters
       only when the search meets one of those buckets again. How often it
       sends an insert to the stash is not measured.
   * - Mover bounds the insert rate near 90% load
     - A one-step path holds a mover slot for about 575 cycles at a memory
       latency of 120 cycles, nearly all of it spent waiting for four write
       acknowledgments: the log write, the copy and the clear of the step,
       and the final compare-and-swap. The log clear is sent but not waited
       for. Eight slots then carry about 0.014 paths per cycle. In a software
       fill of an inline table to 90% (kick limit 8, budget 256), 9.2% of
       inserts needed a path, half of them in the last tenth of the fill.
       Averaged over the fill this gives 0.106 to 0.120 inserts per cycle,
       for a direct-insert rate of 0.2 to 0.3 per cycle, against the 0.1 of
       the target, so the margin is thin. This is an estimate from the
       mover's states in one ``top_displace`` run scaled to the target
       latency, not a figure measured by a make target.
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
   * - CQ lines are written partly full at low per-queue rates
     - A line waits at most 256 cycles for its fourth entry. In the
       lookup-rate window of ``top_perf_lookup`` each queue gets an entry
       about every 68 cycles. A temporary probe on the sch_cpl write port,
       which is not part of the project, counted 1,220 line writes for the
       3,840 entries, 706 of them full (2,698 with 26 full under the former
       32-cycle rule). ``top_perf_lookup`` now prints the count of CQ line
       writes at the memory ports (above), but not how many were full. At the 150 M/s
       target a queue would fill a line in about 172 cycles, which has not
       been measured because the target is not reached.
   * - Response path freedom is argued, not tested
     - sch_ctx queues a request of every context for sch_fau and sch_bfs, so
       a response never waits for those units to take a request. The
       earlier eight-entry FIFOs could hold both sch_ctx and sch_fau when
       the requests of responses filled them under insert load. No test
       reaches that case, so the fix rests on the reasoning and on the
       checker of one request per context.
   * - Unreadable stash line at enable
     - A stash line whose read fails while the table is enabled is logged
       (``SCH_ERR_STASH_READ``) and its entries are taken as empty. A key in
       that line is then not found, so an insert of that key can store it a
       second time.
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
     - sch_bfs, sch_ctx, sch_cmp, sch_cpl and sch_fau use the common FIFO
       (``sch_fifo``). Other units that have their own small flop FIFO module
       are not yet moved to it.
   * - Whole-design timing rests on the synthesis estimate
     - Synthesized whole (``make synth SYNTH_UNITS=sch_top:rtl/top/sch_top.f``),
       the design meets 2.5 ns by 1 ps by the synthesis estimate, which counts
       the buffers that layout will add. The worst paths by that estimate are
       in sch_fau (allocation count, scheduler ready flags). Synthesis trades
       spare time for area, and it judges that a build for speed would leave
       about 860 ps. The timing report of the unbuffered netlist gives a
       worst slack of -2,028 ps, mostly on nets of high fanout, and its
       figures move by up to 300 ps between runs of unchanged units. In that
       report sch_qm ends at -119 ps (a per-queue count behind the retire
       pick), sch_reg at -244 ps (error-log overflow count), sch_mem at
       +59 ps and sch_hash at +130 ps. No layout has been run.
   * - Fetch errors are not driven at the top level
     - No top-level test makes a command line read fail. sch_qm takes the
       code and address of a failed fetch from per-queue head flags, and the
       checker assertion ``a_head_flags`` compares them with the entry on
       every pick, but without a failed fetch it only sees clear flags.
   * - Large far-atomic modules
     - ``sch_fau_alloc`` (about 1,000 lines), ``sch_fau_sched`` (about 1,070)
       and ``sch_fau_dp`` (about 1,050) still hold more than 600 lines of
       logic each. The intake, the error-log merge and the fill requests have
       been split out. The per-way state of the scheduler and the write
       acknowledgment stage of the datapath are the next boundaries.
