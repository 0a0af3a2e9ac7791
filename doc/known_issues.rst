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
   * - Insert rate
     - Filling an inline table of 2^16 buckets from empty to 90% (kick limit
       8, budget 256) runs at 33.7 M/s (0.084 inserts per cycle) against
       40 M/s (``make perf PERF_LOG2=16 PERF_RUNS=insert``). The rate is about
       0.21 per cycle up to 40% load, 0.146 from 60% to 70%, and falls to
       0.077, 0.043 and 0.022 in the last three tenths of the fill, as more
       inserts need a path (19,650 took one kick, 2,141 two and 19 three, of
       235,929). All 128 contexts stay in use through the fill, and the memory
       ports run at 0.30 of their rate, so the mover limits the rate. A
       one-step path holds a mover slot for about 575 cycles at a memory
       latency of 120 cycles, nearly all of it spent waiting for the write
       acknowledgments of the log write, the copy and the clear of the step
       and the final compare-and-swap, so eight slots carry about 0.014 paths
       per cycle. A mover slot is now freed when its log clear is sent, and the
       changes of sch_fau and sch_mem made for the lookup rate raised the
       fill from 32.1 to 33.7 M/s. More mover slots, or steps of one path
       that overlap, are the next steps. The fill of 2^20 buckets (about 38 M cycles) has not been run,
       because the performance bench simulates 4,000 to 8,000 cycles per
       second.
   * - Lookup rate on a small table
     - On the 2^20-bucket table of the target the lookup rate is met
       (151.0 M/s, ``make perf PERF_RUNS=lookup PERF_LOOKUPS=100000``). The
       window that CI runs on a 2,048-bucket table keeps the same floor of
       0.375 lookups per cycle and measures 0.362 (``top_perf_lookup``,
       below).
   * - Load factor at full size
     - The 93% fill has run on 2^16 buckets only (``make perf PERF_LOG2=16
       PERF_RUNS=insert``), for the reason given for the insert rate.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``make formal``, ``make coverage``, ``make pnr``
     - Not set up. The SymbiYosys proofs of sch_fau, sch_mov and sch_qm, the
       line and branch coverage measurement and the layout come with later
       work.
   * - Equivalence proofs of three mutants
     - Mutants m23, m24 and m27 change values that are never read, and their
       rows are to be settled by eqy proofs (``formal/mutants``). None of the
       three proofs has finished (``doc/mutants.rst`` gives where each
       stopped), so ``make mutants`` fails on these rows. CI runs the other
       27 rows with ``make mutants-sim``.
   * - Large far-atomic modules
     - ``sch_fau_alloc`` (about 1,000 lines), ``sch_fau_sched`` (about 1,070)
       and ``sch_fau_dp`` (about 1,050) still hold more than 600 lines of
       logic each. The intake, the error-log merge and the fill requests have
       been split out. The per-way state of the scheduler and the write
       acknowledgment stage of the datapath are the next boundaries.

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
       (144.9 M/s at 400 MHz) against the floor of 0.375, so the test fails
       its rate check. The limit is the pool of 128 operation contexts in
       sch_ctx. A temporary probe, which is not part of the project, found no
       free context in about 63% of the window's cycles and about 353 cycles
       from a command's hand-over to its completion, where the floor needs
       about 341. In sch_fau a request issues about 8.7 cycles after the later
       of its fills is written, against 2 cycles when the unit is nearly
       idle. On the full-size table of the target the same design reaches
       0.378 per cycle.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Whole-design timing rests on the synthesis estimate
     - Synthesized whole (``make synth SYNTH_UNITS=sch_top:rtl/top/sch_top.f``),
       the design meets 2.5 ns with 3 ps to spare by the synthesis estimate,
       which counts the buffers that layout will add. The worst paths by that
       estimate end in sch_qm (a per-queue outstanding count) and in the
       conflict-table counts of sch_fau. Synthesis trades spare time for area,
       and it judges that a build for speed would leave about 1,000 ps. The
       timing report of the unbuffered netlist gives a worst slack of
       -2,008 ps, in the response buffer count of ``sch_fau_eng`` behind a net
       of 54 loads. No layout has been run.
   * - Constant registers without reset
     - Synthesis of the whole design finds 1,531 register bits that hold a
       constant, such as ``sch_bfs_c1_live[0]`` of the search's expand
       stage, and takes those that no reset sets to power up with that value.
       Whether any of them is read before it is first loaded has not been
       checked.
   * - ``top_queue_share`` checks past the fence's start
     - The test counts the commands that ``SQ_HEAD`` shows as fetched at or
       past the fence, against a limit of 32, for as long as the fenced
       command has no CQ entry. The limit holds only until the fenced command
       starts, after which the queue may fetch again. The test passes with a
       largest count of 32, but a change of timing can fail it without a
       fault in the design.
   * - ``top_queue_share`` misses commands still being read
     - The test takes the queue's share of the fetch buffer from ``SQ_HEAD``,
       which passes a command only once its lines have arrived. A buffer
       entry is taken when the read is issued, so a queue that holds 33
       entries with two reads in flight reads as 31 and passes. Counting the
       SQ line reads at the memory ports would close this (design review
       DR-23).
   * - Move-step revert relies on the memory controller
     - A revert after a failed clearing write is safe only if SLVERR on a
       write means that nothing was written, which the specification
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
   * - Conflict table not filled at the top level
     - ``top_path_lct_full`` holds the bucket fills of 128 lookups, but the
       engine holds only 93 lines (46 pair reads) of the 112 entries open to
       it, so the host bound is checked beside a busy but not full conflict
       table. Why the engine stops there has not been found. The full table
       is covered by the sch_fau unit test ``fau_lct_full``.
   * - Pointer-table compare rate
     - sch_cmp has 16 compare jobs for pointer tables because a record fetch
       tag has 8 bits. With a 140-cycle record fetch this caps pointer-table
       lookups that hit a tag near 45 M/s. The requirements give no pointer
       target.
   * - CQ lines at low per-queue rates
     - A CQ line waits at most 256 cycles for its fourth entry. At the
       lookup target each queue fills a line in about 172 cycles, and the
       full-size lookup run writes 0.258 CQ lines per completion (``make
       perf``), close to the 0.25 of full lines. In the smaller window of
       ``top_perf_lookup`` 3,840 lookups gave 1,243 CQ line writes, 0.32 per
       completion.
   * - Response path freedom is argued, not tested
     - sch_ctx queues a request of every context for sch_fau and sch_bfs, so
       a response never waits for those units to take a request. The
       earlier eight-entry FIFOs could hold both sch_ctx and sch_fau when
       the requests of responses filled them under insert load, which hung
       the insert fill of the performance bench near 60% load before the
       change. No directed test reaches that case, so the fix rests on the
       reasoning, on the checker of one request per context and on the
       fills of ``make perf`` that now finish.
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
     - Every test runs under the event simulator. Only one or a few tests of
       each unit bench run under Verilator in ``make test``, because each
       Verilator bench takes minutes to build. Of the top-level bench only
       ``top_smoke_vl`` runs under Verilator, from a build that leaves the
       queue and path test groups out (``dv/top/tb_top_basic.f``), which
       took 113 s of Verilator's processor time before its C++ compile.
       Verilator inlines every task call, so its build time grows faster than
       the test code. The whole bench stayed in Verilator's gate optimization
       for more than 20 minutes (5.7 min of processor time) and never
       finished. With that stage turned off (``-fno-gate``) it stayed more
       than 3 minutes in the stage that schedules nonblocking assignments,
       about 16,000 of which came from the inlined register and host driver
       tasks. Those drivers now drive their ports from one process per
       channel. With the new drivers the gate stage alone still ran for more
       than 2.7 minutes of processor time, but with ``-fno-gate`` as well the
       whole bench was converted in 316 s of processor time. That build
       fails ``top_smoke`` at the first clock edge, where ``a_count_range``
       of the owner FIFO in sch_ctx fires on a random count, which the
       build with gate optimization does not. Verilator warns that
       ``-fno-gate`` can cause ordering problems, and whether this is one or
       a reset hazard of the first edge under a random initial state has
       not been found, so the whole bench is not built in ``make test``.
   * - CI takes far longer than ten minutes
     - The last clean-clone run of ``.ci/run`` before these changes took
       2,927 s, most of it in the Verilator build of the whole top-level
       bench. CI now builds that bench without the queue and path groups,
       runs lint and elaboration beside the tests, starts the longest tests
       first and compiles each event-simulator bench once
       (``dv/README.rst``). A clean-clone run on 8 cores took 2,896 s (67.7 min
       of user time) while other regressions held the load average between
       20 and 150. Its test stage took 2,322 s and ``make mutants-sim`` 575 s
       (27 rows passed), with lint (1,964 s) and elaboration (284 s) beside
       them, and every run was several times slower than on an idle
       machine (sch_fau's
       Verilator build 1,801 s against 353 s, ``top_path_kicks`` 727 s
       against 112 s). That run's sch_fau build hit the build limit of the
       time (1,800 s, since raised to 3,600 s), so its five Verilator tests
       failed. The user time of the run puts an idle 8-core machine at no
       less than about 9 minutes and a 2-core machine at no less than about
       35. The length on an idle machine and on 2 cores has not been
       measured.
   * - Statistics reads under sustained load
     - Register reads of the statistics wait while more than eight statistics
       events are queued. Events are never lost.
   * - The performance bench runs without checkers
     - ``make perf`` builds the block without its bound checkers, to keep the
       full-size runs fast. Its figures are checked only by the bench's own
       checks of every completion and of the statistics registers.
