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
   * - Insert rate and load factor at full size
     - Both are met on 2^16 buckets and have not been measured on the
       2^20 buckets of the target. Filling 2^16 buckets from empty to 90%
       with kick limit 8 and budget 256 runs at 46.8 M/s (0.117 inserts per
       cycle), and filling on to 93% sends 0 of 243,793 inserts to the stash,
       with the statistics registers matching the completions (``make perf
       PERF_LOG2=16 PERF_RUNS=insert``). That rate needs the 16 mover slots
       of design review DR-26; with eight it was 33.7 M/s. The fill of 2^20
       buckets needs about 32 M cycles to 90% and about 38 M to 93%. The
       performance bench now takes card memory from a C++ model, which gained
       about 9%, because 96% of its time is the model of sch_top itself, and
       it simulates 3,200 to 4,200 cycles per second of a free core, so the
       run needs more than 2.5 hours and no run of ``make perf
       PERF_RUNS=insert`` at 2^20 has finished. The latest run reached half
       of the fill at 0.210, 0.209, 0.209, 0.206 and 0.197 inserts per cycle
       over its first five tenths, 0.206 over the half, as the 2^16 fill does
       (``dv/perf/README.rst``). The rate per tenth of
       the 2^16 fill, measured before the last changes of sch_fau and
       sch_ctx (the final run gives the same 0.117 overall), is below.

       .. list-table::
          :header-rows: 1

          * - Tenth of the fill
            - 1
            - 2
            - 3
            - 4
            - 5
            - 6
            - 7
            - 8
            - 9
            - 10
          * - Eight slots, 2^14 buckets
            - 0.203
            - 0.210
            - 0.208
            - 0.209
            - 0.196
            - 0.176
            - 0.149
            - 0.079
            - 0.042
            - 0.021
          * - 16 slots, 2^14 buckets
            - 0.204
            - 0.209
            - 0.207
            - 0.207
            - 0.194
            - 0.177
            - 0.148
            - 0.117
            - 0.073
            - 0.036
          * - 16 slots, 2^16 buckets
            - 0.208
            - 0.209
            - 0.209
            - 0.206
            - 0.197
            - 0.174
            - 0.150
            - 0.116
            - 0.074
            - 0.037
   * - Layout of sch_fau
     - Not laid out. Synthesized alone (``make synth``), sch_fau has 448,542
       cells, 86,672 of them registers, and 282 RAM macros, and meets 2.5 ns
       by the synthesis estimate with 1 ps to spare, which is its best
       figure. Its layout (``make pnr PNR_UNITS=sch_fau``) took 3.5 minutes
       to build the floorplan and had not placed the macros after a further
       10 minutes, on a machine loaded to 120 on eight cores. At the rate of
       the smaller units it needs several hours there, so it was stopped to
       leave room for the others. A layout at a reduced size was not possible
       without a change of the RTL, because its sizes (``SCH_FAU_LINES``,
       ``SCH_FAU_LCT_ENTRIES`` and the rest) are localparams of its include
       file and not parameters of the unit.
   * - Hold of sch_ctx
     - The layout of sch_ctx (``make pnr PNR_UNITS=sch_ctx``, 118,222 cells
       and 112 macros after synthesis) was stopped in global routing after
       50 minutes, with its hold repair unable to close. A timing analysis
       of its layout after the clock tree (``4_cts.odb``) gives a setup slack
       of 25 ps at WC (at the read address of the stash tag macros) and
       1,042 ps at BC, and a hold slack of -520 ps at WC and -324 ps at BC.
       The worst hold paths run from the input ports to their first
       register, for example from ``sch_cmp_ctx_rsp_dup_data[62]`` to
       ``u_dispatch.dup_data_s1[62]``. The clock reaches these registers
       after 490 ps at WC, while the minimum input delay of 20 ps is counted
       from the ideal clock, and hold repair stopped at its limit of 30,106
       buffers. This is a fault of the port model of the constraints, not of
       the RTL, because at the top level the neighbour's register sits on
       the same tree. Timing the ports against a virtual clock that follows
       the tree does not close it alone, because the tree reaches some
       macros after 55 ps and the registers after up to 490 ps (setup skew
       297 ps). The next attempt needs port delays at the latency of the
       registers and a tree with less skew between macros and registers.
   * - Hold of sch_cpl
     - sch_cpl is routed with no violation and every net routed, and meets
       setup with 69 ps to spare at WC and 1,165 ps at BC (``make pnr
       PNR_UNITS=sch_cpl``). It misses hold by 159 ps at WC and 126 ps at
       BC, on paths from the input ports to their first register, for
       example from ``sch_reg_q_cqbase[423]`` to
       ``u_job_fifo.sch_fifo_store[4][3]``. The cause is the one given for
       sch_ctx: the input's minimum delay is counted from the ideal clock,
       and hold repair did not pad every such input by the latency of the
       tree.
       The equivalence proof of its routed netlist ended without an answer
       (exit 2) after 16 minutes: the tool found no relation between the
       registers of the RTL and the netlist, and suggests naming the reset
       (``rst_n`` at 0) in the job, which has not been tried.
   * - Routing of sch_bfs
     - The router leaves sch_bfs (50,168 cells and 112 macros after
       synthesis) with violations, in two attempts (``make pnr
       PNR_UNITS=sch_bfs``). At a core utilization of 45% it left 1,365
       violations after five rounds and some nets unrouted. At 30%, the
       setting now in ``syn/config.mk``, it left 2,428 violations after six
       rounds (808 at its best round), and extraction refused the layout.
       Most violations lie on M4 at the pins of the fakeregfile_128x64
       macros of the search index (``u_index.u_rows``), which 763 of the
       2,428 name, so the next attempt needs more room or a keep-out on M4
       around those macros than the 2 um halo gives. After global routing of
       the first attempt, setup had 255 ps to spare, and hold repair left
       -306 ps at a write data pin of a landing-queue macro
       (``u_land.u_land``). 

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout of every unit
     - ``make pnr`` lays out, checks and proves each unit. On this machine,
       under a load of 40 to 120 on eight cores, a unit of 80,000 cells took
       27 minutes to lay out and 6 minutes to prove.
       sch_reg, sch_qm, sch_cmp and sch_mov have not been laid out for lack
       of time. The layout of sch_mem stopped at pin placement, because its
       6,801 pins exceed the 6,624 places that every second track of its
       edge gives. ``syn/config.mk`` now lets its pins take every track, and
       that layout has not been run.
   * - ``make formal``
     - The sch_qm and sch_mov proofs run at reduced sizes and pass. With the
       machine under load, ``qm_prove`` took 77 s, ``mov_prove`` 223 s,
       ``qm_cover`` 407 s, ``qm_bmc`` 469 s and ``mov_cover`` 657 s (``make
       formal FORMAL_TIMEOUT=3000``), and ``qm_fence`` took 2,990 s in an
       earlier run. CI runs these five with a limit of 1,500 s each (``make
       formal-ci``), and ``qm_fence`` runs only in ``make formal``, whose
       default limit of 600 s per task it exceeds. The sch_fau tasks fail
       ``make formal`` and are not in CI. ``fau_bmc`` fails on the tag reuse
       rule: the far channel accepts further requests after a request that
       reuses a tag in flight, where the specification says it accepts none
       until the earlier request is answered. ``fau_fresh``, the same check
       with unique far tags, passes to depth 20 but took 1,872 s, above the
       CI limit. ``fau_cover`` reached two of its
       eight covers (a queued request at cycle 15 and an engine answer at
       cycle 27) before it was stopped at 1,540 s. The sch_fau progress
       bound (44 cycles at the proof size) is longer than the proof depth,
       so only the simulation checker tests it. The tag reuse rule has no
       simulation assertion yet, and the sch_fau proofs have no induction
       task.
   * - Coverage goal and cover points
     - ``make coverage`` merges the Verilator data of the unit and top-level
       tests. Every unit meets 90% of lines and of branches, the lowest
       being sch_mov (94.2% of lines, 92.1% of branches), except the shared
       FIFO of ``rtl/common``, whose lines are counted per instance and miss
       for the landing ready FIFO of sch_bfs, which never holds two entries
       in a test. One cover property (``c_all_busy`` of sch_mov) and seven
       bench cover points are missed: a fetch error in the Verilator data,
       ``CONFLICT`` of an inline upsert and delete, a host CAS landing
       mid-path (reached only by the two tests whose Verilator runs crash),
       and a reset with a far request, a host load or a host store open.
       Each is listed with its reason in ``dv/coverage/known_misses.tsv``,
       which the report reads, so these misses do not fail the target, and
       a listed miss that is hit does. The corner case of an alternate equal
       to its primary is not a cover point, because sch_hash replaces such
       an alternate inside its pipeline where the bench cannot see it, and
       the plan's other cover areas (hash key lengths, search and
       serialization-point cases, far operations by status, error cases,
       fetch sizes, table enable and repair cases) are not yet written as
       points.
   * - Equivalence proof of mutant m24
     - Mutant m24 changes a default of the scheduler that is never read, and
       its row is to be settled by ``formal/mutants/m24.eqy`` on
       ``sch_fau_sched_way`` alone. With one partition per register the
       proof would take hours, and with the partitions merged into one the
       single SAT run (about 19 million variables) had not finished when last
       checked (``doc/mutants.rst``), so
       ``make mutants`` fails on this row. CI runs the other rows with
       ``make mutants-sim``.
   * - Module size
     - After the splits of the allocation stage, the scheduler and the
       datapath, the largest far-atomic modules hold about 620 non-blank,
       non-comment lines (``sch_fau_sched``, ``sch_fau_dp``).
       ``sch_fau_host`` and ``sch_reg`` are split, and no part of them holds
       more than 585 such lines. Now that ports are declared in the body
       with named widths, ``sch_mem``, ``sch_mov`` and ``sch_bfs`` count 716,
       685 and 758 non-blank lines, of which 421, 452 and 584 are not port
       lists or comments, so they are not split. ``sch_ctx`` counts 761 such lines
       now that its ports are declared in the body with named widths, of
       which 379 are logic (statements and port connections of its
       instances), 240 declarations and the rest its port list, after its
       hash port moved to ``sch_ctx_hash_port``. ``sch_ctx_dispatch``
       counts 711, of which 375 are logic.
   * - Planned top-level tests not yet written
     - ``top_perf_insert`` (insert rate at fixed loads) is in the
       verification plan but not written.

Failing tests
-------------

A failing test stays in ``dv/tests.list`` with a leading ``!`` and a row
here, and does not fail the regression.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top_path_host_free_vl``, ``top_path_host_victim_vl``
     - ``top_path_host_free`` and ``top_path_host_victim`` under Verilator.
       In ``top_path_host_free`` the first two cases
       (``path_host_free_cas``, ``path_host_free_swap``) pass, and the run
       ends with a segmentation fault at the start of the third, in
       ``path_group``, as it copies a key handle of ``path_keys``: the key
       object has already been freed. ``top_path_host_victim`` ends with a
       segmentation fault as well. The event simulator passes every case of
       both. Since the tests became class methods, the setup tasks hand
       their keys back through ``output`` queues of class handles, and the
       host-write cases use them in a ``fork`` beside ``wait_idle``. A small
       case with the same pattern (an output queue of handles filled by a
       function, read in a forked loop, six times) runs cleanly under
       Verilator, so the fault is not yet pinned to the bench or to
       Verilator. The other path tests that use the same setup pass under
       Verilator. ``make coverage`` runs both tests under Verilator as well
       and reports them as this known issue (``COV_KNOWN``).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Lookup window has little margin
     - ``top_perf_lookup`` completes lookups of present keys from 16 queues on
       a 2,048-bucket inline table at 90% load, memory latency 120 cycles, at
       0.375 per cycle (3,840 lookups in 10,240 cycles, 150.0 M/s at
       400 MHz) against its floor of 0.375, so it passes with no margin.
       Before the table enable stopped stepping through the 32 stash
       entries one per cycle it gave 0.376 (10,223 cycles). The enable
       ends before the lookups start, so only the start of the window moved,
       and the lookups' own path in sch_ctx did not change by a cycle. The
       128 operation contexts of sch_ctx are all in use most of the time,
       and the wait until sch_fau takes a pair read is the largest part of a
       lookup's time. A change that adds a few cycles to a lookup's time in
       sch_fau can fail the test without a fault in the design.
   * - Whole-design timing not met before buffering
     - Synthesized whole (``make synth SYNTH_UNITS=sch_top:rtl/top/sch_top.f``),
       the design meets 2.5 ns with 3 ps to spare by the synthesis estimate,
       which counts the buffers that layout will add. Synthesis aims at nine
       tenths of the period and builds the buffer trees of nets that reach
       eight or more register or macro data pins. The timing report of the
       netlist itself misses at 8 endpoints: five completion-queue counts of
       sch_qm (``u_qm.u_sched.sch_qm_cq_used``) by 7 to 43 ps, and three
       counts of the conflict table of sch_fau allocation
       (``u_alloc.u_lct``) by 2 to 4 ps. The scheduler change touches
       neither. In the run before it, the worst endpoint of sch_qm had
       62 ps, and with sch_fau synthesized alone the conflict-table counts
       had 154 ps. Every macro input pin has at least 257 ps
       (read enable of the parent store of sch_bfs).
       The issue pick of the sch_fau scheduler, which missed at 25 endpoints of
       stage 1 (``s1_way0``, ``s1_way1``, ``s1_rq``, ``s1_full``) by 141 to 229
       ps, is met. None of its endpoints is among the 40 worst of the whole
       design, whose last has 40 ps. The netlist of that run was timed again by
       synthesis as written, with the scheduler's data pins as endpoints, which
       gives the same -43 ps at sch_qm as the report. There the endpoints of
       the pick have at least 153 ps (``s1_ways``, the mask of the picked
       request's ways). The scheduler's worst endpoint has 113 ps, the line
       state of a way written at issue, on a path from ``s1_way`` through the
       check of the request's other line, which is outside the pick. The pick
       now keeps registered masks of the ways in flight in place of the gap
       mask decoded from the stage ways, and reads the picked queue head inside
       each group of 16 ways. The registered masks alone left 25 endpoints of
       stage 1 missing by up to 140 ps in the whole design, and by up to 92 ps
       with sch_fau alone, on a path from the last picked way through the
       256-bit round-robin mask into the head read. With sch_fau synthesized
       alone (``make synth``), the estimate leaves 12 ps and the netlist
       report's worst endpoint has 17 ps, both at the conflict-table counts,
       and the scheduler's worst endpoint has 192 ps (a request link written at
       issue, from ``s1_way1``).
       With sch_bfs alone (``make synth SYNTH_UNITS=sch_bfs:rtl/bfs/sch_bfs.f``)
       the estimate leaves 257 ps and the worst endpoint has 254 ps, and the
       landing queue, which missed by 326 ps before, has 469 ps. That sch_bfs
       run was made before synthesis built buffer trees. The units laid out
       by ``make pnr`` are listed under measured results in the README, and
       sch_fau has not been laid out.
       With sch_ctx synthesized alone after its record macros were given
       their read address from the first valid event candidate (``make synth
       SYNTH_UNITS=sch_ctx:rtl/ctx/sch_ctx.f``), the netlist report's worst
       endpoint has 165 ps (the record macro address, -518 ps at ``ctx_s1``
       before) and the estimate 42 ps.
       The worst endpoint of each unit in the whole-design report is
       below (ps).

       .. list-table::
          :header-rows: 1

          * - Unit
            - Worst slack
            - Endpoint
          * - sch_qm
            - -43
            - ``u_sched.sch_qm_cq_used``
          * - sch_fau
            - -4
            - ``u_alloc.u_lct.count``
          * - sch_bfs
            - 102
            - ``sch_bfs_open``
          * - sch_ctx
            - 131
            - ``u_stash.valid_bits``
          * - sch_mem
            - 136
            - ``u_wr1.sch_mem_list_head``
          * - sch_reg
            - 141
            - ``u_errlog.entries``
          * - sch_cpl
            - 157
            - ``u_job_fifo.sch_fifo_store``
          * - sch_hash
            - 356
            - ``u_key.sub_s1``
          * - sch_mov
            - 520
            - ``g_slot.u_slot.lock_bucket``
          * - sch_cmp
            - 683
            - ``sch_cmp_ctx_rsp_hit_data``
   * - Constant registers without reset
     - Synthesized whole (``make synth SYNTH_UNITS=sch_top:rtl/top/sch_top.f``),
       the design has 1,537 register bits that synthesis reports as
       constant (FLOW-050). The register record beside the netlist marks
       3,260 bits constant; how the two counts differ has not been broken
       down. Of the 3,260, 377 are set by a reset and 2,883 are not: sch_mem
       783, sch_cpl 686, sch_fau 642, sch_reg 402, sch_mov 213, sch_ctx 108,
       sch_cmp 32 and sch_bfs 17. None of the 2,883 is control state, so no
       reset was added. Each is a data field that a valid flag, a count or a
       read mask qualifies: queue and skid entries, staged completion
       entries, request fields that go out beside their valid, error records
       held for the error log, and the children of the expansion stage of
       sch_bfs. For 2,189 of them the code that loads and reads them was
       read, and each is loaded before it is read. The other 694 bits are
       not shown, because their readers were not read in full: the FIFO
       heads of sch_cmp (32 bits), sch_cpl (4) and sch_ctx (36), the dispatch
       fields ``cpl_data_s2``, ``early_status_s1`` and ``fau_data_s2`` of
       sch_ctx (72), and the fill-pair FIFO and engine request queues of
       sch_fau (550).
   * - ``top_queue_share`` counts from the fence on
     - The test counts only the commands at or past the fence, which cannot
       start while the record read is held. Earlier commands leave the fetch
       buffer at times the bench cannot see, so until the six free lookups
       before the fence have completed, the count is a lower bound of the
       queue's share. The largest count seen is 32.
   * - Second copy after a failed move-step write and a reset
     - A move step whose last write fails (the revert's write of either
       line, or the restoring write after a failed copy) can leave an
       identical second copy of its key in card memory until the bucket
       buffer writes that line again, which happens after the path's move
       log line has been cleared. A reset in that time leaves both copies,
       which the repair does not see, and the specification's rule for a key
       found in two slots applies. The protocol model runs write errors only
       without a reset, so this case is not model checked (design review
       DR-22).
   * - Buffered copy of a queue or move-log line (DR-27)
     - A host store to a CQ line of a disabled, idle queue, or to a move-log
       line before any table is enabled, is allowed. If its write returns
       SLVERR, the bucket buffer keeps the line dirty and writes it again
       before it leaves the buffer. Once the queue or the log is in use, the
       block writes those lines straight to card memory, and the buffer's
       later rewrite can overwrite completions or a path record. The fix of
       the review (the enable waits until the region's buffer lines are
       written and dropped) has not been built.
   * - Log writes not counted in flight (DR-30)
     - ``MOVE_LOG_BASE`` is refused while any table is enabled, runs an
       enable or has commands in flight (``top_log_base_busy``). A table's
       in-flight count can still reach zero before the write that clears
       the ``VALID`` bit of its path's log line is acknowledged, so a log
       moved right after the count reaches zero can receive that write.
       Counting the log writes in flight has not been built.
   * - Open rules of the specification (DR-34, DR-36)
     - The specification does not yet fix: what card memory holds after
       ``SCH_ERR_LINE_LOST`` now that a failed write may have been made
       ("Responses" still says the older content), the beats and status of a
       ``READ2`` refused for a block-owned line, whether a refused far atomic
       is logged, the encoding of the status field of
       ``SCH_ERR_STASH_READ`` and ``SCH_ERR_SEARCH_READ``, the outcome of
       SLVERR on the write that clears a log line's ``VALID`` bit, and
       whether the repair's writes are acknowledged before ``READY`` sets.
       The tests check none of these outcomes.
   * - sch_fau sizes are not parameters
     - The buffer geometry, conflict-table size, tag count and request IDs of
       sch_fau are localparams of ``sch_fau_defs.vh`` and of the allocation
       and scheduling modules, not parameters of the unit. sch_fau therefore
       cannot be laid out at a reduced size, and its proof at four line
       entries and eight tags cannot be built from the same RTL.
   * - Correctable error counted twice after a failed revert write
     - The revert's write of the source line leaves the bucket buffer as it
       is, so a correctable error found in the source line on that pass is
       not written back corrected then. When that write fails too, the next
       read of the line corrects and counts the same error again in
       ``ECC_CORR_COUNT``. No test reaches this case.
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
       engine holds only 93 lines of the 112 entries open to it, so the host
       bound is checked beside a busy but not full conflict table. This is a
       limit of the test, not a fault. ``sch_fau_eng`` keeps two beats of its
       128-beat response buffer for every open request, so at most 64 engine
       requests are open. The 128 lookups of the test read only 137 bucket
       lines between them, and the 64 pair reads that are open cover 93 of
       them. A probe of the test saw 64 open pair reads and no refused
       allocation. Keys whose bucket lines do not repeat would fill the 112
       entries with 56 pair reads. The full table is covered by the sch_fau
       unit test ``fau_lct_full``.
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
   * - Two write clients on one line are not driven in the sch_mem bench
     - sch_mem gives every write to one line the same AXI ID and leaves the
       order between two clients' writes to one line to the port's
       round-robin. The specification now refuses host loads, stores and far
       atomics on a queue or the move log, and host stores and far atomics on
       a stash, while the block uses them, so the completion writer, the mover
       and sch_fau never write one line. ``top_regions`` checks the refusals,
       stores to CQ lines while their completions are written, and the lines
       just past each region. The sch_mem bench still writes each line from
       one client only. Regions that overlap a table's buckets or records are
       forbidden by the specification but not checked by the block, and a
       host load of a queue line while the queue is idle can leave a stale
       copy in the bucket buffer, as the specification states.
   * - Host W beat before its AW
     - The specification lets a W beat arrive before its AW. The host model
       of the top-level bench always presents AW and W together, so that
       order is never driven.
   * - Far response space not exhausted
     - ``top_far_held`` holds ``far_rsp_ready`` low, and the channel accepted
       all 64 tags, so the point where the channel stops accepting because
       its response space is used up is not reached at the top level.
   * - Engine pair read bound measured at the ports
     - An engine pair read is not visible at the ports, so
       ``top_pair_bound_chain`` measures from the arrival of the commands to
       the CQ line write. It takes the stages outside the serialization
       point from an idle round and allows the 256-cycle CQ gather time, so
       the check is looser than the bound itself.
   * - Unit benches run a subset under Verilator
     - Every top-level test runs under both simulators. Of the unit benches,
       only the tests without a ``sims=sim`` word run under Verilator in
       ``make test``, one to four per bench, to keep the regression short.
       ``make coverage`` runs every test of those benches under Verilator.
       The top-level bench builds whole under Verilator since its tests and
       driver bodies became class methods: 56 s of Verilator's processor
       time and 363 s of processor time with the C++ compile, 884 s on the
       clock under a load average near 90 on 8 cores (``make test
       TEST=top_smoke``). The 64 top-level tests took 3,038 s of processor
       time under Verilator together, 4,028 s on the clock at three at a
       time under a load average of 50 to 100. The first-edge failure of ``a_count_range`` that
       the earlier ``-fno-gate`` build showed came from the reset, not from
       Verilator. The bench's reset started at a random value, and when that
       value was 0 its drop at time zero was no edge, so the reset
       synchronizer of sch_top kept its random state until the first clock
       edge, where the FIFO checker saw the reset released and a random
       count. The FIFO checker now starts after reset is seen at a clock
       edge, as the other checkers do, and the bench starts its reset high.
   * - CI takes about half an hour
     - A clean-clone run of ``.ci/run`` (``make check``) on 8 cores took
       1,561 s (26 minutes, 175 minutes of processor time) and passed. Its
       test stage took 1,057 s, with lint (297 s) and elaboration (35 s)
       beside it. Then ``make coverage`` took 139 s, with ``make formal-ci``
       (491 s) beside it, and ``make mutants-sim`` took 365 s. The run has
       not been timed on 2 cores, where its processor time puts it near
       90 minutes.
   * - Statistics reads under sustained load
     - Register reads of the statistics wait while more than eight statistics
       events are queued. Events are never lost.
   * - The performance bench runs without checkers
     - ``make perf`` builds the block without its bound checkers, to keep the
       full-size runs fast. Its figures are checked only by the bench's own
       checks of every completion and of the statistics registers.
   * - sch_fau move step on a poisoned line not reached
     - ``fau_move_poison`` runs a ``MOVE`` whose source or destination is
       already poisoned in the buffer. ``make coverage`` still finds that no
       test poisons a line between the steps of a move, or between a failed
       clearing write and its rewrite, restore or revert
       (``sch_fau_dp_op.v`` 166 to 313, ``sch_fau_dp_move.v`` 264 to 283),
       because the double-bit inject lands on the next buffer write, which
       a test cannot place inside a step.
   * - sch_fau request IDs never run out
     - The free-list bypass of ``sch_fau_alloc_in.v``, for a request ID
       returned in the cycle that it is read, is taken only when at most two
       of the 256 request IDs are free. At most 160 requests hold an ID at
       once (32 host slots, 64 far tags and 64 open engine requests, because
       the engine response buffer of 128 beats keeps two beats for each), so the bypass cannot be reached and no test can reach it.
       The pool of 256 IDs and the state kept per ID are larger than the
       design needs. Shrinking them to 160 is an area change that has not
       been made.
