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
   * - Layout of sch_fau
     - sch_fau is laid out only at the reduced size of its unit bench
       (``LINES=8 SET_WAYS=4 LCT_ENTRIES=4 HOST_RESERVE=2 FAR_TAGS=8
       HOST_SLOTS=4 RIDS=16 ENG_RSP_BEATS=16 MOVE_SLOTS=2``, README). There
       it has 260,433 cells and 48 macros after layout, is routed with no
       violation, and meets setup with 166 ps at WC and 1,065 ps at BC. It
       misses hold at BC by up to 11.7 ps at 20 endpoints, most of them the
       fill data registers behind the read data port of sch_mem
       (``sch_mem_fau_rdrsp_data`` to ``u_sched.u_fill.fo_data``), and has
       1.6 ps at WC. That was the first attempt. The next one needs its hold
       repair to aim above zero, as for sch_mem. The equivalence proof of
       its routed netlist ended without an answer (exit 2) after 1,455 s,
       with the suggestions given for sch_cpl. The layout was made from the
       RTL of the first merge of the parameter change, before the scheduler
       loaded its head fields from the matching head set. At full
       size (448,542 cells and 282 macros, before the request ID pool went
       from 256 to 160 entries) its layout had not placed the macros after
       13 minutes and was stopped, and synthesis meets 2.5 ns with 1 ps to
       spare by its estimate, which is the best full-size figure.
   * - Equivalence of sch_cpl
     - sch_cpl is routed with no violation and meets setup and hold at both
       corners (``make pnr PNR_UNITS=sch_cpl``, figures in the README). Its
       equivalence proof ends without an answer (exit 2) in three attempts:
       after 16 minutes with no reset named, after 1,280 s with ``rst_n`` low
       for two ticks as the reset, and after 1,303 s on one thread with
       ``unset_registers: chosen_after_reset`` added by hand. Each time the
       tool found no relation between the registers of the RTL and the
       netlist. It now suggests ``golden_x: dont_care``, which claims less,
       and its findings name one X constant in the RTL of sch_cpl. That has
       not been tried. sch_reg, sch_qm, sch_cmp, sch_mov, sch_ctx and sch_mem
       prove with the same job.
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
       (``u_land.u_land``). The macros of ``u_index.u_rows`` are
       fakeregfile_128x64 register files, whose abstract the layout now
       reads in a changed copy. That copy took the violations of sch_cmp at
       the same pins from 362 to none (Weaknesses). A third attempt with that copy and the 5 um halo has
       not been run for lack of time.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layout of every unit
     - ``make pnr`` lays out, checks and proves each unit. sch_reg, sch_qm,
       sch_cmp, sch_mov, sch_ctx and sch_mem pass, and sch_cpl passes all but
       its proof. On this machine, under a load of 20 to 30 on eight cores
       with two threads, sch_reg (73,874 cells) took 6 minutes to lay out
       and prove, and sch_ctx (171,103 cells and 112 macros) 11 minutes. The
       inputs of sch_cpl and sch_ctx missed hold by up to 159 and 520 ps
       while the port delays counted from the ideal clock, and both meet hold
       now that the delays count from a register of the unit. sch_cmp needed
       three attempts, the last with the changed register-file abstract
       (Weaknesses). sch_mem met hold at BC only after its repair aimed at
       10 ps (-0.8 ps before). The other units were laid out with no hold
       margin, and their hold slack at BC is 1 to 6 ps. sch_hash was not laid
       out again after the port delays changed.
   * - ``make formal``
     - Of the sch_fau tasks only ``fau_bmc`` finishes within CI's limit, so
       CI runs it beside the sch_qm and sch_mov tasks (``make formal-ci``).
       It checks every rule but progress to depth 16 (448 s), which is
       shorter than the life of most requests, so most answers lie beyond
       it. ``fau_prove`` gave the same rules to ``abc pdr``, which proved
       one assertion and reached frame 17 on the others without a result
       when it was stopped after 1,620 s of solving. The progress bound (44
       cycles at the proof size) needs ``fau_live`` to reach depth 52, but
       it held through step 13 only before it was stopped at 1,170 s, so
       only the simulation checker tests progress. ``fau_cover`` reached two
       of its eight covers (a request queued behind another at cycle 15 and
       a host write answered at cycle 27) before its limit of 1,500 s,
       even with every ready high and at most two requests open. An answer
       therefore takes about 25 cycles from reset, and the bounded check
       proves "Answered once" for few normal answers. No whole ``make
       formal`` has run since these tasks changed.
   * - Coverage goal and cover points
     - ``make coverage`` merges the Verilator data of the unit and top-level
       tests. Every unit meets 90% of lines and of branches, the lowest
       being sch_mov (94.3% of lines, 92.4% of branches), except the shared
       FIFO of ``rtl/common`` (66.7% of lines). A line of that FIFO counts
       as hit only where every instance hits it, and the landing ready FIFO
       of sch_bfs takes entries only while an expansion waits for the hash
       unit. The sch_bfs bench fills it (``bfs_s1``), but in the top-level
       tests the hash unit never holds sch_bfs back, so that instance in
       ``tb_top`` takes no push. Every cover property is hit. Of the bench
       cover points, two are missed: ``error.MEM_STRAY``, because the card
       memory model never answers an ID that has nothing in flight, and
       ``error.MOVE_CLEAR_LOST``, because no top-level test makes a step's
       last write and its three rewrites fail (``fau_move_errors`` checks
       that case in the unit bench). Each miss is listed with its reason in
       ``dv/coverage/known_misses.tsv``, which the report reads, so these
       misses do not fail the target, and a listed miss that is hit does.
       The corner case of an alternate equal to its primary is not a cover
       point, because sch_hash replaces such an alternate inside its
       pipeline where the bench cannot see it.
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
here, and does not fail the regression. No test is listed as failing.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - sch_fau tests at the reduced size
     - ``tb_fau_small`` runs ``smoke``, ``mixed``, ``errors``,
       ``move_errors``, ``ecc``, ``maint`` and ``rid_all``. The other tests
       of the bench assume the default geometry (eight ways per set, 128
       table entries, 64 far tags) and are not run there. ``reset`` was
       tried (seed 1, the event simulator) and fails its drain: after its
       second traffic phase on 24 lines, 1,064 requests were still
       unanswered at the drain limit of 20,000 cycles, and 840 another
       40,000 cycles later. The 8-line unit kept answering, at about one
       request per 180 cycles on those lines, so this is a limit of the test
       at that size, not a hang.
   * - A handle made by ``?:`` and passed to a waiting task
     - Under Verilator a class handle that a ``?:`` expression yields, passed
       straight to a task that waits, is released twice. Verilator passes it
       as a temporary into a C++ coroutine, and the model built here with
       GCC 12 destroys that temporary twice, so the object's reference count
       drops by two and the object is freed while other handles still point
       to it. It made ``top_path_host_free`` and ``top_path_host_victim`` end
       with a segmentation fault under Verilator, while the event simulator
       ran both correctly. The bench now passes a handle variable instead. The smallest case found
       ends in ``double free detected`` before its first line of output,
       and runs cleanly when the handle is first assigned to a variable:

       .. code-block:: systemverilog

          module t;
            class item;
              int value;
            endclass

            class runner;
              item kept[$];

              task automatic look(item it, bit expected);
                @(posedge clk);
                if (expected && it == null) $display("null handle");
              endtask

              task automatic go();
                item it;
                it = new();
                it.value = 5;
                kept.push_back(it);
                it = null;
                for (int round = 0; round < 4; round++) begin
                  item local_item;
                  local_item = kept[0];
                  look(round >= 0 ? local_item : null, 1);
                  local_item = null;
                  $display("round %0d: kept value %0d", round, kept[0].value);
                end
                $finish;
              endtask
            endclass

            logic clk = 0;
            always #5 clk = !clk;
            runner r = new();
            initial r.go();
          endmodule

       Built with ``verilator --binary --timing`` (5.052) and run, it aborts.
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
   * - Whole-design timing margin
     - Synthesized whole (``make synth SYNTH_UNITS=sch_top:rtl/top/sch_top.f``,
       1,030,772 cells), the design meets 2.5 ns with 267 ps to spare by the
       synthesis estimate, but the timing report of the netlist itself misses
       at 8 endpoints of sch_fau: the ownership bits of the host write slots
       (``u_host.u_req.sch_fau_aw_owned``) by up to 130 ps and of the far
       request slots (``u_far.sch_fau_req_owned``) by up to 53 ps, both on
       paths from their free-slot pointers (``sch_fau_aw_fresh_ptr``,
       ``sch_fau_req_fresh_ptr``). Neither module changed in the last merge
       of the sch_fau parameters. The run before that merge, with the same
       RTL there, met at every endpoint with 30 ps to spare (the way state
       of the scheduler, ``u_sched.u_way.gen_way[21].ready_q``) and 302 ps by
       the estimate, whose latest path was the same ownership update of the
       read slots. These paths are therefore close to the period, and the
       result of synthesis moves them by more than 100 ps. Synthesis aims at
       nine tenths of the period and builds the buffer trees of nets that
       reach eight or more register or macro data pins. Every macro input
       pin has at least 296 ps (read address of the far-atomic line store).
       The completion-queue counts of sch_qm (``u_sched.sch_qm_cq_used``)
       missed by 7 to 43 ps before, behind a 16-bit add of the fetch size.
       A fetch's size now waits a cycle in a 3-bit register of its queue
       before it joins the fetch pointer and the CQ count, and the worst
       endpoint of sch_qm has 331 ps. The conflict-table counts of sch_fau
       (``u_alloc.u_lct``), which missed by 2 to 4 ps before the sizes of
       sch_fau became parameters, are not among its worst endpoints. The
       worst endpoint of each unit in the last run is below (ps).

       .. list-table::
          :header-rows: 1

          * - Unit
            - Worst slack
            - Endpoint
          * - sch_fau
            - -130
            - ``u_host.u_req.sch_fau_aw_owned``
          * - sch_mem
            - 201
            - ``u_wr1.sch_mem_list_head``
          * - sch_cpl
            - 287
            - ``u_irq.sch_cpl_pending``
          * - sch_bfs
            - 290
            - ``sch_bfs_open``
          * - sch_reg
            - 304
            - ``u_errlog.entries``
          * - sch_qm
            - 331
            - ``u_sched.sch_qm_desc_mem``
          * - sch_ctx
            - 457
            - ``u_dispatch.ctx_in_stash``
          * - sch_hash
            - 519
            - ``u_key.sub_s1``
          * - sch_mov
            - 535
            - ``g_slot.u_slot.status``
          * - sch_cmp
            - 919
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
       sch_bfs. The code that loads and reads each of the 2,883 bits has
       been read, and every one is loaded before it is read. The last 694
       bits and the reads that qualify them are below.

       .. list-table::
          :header-rows: 1

          * - Group
            - Bits
            - Qualified by
          * - FIFO heads of sch_cmp (``u_results``, ``u_list``)
            - 32
            - A result is loaded into the response registers only while its
              head is valid, and the fetch list head is used only by a fetch
              issue, which needs a valid head.
          * - FIFO heads of sch_cpl (``u_in_fifo``, ``u_job_fifo``)
            - 4
            - An entry is taken and a job is issued only while the head is
              valid.
          * - FIFO heads of sch_ctx (key hash, early completion, hash owner,
              request queues)
            - 36
            - Each head is used only while it is valid. The hash owner head
              is used when a hash response arrives, which always follows the
              request that pushed the owner.
          * - Dispatch fields of sch_ctx (``cpl_data_s2``,
              ``early_status_s1``, ``fau_data_s2``)
            - 72
            - ``cpl_s2`` and ``fau_s2`` push the fields into their queues.
              ``early_status_s1`` is used only for an early completion event,
              which is taken while the early FIFO's head is valid.
          * - Fill-pair FIFO (``u_pairs``) and engine request queues
              (``sch_fau_q_mem``) of sch_fau
            - 550
            - The valid head of the pair FIFO gates both fill picks and the
              pop. A request issues only from a valid queue, and the grant
              names a valid queue whenever there is one.

       The bit counts come from the whole-design register record taken
       before the sizes of sch_fau became parameters.
   * - Register-file abstract changed for layout
     - The power straps of the platform's fakeregfile_128x64 abstract start
       24 nm from its signal pins on M4, inside the gap that its M4
       obstruction leaves for reaching them. The router left 703 violations
       at those pins in sch_cmp with a 2 um macro halo, and 362 with 5 um.
       ``syn/config.mk`` therefore writes a copy of the abstract whose straps
       start at the edge of the obstruction, 100 nm from the pins, as those
       of the other register files do, and the layout reads that copy. sch_cmp
       then routes with no violation. The copy moves only power shapes of a
       macro that has no layout of its own, but a real register file would
       need its own abstract checked the same way.
   * - ``top_queue_share`` counts from the fence on
     - The test counts only the commands at or past the fence, which cannot
       start while the record read is held. Earlier commands leave the fetch
       buffer at times the bench cannot see, so until the six free lookups
       before the fence have completed, the count is a lower bound of the
       queue's share. The largest count seen is 32.
   * - An enable that starts a region's use waits for the host slave to empty
     - A write of 1 to ``Q_CTRL.ENABLE``, and the table enable that puts the
       move log in use, are answered only after a cycle in which the host
       slave holds no transaction. Host traffic that never leaves the slave
       empty, on any lines, delays the answer without bound, and the register
       slave serves nothing else meanwhile. Waiting only for the
       transactions accepted before the write would need the queue counts of
       the host front-end and was not built. The tests hold one host
       transaction for 1,500 cycles (``top_claim_queue``), not a steady
       stream.
   * - Parked mover slot
     - A path whose step line was lost (``SCH_ERR_MOVE_CLEAR_LOST``, four
       failed writes of one line) keeps its mover slot and log line until a
       repair of its table. Until you disable and enable that table again,
       the mover runs with one slot fewer, and with 16 such paths inserts
       that need a path wait. ``MOVE_LOG_BASE`` can be written once every
       table is idle although a parked slot's line is still valid at the old
       base. A key deleted after such a step can come back at the repair if
       the lost line still holds its copy, which the specification states.
       No top-level test reaches four failed writes of one step line. The
       sch_fau unit test ``fau_move_errors`` checks the answer.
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
       full-size lookup run writes 0.257 CQ lines per completion (``make
       perf PERF_RUNS=lookup``), close to the 0.25 of full lines. In the
       smaller window of ``top_perf_lookup`` 3,840 lookups gave 1,243 CQ
       line writes, 0.32 per completion.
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
       1,637 s (27 minutes, 128 minutes of processor time). Its test stage
       took 818 s, with lint (196 s) and elaboration (20 s) beside it. Then
       ``make coverage`` took 43 s, with ``make formal-ci`` (819 s, of which
       ``qm_fence`` alone took 819 s) beside it, and ``make mutants`` took
       278 s. In that run the coverage report failed on two misses that were
       not yet listed (the shared FIFO of ``rtl/common`` and
       ``error.MOVE_CLEAR_LOST``). Both were then listed with their reasons,
       and ``make coverage`` run again on the same clone passed in 41 s.
       The run has not been timed on 2 cores.
   * - ``top_search_read_error`` accepts either insert outcome
     - The test fails the read of a bucket at distance 1 of the only path the
       setup builds, and accepts ``INSERTED`` or ``INSERTED_STASH`` for the
       insert. The specification says that the failed bucket is left out of
       the search, so the reference model's own search could predict which,
       but the test does not run that search with the bucket left out. Both
       runs went to the stash. The error records and the table image are
       checked exactly in either case.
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
