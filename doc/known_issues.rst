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
   * - sch_fau proofs of progress and of the scheduler
     - The requirements ask for sch_fau proofs of line ownership, per-line
       order, single answers and progress within a stated bound. The whole
       unit was tried twice (``fau_bmc`` passes to depth 16 and runs in CI,
       ``fau_prove`` gave no result at 2,030 s, ``fau_live`` held through
       step 13 of 52, ``fau_cover`` reached two of eight covers), so those
       three are listed with a leading ``!`` in ``formal/proofs.list``. The
       proof was then split into parts, each against the others' interface
       rules, with each assumption of a cut asserted by the neighbour's
       proof or by a concurrent assertion in simulation (``doc/formal.rst``).
       The allocation stage (``fau_alloc_prove``, depth 1), the far-atomic,
       host and engine front-ends (depths 4, 3 and 3) and the datapath
       (``fau_front_dp_prove``, depth 2) are proved by k-induction, and
       every part's cover task passes. The scheduler's safety is bounded
       only. Its induction (``fau_sched_prove``) did not close in three
       attempts, the last running to the 3,600 s limit in its induction step
       with no counterexample, so it stays listed with ``!``.
       ``fau_sched_bmc`` checks every rule of that induction by BMC to depth
       22, past cycle 13, where the cover task reaches its deepest cover, and
       under the cover task's own assumptions: two request IDs on two ways,
       neighbours that answer after fixed waits, fills without an error and
       a datapath that takes every issue at once. The rules are therefore
       not checked for longer runs, more requests, stalled issues or fill
       errors. In the environment of the induction the same BMC did not
       finish step 10 in 10 minutes. Progress is proved only for the
       front-ends' answer tails (18 cycles for the far channel, 2 plus the
       beats sent first for the host, 8 for the engine). The scheduler's
       bound of 13 cycles is checked by BMC to depth 18 under a load of two requests
       (``fau_sched_live``), and its induction failed twice. The allocation
       stage and the datapath have no formal bound. So the unit's bound is
       not the sum of proved part bounds, and progress rests on the bound
       checkers of simulation (Formal proofs, section Progress of sch_fau).
       ``make formal`` passes with these four tasks listed. The proof flow's ``connect -set`` can
       cut a probe from its driver, so that an assertion reads a free
       value. The allocation and scheduler harnesses tie their probes with
       ``connect -nounset``, and the front-end and datapath harnesses check
       theirs with ``check -assert``. The whole-unit harness was not checked
       for that.

Features not yet built
----------------------

Every feature of the requirements is built and tested at the top level.

Sign-off notes
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Equivalence proofs start from a reset
     - The equivalence job of ``make pnr`` holds ``rst_n`` low for two clock
       ticks and compares the routed netlist with the RTL from then on, with
       registers free to be encoded otherwise (mode ``replace``), the RTL's
       word-level cells read as they are and the control rule as a
       best-effort guard. A pass therefore shows that the netlist acts as
       the RTL after a reset, which is how the block is used, since every
       control register is reset. It shows nothing of states that no reset
       leads to. Without the reset the tool gave no answer for sch_cpl, and
       the other units were not tried without it.
   * - Coverage goal and cover points
     - ``make coverage`` merges the Verilator data of the unit and top-level
       tests. The figures here are from the clean-clone run of CI of the
       current RTL: 157 tests, 98.6% of lines and 98.9% of branches of the
       measured RTL. The reduced-size bench ``tb_fau_small`` and the
       interleaved top-level bench ``tb_top_il`` are not measured. Every
       unit met 90% of lines and of branches, the lowest being sch_mov in
       lines (96.4%) and sch_cmp in branches (93.5%), except the shared FIFO
       of ``rtl/common`` (76.7% of lines). A line of that FIFO counts
       as hit only where every instance hits it, and the landing ready FIFO
       of sch_bfs takes an entry only when a search read lands while an
       expansion waits for the hash unit. The sch_bfs bench fills it
       (``bfs_s1``), but in sch_top that wait cannot happen. sch_fau answers
       its four engine ports through one response register, one beat per
       cycle. A landed search read asks the hash unit for its children three
       cycles after it lands, a mover read two cycles after its answer, and
       the hash unit grants the two in turn and never holds its outputs. A
       cycle model of the landing stage, the hash unit's arbiter and the
       mover's hash request register, explored once over every order of
       engine answers and not kept in the project, reaches 104 states and
       none in which an expansion waits.
       ``top_search_landing`` keeps an inline table at 97% to 98% of its
       slots with searches and paths running together, and that instance in
       ``tb_top`` still takes no push. The restore and the revert's second
       pass in ``sch_fau_dp_op.v`` have no poisoned arm of their own since a
       poisoned pass writes its slot alone. The poison only selects the
       values written inside those arms (lines 190 to 214), which line and
       branch coverage do not count apart, and ``top_move_poison_lost``
       poisons a restore at the top level. In that run every cover property
       was hit, ``c_engine_full_host`` of the allocation checker (a host
       request at allocation while engine requests hold every general entry)
       16 times, and ``c_all_parked`` of the sch_mov checker 3 times.
       ``fau_lct_host`` reaches the first, because its engine pair reads hold
       all 112 general entries while their fills are held. Of the
       bench cover points, ``error.MEM_STRAY`` is reached by ``top_mem_stray`` and
       ``error.MOVE_CLEAR_LOST`` by ``top_move_clear_lost``. A
       miss is listed with its reason in ``dv/coverage/known_misses.tsv``,
       which the report reads, so it does not fail the target, and a listed
       miss that is hit does.
       The corner case of an alternate equal to its primary is not a cover
       point, because sch_hash replaces such an alternate inside its
       pipeline where the bench cannot see it.
   * - Module size
     - No module file holds more than 600 lines of logic, except the unit
       tops ``sch_top`` and ``sch_fau``. Their logic is almost all instance
       connections (903 and 697 lines), which a split would only move, so
       they are not split. The table lists every file of more than 600
       non-blank, non-comment lines, counted from the sources of this
       version. Ports are the module header and the port declarations of the
       body. Other declarations are the wire, reg, parameter, localparam,
       integer and genvar declarations without a value and the include
       lines. Logic is the rest: statements, assignments (a wire declared
       with its value included) and instance connections.

       .. list-table::
          :header-rows: 1

          * - Module
            - Lines
            - Ports
            - Other declarations
            - Logic
          * - ``sch_top``
            - 1,562
            - 257
            - 378
            - 927
          * - ``sch_fau``
            - 1,325
            - 318
            - 249
            - 758
          * - ``sch_ctx``
            - 761
            - 281
            - 99
            - 381
          * - ``sch_bfs``
            - 731
            - 143
            - 115
            - 473
          * - ``sch_ctx_dispatch``
            - 711
            - 229
            - 98
            - 384
          * - ``sch_fau_sched``
            - 689
            - 194
            - 98
            - 397
          * - ``sch_mem``
            - 686
            - 265
            - 88
            - 333
          * - ``sch_fau_dp``
            - 661
            - 191
            - 111
            - 359
          * - ``sch_mov``
            - 658
            - 201
            - 79
            - 378
          * - ``sch_reg``
            - 636
            - 224
            - 78
            - 334
          * - ``sch_fau_dp_commit``
            - 632
            - 184
            - 91
            - 357
          * - ``sch_fau_alloc_in``
            - 632
            - 195
            - 67
            - 370
          * - ``sch_fau_far``
            - 606
            - 118
            - 109
            - 379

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
   * - The allocation stage and the datapath have no proved progress bound
     - The allocation stage is proved by k-induction (``fau_alloc_prove``),
       but its progress task (``fau_alloc_live``) was not run, because a
       depth-1 induction of the claimant's age needs helper assertions that
       are not written, and its bound of 48 cycles is too small for a way
       that queues 8 requests under the scheduler's 12-cycle rule. The
       datapath has no ranking invariant for the waits of its move contexts
       and acknowledgment path. Progress of these parts rests on the bound
       checkers of simulation (``a_claim_progress`` of
       ``sch_fau_alloc_checker``, which allows a claim 20,000 cycles, and the
       unit's ``a_far_bound``, ``a_read_bound``, ``a_write_bound`` and
       ``a_engine_bound``, since the datapath has no bound checker of its
       own) and on ``fau_small_claim_short``, whose two-line request is
       answered in 297 cycles against the bound of 560 at that size (``make
       test TEST=fau_small_claim_short``, event simulator).
   * - Host requests wait behind a two-line claimant short of entries
     - While a two-line request outside the host pool waits for
       conflict-table entries, younger host single-line requests are held
       back with every other younger request (DR-44). The interface states
       it, but no proof bounds that wait. Host latency with a full table is
       measured only by ``fau_lct_full`` (286 cycles against 496),
       ``fau_lct_host`` (284 against 496, and 277 against 312 at the reduced
       size) and ``top_path_lct_full``, the unit figures from runs of this
       version under the event simulator. The entries a claimant needs are
       counted at its last try, so if one of its lines loses its entry
       between tries, the count is one low until the next try.
   * - The claim wait is proved only at the far front-end
     - The sch_fau proof makes no maintenance request, so the claim epoch
       never changes there. The far front-end proof (``fau_front_far_prove``)
       drives the epoch itself, inverting it only when no far request of the
       old epoch is open, as the maintenance sequencer does, and proves that
       the front-end's flag of an open far request of the old epoch is
       exact. The host front-end proof ties the epoch to zero, so the host
       flag is not proved, and neither is the sequencer's wait on the two
       flags. In simulation, ``sch_fau_claim_checker`` asserts that a claim's
       sweep starts only after every earlier host transaction and far
       request is answered, and within three cycles of the last answer
       (``a_claim_prior_answered``, ``a_claim_prior_far_answered``,
       ``a_claim_bound``), in every test of the sch_fau benches and of
       ``tb_top``. The interface's bound from that answer to the claim's
       answer is checked by the tests that hold the earlier requests:
       ``fau_claim_stream`` and ``top_claim_stream`` (steady host traffic),
       ``fau_claim_far`` and ``top_far_claim`` (far requests held behind
       their fills and in the far request queue with their responses held),
       and ``top_claim_held_responses`` (R, B and far responses held for
       4,000 cycles). ``top_claim_later_held`` holds the responses of loads
       accepted after the claim, which must not delay it. The lost flag of a
       drain's answer, and the rule that no ``SCH_ERR_LINE_LOST`` record of
       the region leaves the scheduler after that answer, are assertions of
       the same checker (``a_claim_lost_answered``,
       ``a_claim_lost_before_answer``), checked in simulation only.
       ``fau_claim_lost`` drives them with every source of the error-log
       merge busy. The lost flag in the answer of a table flush or
       invalidate is not exact, and nothing reads it.
   * - sch_fau tests at the reduced size
     - ``tb_fau_small`` runs ``smoke``, ``mixed``, ``errors``,
       ``move_errors``, ``ecc``, ``maint``, ``rid_all``, ``reset``,
       ``move_step_poison`` and ``lct_host``, and ``claim_short``, which runs
       only there. The other tests of the bench assume the default geometry
       (eight ways per set, 128 table entries, 64 far tags) and are not run
       there. The test bounds at that size carry the 64 pipeline cycles that
       the interface adds for a unit with fewer buffer lines. With them the
       partial store of ``lct_host`` takes 277 cycles against 312, and the
       ``READ2`` of ``claim_short`` 297 against 560. At 8 lines almost every
       request of ``reset`` takes a fill, because its traffic cycles over 24
       lines, and the unit serves about one request per 60 cycles. The
       traffic streams of that test issue at a fixed rate, so at the reduced
       size they issue 12 times less often, which leaves 114 requests to
       drain within the test's drain limit of 20,000 cycles (seed 1, ``make
       test TEST=fau_small_reset``). At the full rate the backlog was over
       1,000 requests, which the full-size unit drains within that
       limit and the reduced one does not, so the limit was the test's and
       not a hang of the unit.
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
   * - A string local shared by concurrent calls
     - Under Verilator 5.052 a ``string`` variable declared in an automatic
       task is shared by every call of the task that runs at once, while an
       ``int`` variable beside it is not. A call that sets the string
       and then waits reads the value that the last call wrote. In
       ``fau_lct_host`` it made every host request print the kind of the last
       one sent, and the test now names the kind after its wait. A module
       that forks two calls of such a task, each setting the string, waiting
       a different number of cycles and printing it, prints the second
       call's string twice, and the event simulator prints both. The benches
       were not searched for other strings set before a wait.
   * - Lookup window has little margin
     - ``top_perf_lookup`` completes lookups of present keys from 16 queues on
       a 2,048-bucket inline table at 90% load, memory latency 120 cycles, in
       10,096 cycles for 3,840 lookups (0.380 per cycle, 152.1 M/s at 400 MHz)
       under both simulators, 1.4% above its floor of 0.375 (``make test
       TEST=top_perf_lookup``). The event simulator gave the same 10,096
       cycles after the registered count change of the conflict table and
       the claim's far wait, and Verilator was not run again. Its keys come
       from a generator of the bench, so both simulators time the same
       keys. Before the claim rule of DR-44
       it took 10,052 cycles under both, and ``+PICK_SEED=2`` and ``3`` gave
       10,108 and 10,080. The 128 operation contexts of sch_ctx
       are all in use most of the time, the general conflict-table entries
       are nearly all held by pair reads between their commit and issue, and
       the engine response room of sch_fau is full in 60% of the window's
       cycles. A change that adds a few cycles to a fill's round trip can
       still fail the test without a fault in the design.
   * - Constant registers without reset
     - Synthesized whole (``make synth``),
       the design has 1,461 register bits that synthesis reports as
       constant (FLOW-050, 1,390 and 1,537 in earlier runs). The register record beside the netlist marks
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
   * - fakeregfile_128x64 is not used
     - The power straps of the platform's fakeregfile_128x64 abstract start
       24 nm from its signal pins on M4, inside the gap that its M4
       obstruction leaves for reaching them, and the router left hundreds of
       violations at those pins in sch_cmp and sch_bfs. The RAM wrapper
       therefore never picks that macro, and builds each 128-word array of
       64 bits from two fakeregfile_64x64 by depth, which route as shipped.
       sch_cmp has 54 macros and sch_bfs 136, and both route with no
       violation (``make pnr``). ``ram_map_flops`` and ``ram_map_macros``
       check that the flop and macro builds of the wrapper read alike.
   * - Same-word read and write of a flop array
     - The flop model of ``sch_ram_1r1w`` returns the old word when a word is
       read as it is written, for an array of up to 4,096 bits. Such an array
       stays in flops in the layout and reads the old word there too.
       Simulation therefore no longer marks that read with X for those arrays,
       and only sch_cpl checks that it never happens (``a_stage_no_collision``,
       on its staging banks). That check has not been seen to fire.
       ``top_coalesce``, ``top_cq_writes``, ``top_wrap``, ``top_cq_full``,
       ``top_backpressure``, ``top_latency``, ``top_perf_lookup`` and
       ``top_ops`` never read and write one staging bank in the same cycle,
       even with the intake's hold on slots still to be read taken out (event
       simulator). Arrays that the layout maps to macros still read X in
       simulation. The X had stopped the equivalence proof of sch_cpl, which
       ended without an answer (exit 2) in three attempts, because the proof
       had to show that the X of its staging banks never reached an output. The
       equivalence tool suggested reading each X of the RTL as a don't-care,
       which may stand for whatever value makes the two designs agree
       (``tools/README.rst``). The proof passed that way on the RTL before the
       change (``make synth``, then the job of ``make pnr`` with that reading),
       but it then says nothing of what the netlist does where the RTL gives X,
       and does not show that such an X stays away from the outputs. ``make
       pnr`` therefore keeps the strict reading, under which sch_cpl now passes
       (``make pnr PNR_UNITS=sch_cpl``).
   * - ``top_queue_share`` counts from the fence on
     - The test counts only the commands at or past the fence, which cannot
       start while the record read is held. Earlier commands leave the fetch
       buffer at times the bench cannot see, so until the six free lookups
       before the fence have completed, the count is a lower bound of the
       queue's share. The largest count seen is 32.
   * - Parked mover slot
     - A path whose step line was lost (``SCH_ERR_MOVE_CLEAR_LOST``, four
       failed writes of one line) keeps its mover slot and log line until a
       repair of its table, which runs when you disable and enable that
       table again. While 1 to 15 slots are parked, the mover runs with that
       many slots fewer and path inserts wait for a free one as usual. While
       all 16 are parked, no path is carried out: an insert whose search ends
       in a path completes with ``MEM_ERROR`` and writes nothing, and one whose
       search finds no path goes to the stash. Those commands complete, so
       the table's in-flight count falls to zero and the disable and enable
       can run. ``MOVE_LOG_BASE`` can be written once every
       table is idle although a parked slot's line is still valid at the old
       base. A key deleted after such a step can come back at the repair if
       the lost line still holds its copy, which the specification states.
       ``top_move_clear_lost`` loses a step's destination line and checks
       that path inserts then hold at most 15 log lines at once, never the
       parked one, and all 16 after the repair. In that run the block wrote
       the lost line once more after the step had answered, so card memory
       held one copy of the victim and the repair only cleared ``VALID``.
       ``top_move_clear_lost_kept`` makes that write fail too, and the
       repair then clears the second copy from card memory.
       ``top_move_poison_lost`` parks a path through the failed slot writes
       of a poisoned destination line and checks that its log line stays
       valid until the repair. ``top_mover_parked`` parks all 16 lines and
       checks that a further path insert completes with ``MEM_ERROR`` and no
       log write, that a pointer table's insert with no path goes to the
       stash, and that a disable and enable frees every line.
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
       unit tests ``fau_lct_full`` and ``fau_lct_host``, whose 56 engine
       pair reads hold all 112 general entries.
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
       smaller window of ``top_perf_lookup`` 3,840 lookups gave 984 CQ line
       writes, 0.256 per completion, of which 48 were partial lines (``make
       test TEST=top_perf_lookup``, event simulator).
   * - Response path freedom is argued, not tested
     - sch_ctx queues a request of every context for sch_fau and sch_bfs, so
       a response never waits for those units to take a request. The
       earlier eight-entry FIFOs could hold both sch_ctx and sch_fau when
       the requests of responses filled them under insert load, which hung
       the insert fill of the performance bench near 60% load before the
       change. No directed test reaches that case, so the fix rests on the
       reasoning, on the checker of one request per context and on the
       fills of ``make perf`` that now finish. In ``make test``,
       ``top_perf_insert`` times windows of inserts that start at loads of 0%
       to 80%, with every checker bound, on a far smaller table.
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
       forbidden by the specification but not checked by the block.
   * - Engine pair read bound measured at the ports
     - An engine pair read is not visible at the ports, so
       ``top_pair_bound_chain`` measures from the arrival of the commands to
       the CQ line write. It takes the stages outside the serialization
       point from an idle round and allows the 256-cycle CQ gather time, so
       the check is looser than the bound itself.
   * - Unit benches run a subset under Verilator
     - Every top-level test runs under both simulators. Of the unit benches,
       only the tests without a ``sims=sim`` word run under Verilator in
       ``make test``, to keep the regression short. These are 2 of the 6
       sch_mem tests, 1 of 2 of sch_hash, 1 of 3 of sch_bfs, 22 of 37 of
       ``tb_fau`` and all 11 of ``tb_fau_small``. ``make coverage`` runs every
       test of those benches under Verilator, except those of
       ``tb_fau_small``.
       The top-level bench builds whole under Verilator since its tests and
       driver bodies became class methods: 56 s of Verilator's processor
       time and 363 s of processor time with the C++ compile, 884 s on the
       clock under a load average near 90 on 8 cores (``make test
       TEST=top_smoke``). The 64 top-level tests of that time took 3,038 s
       of processor time under Verilator together, 4,028 s on the clock at
       three at a time under a load average of 50 to 100. There are 104 now,
       and their total under Verilator has not been measured again. The first-edge failure of ``a_count_range`` that
       the earlier ``-fno-gate`` build showed came from the reset, not from
       Verilator. The bench's reset started at a random value, and when that
       value was 0 its drop at time zero was no edge, so the reset
       synchronizer of sch_top kept its random state until the first clock
       edge, where the FIFO checker saw the reset released and a random
       count. The FIFO checker now starts after reset is seen at a clock
       edge, as the other checkers do, and the bench starts its reset high.
   * - CI time is not measured on an idle machine
     - The clean-clone run of ``.ci/run`` of the current RTL passed in
       4,153 s on eight cores, beside ``make pnr`` (three threads) and the
       2^20 performance bench (one core), at a load of 8 to 28: lint 274 s
       and elaboration 28 s beside the tests, ``make formal-ci`` 1,700 s (20
       tasks, three at a time, beside the tests), ``make test`` 3,397 s (317
       runs of the 171 tests of ``dv/tests.list``), then ``make coverage``
       164 s and ``make mutants`` 755 s beside it. That load says nothing of
       the half-hour aim, and no run was timed on an idle machine. The tests
       start the longest runnable run whenever a slot frees, and the mutants
       run beside coverage.
   * - Bounds stated without a checker
     - The specification bounds the interrupt assertion (48 cycles), the
       answer of a statistics register access (420 cycles) and a host
       single-line request accepted while up to 12 two-line requests wait
       for conflict-table entries (2L + 256 + 12 (4L + 512) cycles). These
       bounds are derived from the pipeline depths, queue sizes and
       arbitration of the RTL. No checker asserts them, and no test reaches
       the wait behind 12 two-line requests.
   * - Statistics reads under sustained load
     - Register reads of the statistics wait while eight or more statistics
       events are queued. Events are never lost.
   * - The performance bench runs without checkers
     - ``make perf`` builds the block without its bound checkers, to keep the
       full-size runs fast. Its figures are checked only by the bench's own
       checks of every completion and of the statistics registers. In
       ``make test``, ``top_perf_lookup`` and ``top_perf_insert`` run lookups
       and inserts on a 2,048-bucket table with every checker bound.
   * - Poison met inside a sch_fau move step
     - The specification fixes the status, applied flag and card memory of a
       step that meets a poisoned line ("Uncorrectable errors in a move
       step"), and ``fau_move_step_poison`` and
       ``fau_move_step_poison_copies`` expect them exactly in the sch_fau
       bench. ``fau_poison_wrback`` fails the slot write of a poisoned line
       and its three rewrites, and ``top_move_poison_lost`` does so at the
       top level. Failing slot writes of the clear and of the revert on a
       poisoned line are not tested.
