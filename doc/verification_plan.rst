Verification plan
=================

Schooner-CHE is verified against its interface specification. One
transaction-level reference model, written from the specification without
reference to the RTL, predicts every response and every key's place in card
memory. Directed and random tests drive the block through behavioral models of
its peers and compare what comes out with the model. Assertions in checker
modules bound to each unit watch handshakes, queues and invariants in every
run, formal proofs cover ordering and progress at small sizes, and two Murphi
models check the protocol and the serialization pipeline before their RTL.

Environment
-----------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Component
     - Role
   * - Card memory model
     - One behavioral AXI4 slave per memory port, with latency from 60 to 400
       cycles, read reordering, SLVERR and poison injected by address or at
       random, writes of a chosen line refused a given number of times after
       a given number of good ones, holds of the responses to chosen lines
       until the test releases them, R beats and B responses whose ID has
       nothing in flight, and a backdoor for preloading and dumping lines.
   * - Host model
     - Drives host AXI loads and stores and far-atomic requests with random
       back-pressure on every response channel, as the coherence controller
       would. A store can present its W beat before its AW.
   * - Register driver
     - AXI4-Lite reads and writes, with the expected response of each access.
   * - Elastic expectations
     - Expected transfers per channel, grouped as concurrent or sequenced,
       each group with a timeout. No expectation names a cycle, so a test
       passes at any memory latency.
   * - Line model
     - Card lines as the host and the engine see them, with the semantics of
       host loads and stores, far atomics, engine requests, applied flags and
       error outcomes.
   * - Set model
     - One key set per table, with the outcome of every command, the stash
       and the statistics. Where the specification leaves an outcome free,
       the model accepts each allowed outcome.
   * - Memory dump check
     - A Python script run after each top-level test. It dumps card memory
       and checks that every key of the model sits exactly once, with its
       tag, in one of its two buckets or in the stash, and that no other key
       is present. After a reset in mid-traffic, the only exception allowed
       is an identical second copy in the key's own pair.
   * - Hash vectors
     - ``dv/tests/cases/hash_vectors.txt``, written by
       ``gen_hash_vectors.py`` with Python's ``zlib.crc32`` and an AES S-box
       built in code. Every expected bucket and tag comes from these rules,
       never from the design.

Running the tests
-----------------

``make test`` runs every test of ``dv/tests.list`` under the event simulator,
and the tests without a ``sims=`` limit under Verilator too, on fixed seeds,
with assertions on. Each test prints its progress and ends with a line
``N passed, N failed``, and it fails when the simulator exits with an error,
when a check or assertion fails, or when no check passed. ``make coverage``
measures line and branch coverage of every unit and the cover points below
under Verilator, over the unit benches and the top-level bench. ``make model`` runs the
Murphi models, ``make mutants`` the mutation run and ``make perf`` the
full-size performance runs. The README lists the measured results with the
target that measured each.

Unit tests
----------

Only the hardest units have a testbench of their own. Every other unit is
tested at the top level.

sch_fau
~~~~~~~

The testbench ``dv/fau/tb_fau.sv`` places the real sch_fau and sch_mem, wired
as in the top level, on the card memory model. You select a test with
``+test=NAME`` and a seed with ``+seed=N``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Test
     - Checks
   * - ``smoke``
     - One host store and load, one far ``CAS64`` and one engine ``RD2``
       through the unit.
   * - ``mixed``
     - Host loads and stores, far atomics and engine requests on shared and
       private lines, with random back-pressure and memory latency from 60 to
       400 with reordering. Exact results where one source owns a line, and
       rules that hold for every serialization where sources share one (FAA
       results distinct and summing to the final value, one winner among
       equal CASes, ``READ2`` seeing both lines at one point).
   * - ``hotline``
     - A stream of ``CAS64`` on one resident line completes at one per four
       cycles or better over a window, printed and asserted, with host and
       engine requests on the line served in arrival order.
   * - ``set_pairs``
     - Pair reads whose lines all map to one buffer set, until its ways run
       out. Everything completes.
   * - ``read2_starve``
     - A ``READ2`` under saturating single-line engine traffic completes
       within the specification's bound for a two-line request.
   * - ``claim_order``
     - Eight loads with held fills pin every way of a set, then a load, an
       engine ``RD2`` and a younger load of new lines of that set wait, and
       the held fills are released one every 400 cycles, on three sets.
       Results are exact, and the ``RD2`` must be answered after the older
       load and before the younger one.
   * - ``lct_full``
     - Engine pair reservations fill the conflict table while host atomics
       wait. Host single-line requests still complete.
   * - ``lct_host``
     - Engine pair reads of new lines take every conflict-table entry
       outside the host reserve, and the memory model holds their fills.
       One host load, store, ``CAS64`` or ``FAA64`` of a new line is then
       sent per reserved entry, all at once, at a fixed memory latency of
       120. Every one must be answered while the engine fills are still
       held, with exact results and within the specification's bound for a
       host single-line request while the engine holds every entry open to
       it, 2L + ``LINES`` cycles (plus 64 at the reduced size). An engine
       ``RD1`` of one more line must not be answered before the fills are
       released, because it cannot take a reserved entry, and every engine
       read is exact after the release. It runs at both sizes
       (``fau_lct_host``, ``fau_small_lct_host``).
   * - ``set_pinned``
     - Eight lines of one set, each hit by a host ``CAS64`` every 60 cycles,
       while an engine read needs a ninth line of the set. It completes
       within the specification's bound for a drained line.
   * - ``errors``
     - SLVERR and poison on fills and on writes, with the status and applied
       flag of each case, a full-line store among requests waiting on a
       failed fill, and the error log records.
   * - ``err_burst``
     - Eight failed fills, four reused far tags and 48 refused host loads in
       one window at a memory latency of 60. The error log must hold the
       exact count of records of each code, and the merge checker asserts
       that no record is lost.
   * - ``move_errors``
     - SLVERR on the copying write and on the clearing write of a move step,
       with a rewrite that succeeds, all rewrites failing (revert), the
       revert's destination write failing once (one rewrite, no
       ``SCH_ERR_MOVE_CLEAR_LOST``, one copy in card memory), and that write
       with its three rewrites failing (``SCH_ERR_MOVE_CLEAR_LOST``, bit 0 of
       the answer set, two copies in card memory). A restoring write that
       fails once is written again before the answer, which leaves the key
       in its source slot only.
   * - ``revert_ecc``
     - A bit of the source line flipped in the buffer by the last clearing
       pass, then the revert's source write made and answered SLVERR. The
       step answers ``MEM_ERROR`` applied, the key is in its destination slot
       only, and ``ECC_CORR_COUNT`` rises by exactly 1.
   * - ``lost_queue``
     - A line whose write and write-back fail while requests wait on it.
       Each request accepted before the ``SCH_ERR_LINE_LOST`` record sees the
       buffer or card memory, the line ends as the last of them left it, and
       a load after the record returns card memory. The scheduler checker
       asserts that the lost line is not read before it is filled again.
   * - ``move_cas``
     - A host CAS landing between two move steps on the source or
       destination line makes the next step's check fail with nothing
       written.
   * - ``ecc``
     - A single-bit injection is corrected and counted, a double-bit
       injection gives ``POISONED``, and a full-line store clears it. A
       full-line store to a line poisoned in card memory is applied and later
       loads return its data, and a partial store to it gets ``BRESP``
       SLVERR.
   * - ``maint``
     - Flush and invalidate of a region with writes outstanding and requests
       waiting.
   * - ``reset``
     - Reset in mid-traffic, no transfer accepted during reset, an access in
       the first cycle after reset, and a start from random initial state.
   * - ``clean_log``
     - One request of every kind (host store and load, each far operation,
       engine ``RD1``, ``RD2`` and ``CAS``) after the first reset, then
       traffic with a reset in mid-traffic, and the same requests again.
       Results are exact, and neither reset may leave an error-log record or
       an ECC count.
   * - ``far_hold``
     - ``far_rsp_ready`` held low while 64 ``FAA64`` are sent to one line,
       with host and engine requests on that line. The host and engine
       requests must complete and see a state that the ``FAA64`` chain went
       through, and the ``FAA64`` results are exact after the release.
   * - ``shape_long``
     - Host reads and writes of bad shapes with ``AxLEN`` from 2 to 15 get
       ``AxLEN`` + 1 SLVERR read beats with ``RLAST`` on the last, or one
       SLVERR write response, one error-log record each, and change nothing.
   * - ``shape_burst``
     - Right after reset a read of ``ARLEN`` 255 of 4-byte beats and eight
       loads of other lines, IDs 2 and 3 in turn, are accepted back to back
       with ``RREADY`` high. Then two reads of ``ARLEN`` 99 and eight loads
       run with ``RREADY`` low half the time, and then one load is followed
       by 31 reads of ``ARLEN`` 255, which pass it. Every bad read gets
       exactly ``ARLEN`` + 1 SLVERR beats with ``RLAST`` on the last only,
       the loads return their lines in order per ID, each bad read leaves
       one error-log record, and the checkers' host bounds hold throughout.
   * - ``fill_one``
     - A fill error on one line only of an engine ``RD2`` (both beats carry
       the error) and of a far ``READ2`` (each beat carries its own line's
       status), reads of one line arriving before and after its fill fails
       (failures in arrival order, then the line fetched again), and a
       ``MOVE`` whose one missing line fails its fill.
   * - ``rsp_backup``
     - Engine responses held while 40 pair reads complete. Host and far
       requests on other lines go on, and every pair read is exact after the
       release.
   * - ``drain_second``
     - A pair read whose second line needs a way in a set that busy lines
       hold completes within the specification's bound for a drained line.
   * - ``held_reads``
     - Fills held by the memory read channels for 1,500 cycles complete
       exactly after the release, and nothing completes before it.
   * - ``move_poison``
     - A ``MOVE`` whose source or destination is poisoned in the buffer gets
       ``POISONED`` and writes nothing, and succeeds once a full-line store
       clears the poison.
   * - ``move_step_poison``
     - A double-bit injection timed onto one buffer write of a move step, so
       that a later pass of the step meets the poisoned line: the clear of a
       move within one line, the restore after a failed copy, the rewrite of
       a failed clear, the revert's source pass and the revert itself. The
       step answers once, ``POISONED`` where no write failed and
       ``POISONED`` or ``MEM_ERROR`` otherwise, applied wherever card memory
       took the copy. Card memory holds the victim in one slot at least and
       nothing else changes, the line reads ``POISONED`` and the error log
       records ``SCH_ERR_ECC_UNCORR``.
   * - ``move_step_poison_copies``
     - The same steps, with the poisoned line dropped by an invalidate and
       the pair read again from card memory. The victim must be in exactly
       one slot, with the rest of both lines as they were.
   * - ``poison_wrback``
     - A partial host store whose buffer copy takes a double-bit injection
       and whose write fails, and a ``MOVE`` whose copy takes the injection
       and whose copy, restore and three rewrites of the destination fail.
       The store gets SLVERR, the step ``MEM_ERROR`` not applied with the
       lost flag, the log one ``SCH_ERR_LINE_LOST`` for the poisoned line
       (after ``SCH_ERR_MOVE_CLEAR_LOST`` for the step), card memory of the
       line is unchanged, and an ``RD1`` after the record returns card
       memory with ``OK``.
   * - ``fill_bank``
     - Pair reads at a fixed latency of 120 whose fills return back to back
       into the first way of all 32 sets, into every way of one set, and
       beside a ``CAS64`` stream on a resident line. Every pair read is exact
       and within the specification's bound for a two-line request.
   * - ``rid_all``
     - More host, far and engine requests than the unit can hold, all waiting
       on long fills, take every request ID at once. Results are exact, and a
       returned ID is passed straight to the head of the empty free list.
   * - ``claim_stream``
     - Eight load and eight store agents keep the host slave busy while four
       loads and four partial stores of a 16-line region are open and the
       region is claimed, at a fixed memory latency of 120, then the same
       with 30% of host response cycles stalled. Every transaction open at
       the claim must be answered before the claim ends, and the claim must
       be answered within 4 + (sets + 2L + 4 x 16 + 64) cycles of the last
       of them. A load of the refused region gets SLVERR and one region
       record.
   * - ``claim_lost``
     - Four claims of a 16-line region while every source of the error-log
       merge makes records, with a held rewrite of a region line, of a line
       outside it, of both, or of a line of the second region of a
       two-region claim failing during the drain. The answer's lost flag
       must be exact, with one ``SCH_ERR_LINE_LOST`` for each lost line.
   * - ``claim_far``
     - A far ``CAS64`` and a ``READ2`` on lines of a 16-line region are
       accepted before a claim of the region, with ``far_rsp_ready`` held
       low, first held behind their fills and then in the far request queue
       behind 16 ``READ2`` outside the region, at a fixed memory latency of
       120. A ``CAS64`` on the region sent after the refusal must get
       ``BAD_REQUEST``. The claim must not be answered while the far
       requests or their responses are held, and must be answered after
       both and within 4 + (sets + 2L + 4 x 16 + 64) cycles of the last,
       with exact far results. Then one ``CAS64`` on a region line per
       claim is accepted from 6 cycles before the refusal to 33 after it,
       with the claim sent 0, 5 or 16 cycles after the refusal. It must get
       ``BAD_REQUEST`` when accepted more than four cycles after the refusal,
       its exact result when accepted more than four cycles before it, and
       either of the two within four cycles of it. An executed request must
       be answered before the claim. After each claim card memory must hold the region,
       and a load after the region is released must return a line changed
       in card memory after the claim, so the buffer kept no copy.
   * - ``claim_short``
     - Run at the reduced size only (``fau_small_claim_short``). Four host
       readers started 34 cycles apart load lines of one set, each load a
       new fill, and six engine readers read one line of the other set, so
       most of them join its entry. A far ``READ2`` of two new lines of
       that set is sent into this traffic, at a fixed memory latency of 120.
       It needs both general entries, and it must be answered within the
       specification's bound for a two-line request, 4L + 2 ``LINES`` + 64
       cycles (560 here). The traffic stops after 10,000 cycles, so a
       starved ``READ2`` still ends and fails on its latency.

The checkers bound to sch_fau run in every test of both sizes and of the
top level. Besides the rules listed in the proof documentation (Formal
proofs, section Simulation counterparts), they check the region claim
(``sch_fau_claim_checker``): a claim's sweep starts only after every host
transaction (``a_claim_prior_answered``) and every far request
(``a_claim_prior_far_answered``) open at the claim's epoch change has
been answered, and within three cycles of the last of those answers
(``a_claim_bound``). A host transaction's bounds count the burst beats
that its channel carries: its progress bound grows by one cycle for every R
or W beat but the last of a burst while it is open, and its tail bound
(``a_host_tail_bound``) counts the beats sent first, as the proof does. The
allocation checker holds a shadow of the conflict
table's per-way counts updated at the commit, as the table did before its
count change was registered, and checks the counts with their pending
change (``a_count_pending``) and the in-use flags (``a_entry_shadow``)
against it in every cycle.

The same testbench also runs at a reduced size, as the top
``tb_fau_small`` (8 lines in sets of 4 ways, 4 conflict-table entries, 8 far
tags, 16 request IDs), so that the parameters of sch_fau are exercised and
not only declared. The tests that run there are listed in ``dv/tests.list``
under names beginning with ``fau_small_``.

sch_mem
~~~~~~~

The testbench ``dv/mem/tb_sch_mem.sv`` drives all seven client ports, those
of the mover included, with random traffic and checks, against its own reference, that every request is
answered once with its tag and data, that each line goes to the port chosen by
``IL_BIT`` with that bit removed from the address, that writes to one line are
performed and acknowledged in issue order, that SLVERR and poison return to
the client that owns the transaction, and that a stalled client stalls only
its own port channel. It also runs with 128 reads outstanding per port and
with memory reordering.

sch_hash
~~~~~~~~

The hash test feeds every row of ``hash_vectors.txt`` through sch_hash and
compares primary bucket, alternate bucket and tag, for both modes, every key
length and every table size, including inline alternates equal to their
primary and pointer tag hashes that mask to zero. It also checks the bucket
path, which returns the other bucket and tag of every slot of a line.

Random stalls of the response readies fill the request skids. The checker
bound to sch_hash asserts that a skid is loaded only while it is empty, holds
its request until the request enters the first stage, and lets no bucket
client lose the round robin twice in a row. It also asserts that each client
holds its request until it is taken and gets its answers in request order.

RAM wrapper
~~~~~~~~~~~

The testbench ``dv/models/tb_ram_map.sv`` fills ``sch_ram_1r1w`` and then
writes and reads it at random, at the shapes of the sch_cmp and sch_bfs arrays
(128x64, 256x64 and 1024x188, which the layout builds from fakeregfile_64x64,
and 256x42). Each read is checked against the testbench's own copy of the
array on the next cycle, and the output must hold while ``ren`` is low. A read
of the word written on the same edge must give X, which only the event
simulator checks. ``ram_map_flops`` runs it on the flop arrays of simulation,
and ``ram_map_macros`` on the macro tiles of the layout (``SCH_ASAP7_MACROS``)
with the macro models of ``dv/models``, so both builds must give the same read
data at the same cycle.

Top-level tests
---------------

The top-level testbench places sch_top on two card memory models, a host model
and a register driver. Every test ends with the memory dump check.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - ``top_smoke``
     - One insert and one lookup from a queue to memory, through the real
       sch_fau.
   * - ``top_ops_inline``, ``top_ops_pointer``
     - Random lookup, insert, upsert and delete on several tables of each
       mode, from all 16 queues, checked against the set model. Pointer
       tables include tag collisions with different keys, so false positives
       are counted.
   * - ``top_hash_corner``
     - Keys whose inline alternate equals the primary, and pointer keys
       whose tag hash masks to zero, are inserted, moved and found.
   * - ``top_displace``
     - Inserts into a small table up to full load with every kick limit and
       a small budget. Kick counts in the CQ entries, the kick histogram, and
       the guarantee of the path search on a quiet table.
   * - ``top_stash``, ``top_stash_pointer``
     - An inline and a pointer table filled through the backdoor, so that
       every new key goes to the stash: ``INSERTED_STASH`` in batches of
       eight, the resize request and its routed interrupt, lookups, upserts
       and deletes of stashed keys, each refill taking the lowest free entry,
       and ``TABLE_FULL`` for an insert and an upsert with all 32 entries in
       use, with no table line written. An upsert raises the resize request
       with both outcomes.
   * - ``top_stash_burst``
     - 32 inserts into the full inline table at once from four queues.
   * - ``top_stash_chain``, ``top_stash_chain_pointer``
     - Same-key insert, lookup, insert, upsert, delete and a second insert
       chained behind an insert that stashes the key, on four queues of an
       inline and a pointer table (design review DR-2). No key is stashed
       twice or missed.
   * - ``top_path_stash_chain``
     - An insert that must go to the stash (kick limit 1 on a two-kick
       image), with a lookup, insert, upsert, lookup, delete, lookup and a
       second insert of the same key queued behind it in one queue. Each
       result is exact, the key is in stash entry 0 both times, and the
       statistics count two stash inserts.
   * - ``top_stash_enable``
     - A table disabled and enabled again with four stashed keys and 28 empty
       entries. No card memory write during the enable but to the move log,
       and the rebuilt directory finds every stashed key.
   * - ``top_stash_slverr``, ``top_stash_poison``
     - Six keys stashed on a full inline table (SLVERR) or pointer table
       (poison), then the table enabled again with the stash line of the
       last key returning SLVERR or poison once. The enable fails with
       ``STASH_ERROR``, ``ENABLE`` clear and a ``SCH_ERR_STASH_READ`` record
       naming the line and table, and a lookup, insert, upsert and delete of
       every key of that line complete with ``TABLE_DISABLED``. The next
       enable reads the line, and the lookups, inserts, upsert and delete of
       the stashed keys give the reference model's outcomes, with no key
       stored twice.
   * - ``top_fence``
     - Queue 0 waits at a fence behind a lookup at the end of a 60-upsert
       same-key chain of queue 1. In CQ order the fenced command follows
       every earlier command of its queue and every later command follows
       all of those, while 14 other queues finish first. ``STATUS.IDLE`` is
       clear while the queue waits and set, with ``Q_STATUS.IDLE``, after.
   * - ``top_queue_share``
     - Queue 0 waits at a fence behind a pointer lookup whose record read the
       memory model holds, so nothing at or past the fence can start. While
       the read is held, the commands at or past the fence whose SQ lines
       were requested at the memory ports must number at most 32, half of
       the 64-command fetch buffer. ``Q_STATUS.INFLIGHT`` never exceeds the
       commands passed by ``SQ_HEAD`` less those completed, and the fence
       order and idle checks of ``top_fence`` hold.
   * - ``top_sq_head_held``
     - Four commands whose SQ reads the memory model holds and lets go out of
       order, the first two waiting at a held record read. ``SQ_HEAD`` and
       ``Q_STATUS.INFLIGHT`` are read at each step and must be exact (design
       review DR-23).
   * - ``top_queue_ctrl``
     - A queue disabled after 30 of 200 lookups: exactly the commands before
       ``SQ_HEAD`` complete, doorbells to the disabled queue, doorbells at or
       past the ring size, a CQ head past ``CQ_TAIL``, setup writes to an
       enabled queue and enables with bad sizes or bases all get SLVERR,
       and enabling again restarts every index at zero.
   * - ``top_queue_errors``
     - SLVERR and poison on the fetch of one command of four: the commands
       before it complete, it gets a ``FETCH_ERROR`` entry with its SQ slot,
       the one after it gets nothing, and ``SQ_HEAD``, ``Q_STATUS`` and the
       error record are checked. SLVERR on a CQ line write: the queue stops
       with ``CQ_ERR`` and the record, and the entries of the commands it
       had fetched are still written. Each queue is restarted and runs again.
   * - ``top_wrap``
     - 30 commands through an SQ and a CQ of four entries: ``SQ_HEAD``,
       ``CQ_TAIL`` and the phase after seven CQ wraps.
   * - ``top_cq_full``
     - One queue's CQ held full while the other 15 run at full rate. The
       other queues keep their rate and the stalled queue resumes when its
       CQ is released.
   * - ``top_coalesce``
     - A count of four (no interrupt at three entries, one at the fourth), a
       timer of 300 cycles from the first entry and from the last doorbell,
       deassertion within 4 cycles of the CQ head doorbell and reassertion
       for unreleased entries, and no interrupt with both fields zero.
   * - ``top_cq_writes``
     - CQ line writes and their strobes: a fast entry written alone while a
       slow command of its fetch is still running (one port at 1,200
       cycles), single entries with their own strobes, and four entries of
       one fetch in one full-line write.
   * - ``top_events``
     - Error-log events routed to a chosen queue interrupt, not cleared by a
       CQ head doorbell, following ``ERR_EN`` and the log. The resize event
       is checked by ``top_stash``.
   * - ``top_ecc``
     - ``ECC_INJECT`` double: ``POISONED`` lookups, ``ECC_UNCORR_COUNT``, the
       error record, and the key read again after an invalidate. Single:
       corrected and counted. A write SLVERR on an insert: ``MEM_ERROR``,
       the key kept and written again before it leaves the buffer.
   * - ``top_regs``
     - Reset values, read-only registers ignoring writes, read-back of every
       read-write field with its zero bits, write-only and write-to-clear
       registers, eleven unmapped addresses, a partial ``WSTRB``, descriptor
       and move-log-base writes refused while a table is enabled, and
       enables refused for each out-of-range descriptor field.
   * - ``top_params_il``, ``top_params_il41``
     - ``PARAMS`` reads 0x00001040 with sch_top built for interleave bit 0
       and 0x00291040 with it built for bit 41 (on the bench ``tb_top_il``,
       whose card memory interleaves on the same bit).
       Host loads of two lines on each side of the bit each give one fill
       read, on the port that the bit picks, at the port address with the
       bit taken out. One insert and one lookup then run through the engine.
   * - ``top_errlog``
     - 40 records from one channel: the first 32 in order, an overflow count
       of 8, pop on an empty log, and the count cleared by a write.
   * - ``top_far_tag``
     - A far tag reused while in flight: the record, the second request held
       until the first is answered, both answered once in order, and a
       request behind the held one answered after the first.
   * - ``top_table_disable``
     - Disable of a table with 160 inserts and 240 lookups in its queues.
       Each command runs or gets ``TABLE_DISABLED``, and within a queue no
       command runs after one was refused. Lookups sent after the disable
       get ``TABLE_DISABLED``, the in-flight count drains to zero, the
       statistics skip refused commands, and the table is enabled again with
       a new budget.
   * - ``top_maint``
     - Flush and invalidate of a table one after another while four queues
       look up, upsert and delete its keys. A flush and an invalidate over an
       upsert whose line write the memory model holds: each must stay running
       with ``TABLE_STATUS.MAINT`` set, refuse a second request with SLVERR,
       and end only after the write is released, with the new value in card
       memory. Then a value changed and a key cleared through the backdoor,
       an invalidate, and lookups that must see both changes.
   * - ``top_path_kicks``
     - Table images drawn with a nearest free slot exactly k kicks away, for
       k from 1 to 8 on an inline table and 4 on a pointer table, each with
       kick limit 8 and budget 256, kick limit k - 1, and budget 16. The
       model runs its own search over the image and predicts the status, the
       kicks and the histogram bin. The move log line must name a valid path
       of that length with no bucket twice, exactly k keys must have moved
       to their other bucket, and no more bucket lines than the budget plus
       two may be read.
   * - ``top_path_graph``
     - A search graph with a bucket reached from two parents, a cycle
       through both starting buckets and a longer second route to a free
       slot. The path has the fewest kicks, and the kick limit one below it
       sends the key to the stash.
   * - ``top_path_host_free``
     - While the move log write of a path waits for its acknowledgment, a
       host ``CAS64``, ``SWAP64``, ``FAA64`` or AXI store puts a key into the
       free slot. The step must fail with nothing written, the retry be
       counted, and the key go to the stash after the retry limit.
   * - ``top_path_host_victim``
     - While the move log write waits, the host changes the victim's slot
       before the first step reads it. Another key of the same two buckets
       (by ``CAS64``, ``SWAP64``, ``FAA64`` or a store) and a new value word
       are carried along: ``INSERTED`` with 2 kicks, no retry, and the
       changed slot found in the path's last bucket. A key whose other bucket
       is off the path abandons the path, and with every path broken the key
       goes to the stash after the retry limit (0 and 2). A cleared slot
       (``CAS128`` or a store) abandons the path too, and the retry then uses
       the room it left. Status, kicks, paths logged, ``RETRIES`` and the
       card image are exact.
   * - ``top_path_delete_moving``
     - A delete of the first victim while the path's log write waits, and
       while the first step's copying write waits. The delete gives
       ``DELETED`` and waits for the step, the key is absent afterwards, and
       the insert completes with ``INSERTED``.
   * - ``top_path_upsert_hot``
     - Upsert, lookup and delete of one key while the host sends ``FAA64``
       to its slot every four cycles, at a fixed latency of 120 cycles. On
       an inline table (value word) the upsert gives ``UPDATED`` and the
       delete ``DELETED`` with no retry, and the old values that the host
       sees, in channel order, must run from the start value, then from the
       upsert's value, then from zero, with the command results at the
       breaks. On a pointer table the host moves the record pointer one line
       each time, every line holding the key, so upsert and delete give
       ``CONFLICT`` after the retry limit and the slot keeps the host's last
       pointer.
   * - ``top_path_step_fills``
     - A table invalidate while a path's move log write is held drops the
       step's lines, and the refill of the source or destination line
       returns SLVERR or poison. The insert gives ``MEM_ERROR`` or
       ``POISONED`` with nothing moved, no retry, the log line closed and a
       fill error record for the line.
   * - ``top_path_poison_store``
     - A bucket line that card memory returns poisoned: a host load gets
       ``RUSER`` 1, a partial store SLVERR, ``FAA64`` and a lookup
       ``POISONED``, and card memory is unchanged. A full-line store is then
       applied without a fill, and later loads and lookups see its data.
   * - ``top_far_bound_chain``
     - A ``CAS64`` to a buffer set whose eight ways hold lines with waiting
       ``FAA64`` requests, and a ``READ2`` of two idle lines right behind it,
       at a fixed latency of 120 cycles, in two of four rounds with host
       loads of the eight lines going on. Every response is exact, the
       ``CAS64`` answers within 1,744 cycles and the ``READ2`` within 2,736
       (design review DR-24). The test uses no table and has no dump check.
   * - ``top_budget_edge``
     - Quiet images whose free bucket is the 16th node that the search reads,
       and the 17th. ``INSERTED`` with 3 kicks at ``BUDGET`` 16, then
       ``INSERTED_STASH`` at 16 and ``INSERTED`` at 17, with exactly
       ``BUDGET`` + 2 bucket lines read (design review DR-25).
   * - ``top_pair_bound_chain``
     - Two lookups in one fetch at a fixed latency of 120 cycles. The first
       has its primary bucket in a buffer set whose eight ways hold lines with
       four ``FAA64`` each waiting for their fills, and the second shares the
       first one's alternate bucket, so its pair read waits behind the first.
       Round 0 runs on idle sets, and two of the four later rounds add host
       loads of the eight lines. Lookup results and ``FAA64`` old words are
       exact. From the arrival of the commands to the CQ line write, a later
       round may take at most the idle round plus 1,744 + 992 cycles and the
       256-cycle CQ gather time (design review DR-24).
   * - ``top_same_key_queues``, ``top_same_key_queues_pointer``
     - Four keys of an inline or a pointer table, each sent by all 16 queues
       at once with a new value or record in every command. Each queue sends
       one insert, then two upserts, and then eight queues send deletes while
       the other eight send inserts. Exactly one insert gives ``INSERTED``
       and every ``EXISTS`` returns its value. The 32 upserts of a key form
       one chain of old values with each queue's two in SQ order. The deletes
       and inserts fit alternating present and absent spans, and card memory
       and lookups from every queue show the last one.
   * - ``top_read2_moving``
     - An insert whose shortest path has eight kicks, with six ``READ2``
       streams on the pairs of the placed keys and, once the move log line
       is written, on the keys of the path. Every ``READ2`` finds its key
       exactly once with its value, and some must see a key in its new
       bucket while the insert runs.
   * - ``top_far_held``
     - ``far_rsp_ready`` held low while the channel takes 64 requests:
       ``READ2`` of eight key pairs, failing ``CAS64`` on the value words of
       eight more keys and ``FAA64`` on scratch lines. Lookups and upserts
       of the table and host loads of every touched line must complete
       meanwhile, no response may pass, and after the release every response
       is exact.
   * - ``top_command_checks``
     - A bad opcode, a table number of 64 or 65, a disabled table, bad key
       lengths, an inline key of zero and pointer records with bits 47:6
       zero or the wrong length bits, combined so that each check's place in
       the order decides the status. Each gets exactly its status with result
       zero and reads or writes no table line, only ``INVALID_KEY``
       completions count in the operation statistics, and an insert of the
       key sent to table 64 then gives ``INSERTED`` in table 0.
   * - ``top_move_errors``
     - SLVERR on the move log write of a two-kick path, with retry limit 2
       (the path is abandoned, counted as one retry, and its retry inserts
       with two kicks) and with retry limit 0 (the key goes to the stash).
       No key moves on the failed path, every log line ends clear, and the
       mover records ``SCH_ERR_WRITE_SLVERR`` for the log line. The fills and
       writes of a move step are covered by ``top_path_step_fills`` and
       ``top_path_move_errors``.
   * - ``top_path_move_errors``
     - SLVERR on the copying write, on the first clearing write, on the
       clearing write and its three rewrites, and on those and the revert's
       write, then poison on the victim's line at the search read. Statuses,
       error log records, no key absent and the card image as the outcome
       states.
   * - ``top_path_move_revert``
     - The memory model makes a write and still answers SLVERR on the copying
       write, on the clearing write and its three rewrites, on those and the
       revert's source write (made or not), and on the revert's destination
       write (design review DR-22). Every key of the step's lines is in card
       memory at every cycle, then the outcome, the error log (a
       ``SCH_ERR_WRITE_SLVERR`` and no ``SCH_ERR_MOVE_CLEAR_LOST`` for the
       destination, whose rewrite lands), the placement and lookups, an
       upsert, a delete and an insert of the moved key and the new key are
       checked. ``+REVERT_ONLY=<case>`` runs one case.
   * - ``top_path_repair``, ``top_path_repair_cas``
     - A reset while the clearing write of a step is held, then the dump
       with its two identical copies, the repair on enable, a host
       ``CAS64`` on the surviving copy, and lookup, upsert and delete of the
       key. Also a reset while a host ``CAS64`` on the victim has its write
       held and an insert waits to move it. The key must end in one slot.
   * - ``top_path_shared``
     - Eight inserts from eight queues whose searches share three buckets
       and four free slots, with an insert, lookup, upsert and delete of one
       of the keys queued behind its displacing insert. Outcomes of the
       eight are free, the queued commands are exact, and the kick histogram
       and stash count must match the completions.
   * - ``top_path_lct_full``
     - 128 lookups whose bucket fills the memory model holds, while four
       streams of host atomics run on lines of other buffer sets at a fixed
       latency of 120 cycles. Each host request must finish within 496
       cycles.
   * - ``top_path_crowd``
     - A 2,048-bucket inline table whose buckets near two new keys all share
       bits 6:0. For the key whose search reaches 14 of them before room,
       the outcome is free and a path found must have the fewest kicks. For
       the key that reaches 7, the path is exact.
   * - ``top_path_stress``
     - 20,480 random commands from 16 queues on an inline and a pointer
       table near 90% load, with host atomics that change no slot,
       ``READ2``, loads and empty stores on the same lines, memory latency 60
       to 400 with reordering and 20% backpressure on every memory request
       channel. Set model, kick histogram and stash counts, and the dump.
   * - ``top_mixed_s1``, ``top_mixed_s7``, ``top_mixed_s13``
     - Random commands from 16 queues on the ``top_path_stress`` tables,
       with four host streams at the same time: full, partial and empty
       stores (some with W before AW), loads, ``READ2`` and all four
       atomics on host lines, ``FAA64`` of one shared word, requests that
       change no slot on table lines, refused shapes, refused far requests,
       and requests on the move log, stashes and rings. Memory read SLVERR,
       poison and write SLVERR (applied or not) by rate on table, stash,
       move log, record and host lines, and two disable and enable rounds
       of queue 15 with loads racing the enable. Each completion must fit a
       state of its key with an exact result, every host response must fit
       the line's history, and the error log must match the errors given
       and the refusals. The dump follows. Three seeds of 1,500 commands run
       in the list, and more by hand (``dv/top/README.rst``).
   * - ``top_mem_errors``
     - SLVERR and poison on the record fetches of a lookup, an upsert and a
       delete of a pointer table, on the bucket fills of an upsert and a
       delete, and on the key half of a command fetch, with the status codes,
       unchanged keys, the stopped queue and the error log records. An
       EXOKAY forced on one bucket fill and a DECERR forced on the line write
       of an upsert must be taken as SLVERR, the upsert's change kept and
       written again by the next invalidate. CQ write errors are covered by
       ``top_queue_errors``.
   * - ``top_far``
     - ``CAS128``, ``FAA64``, ``SWAP64`` and ``READ2`` (a key's two buckets,
       and one line twice) on table slots while four queues work on other
       keys of the same table, then misaligned requests and opcodes 6 and
       7, and far atomics and ``READ2`` beats on lines whose fill or write
       fails, with exact statuses, applied flags, data and records. Far tag
       reuse is covered by ``top_far_tag``.
   * - ``top_host_shapes``
     - Eight bad host shapes (bursts, narrow sizes, misaligned addresses),
       each with its SLVERR and ``SCH_ERR_HOST_BAD_SHAPE`` record. Partial
       stores, ``WSTRB`` zero included, checked in the buffer and in card
       memory. A store applied with a failing write, then written again by
       an invalidate, and one whose rewrite fails too
       (``SCH_ERR_LINE_LOST``, and card memory keeps its older content,
       since the memory model refused both writes). Then 40
       loads and stores on lines whose fills are held, of which at most 32
       may be accepted.
   * - ``top_host_bad_long``
     - Right after reset, with ``RREADY`` high and the memory model at a
       fixed latency of 60, a read of 256 beats of 4 bytes (ID 1) and, in
       the next cycles, eight single-line loads of other lines with IDs 2 and
       3 in turn. ID 1 gets 256 beats of SLVERR with data zero, ``RUSER`` 0
       and ``RLAST`` on the last beat alone, each other ID its loads in order
       with the right data, and the error log one
       ``SCH_ERR_HOST_BAD_SHAPE`` with the read's address. Then two reads of
       100 beats back to back on ID 1 and eight loads, with ``RREADY``
       toggling at random. The bound checkers must stay quiet, so no answered
       load waits at the port behind the refused beats.
   * - ``top_regions``
     - Host loads and stores on the last line of an SQ, a CQ, the move log
       and a stash while each is in use, with the response, zero read data,
       unchanged card memory and one ``SCH_ERR_HOST_REGION`` record each,
       and a stash load served. The line just past each region is served.
       Far ``CAS64``, ``FAA64``, ``SWAP64`` and ``CAS128`` on each region and
       ``READ2`` with either line in a queue or the move log get
       ``BAD_REQUEST``, and ``READ2`` of a bucket and a stash line is served.
       Then host stores to CQ lines of two queues while 24 inserts complete,
       each refused, then lookups of those keys, an ordinary line, an idle
       queue's SQ line served, and the dump check.
   * - ``top_log_base_busy``
     - ``MOVE_LOG_BASE`` writes with table 0 enabled and, after its disable,
       with an insert held at its bucket reads, both SLVERR with the old value
       read back. Once the in-flight count is zero, a write of a new base is
       read back and the old base is written again.
   * - ``top_queue_base_busy``
     - Queue 3 with 20 commands fetched and every CQ line write held. Writes
       of both bases and ``Q_SIZE`` while enabled and after the disable,
       with ``IDLE`` clear, get SLVERR and leave the registers unchanged.
       After the writes are released, ``IDLE`` sets, the 20 entries are
       checked, and base and size writes are read back.
   * - ``top_enable_running``
     - An enable of table 0 whose stash line 0 read is held. With
       ``REPAIR`` set, a write of 0 to ``ENABLE``, descriptor writes and a
       ``MOVE_LOG_BASE`` write get SLVERR and change nothing, and a write of
       1 is accepted. After the release the table is ``READY``, and a
       disable and a descriptor write are accepted.
   * - ``top_log_abandon``
     - The log write of a two-kick path is made in card memory and answered
       SLVERR with no retry left. The log line is written again with
       ``VALID`` zero, the mover records ``SCH_ERR_WRITE_SLVERR``, nothing
       moves and the key goes to the stash.
   * - ``top_log_clear_error``
     - The write that clears ``VALID`` after a two-kick path gets SLVERR. The
       insert still completes ``INSERTED`` with 2 kicks, the mover records
       the error, and the line keeps the path for 2,000 cycles. After a reset
       the repair clears only that line's ``VALID`` and no bucket changes.
   * - ``top_repair_acks``
     - A step cut by a reset, with a copy of its log line under table 1 and
       a poisoned copy under table 0. ``READY`` stays clear while the
       repair's slot clear is held and then while its ``VALID`` clear is
       held. Afterwards the key is in one slot, the table 1 line and the
       unreadable line are unchanged, and the mover records
       ``SCH_ERR_FILL_POISON`` for the log read.
   * - ``top_repair_errors``
     - A step cut by a reset whose repair pair read gets SLVERR: the pair is
       skipped with no mover record, both copies stay, and a delete removes
       the key. A second cut whose repair clear gets SLVERR: the table is
       ``READY``, and after an invalidate card memory holds one copy.
   * - ``top_repair_beside_path``
     - A two-kick path of table 0 while the enable of table 5 has a log read
       held. Table 5 stays in ``REPAIR`` until the release and then is
       ``READY``, and the path, its log line and the moves are exact.
   * - ``top_search_read_error``
     - SLVERR, then poison, on the fill of a bucket at distance 1 of the path
       search. One ``SCH_ERR_SEARCH_READ`` record with status 2 or 3 in bits
       10:8 and the fill record of the line. The reference model runs its own
       search with that bucket read but neither a free end nor followed, and
       the insert must give exactly its outcome (``INSERTED_STASH`` for the
       setup of the test, which has no other path), with the table image to
       match.
   * - ``top_line_lost``
     - A store whose write and rewrite are each made or refused by the memory
       model, in all four combinations, ending in ``SCH_ERR_LINE_LOST``. Card
       memory holds the line from before the first failed write or the
       failed data, exactly as the memory model took it, and a later load
       returns it.
   * - ``top_pointer_stash_lines``
     - The first enable of pointer table 1 after a reset, with poison on
       stash lines 2 and 6 and SLVERR on lines 4, 5 and 7, fails with one
       ``SCH_ERR_STASH_READ`` record (table 1, status 3, line 2). A store to
       line 2 is refused while the enable runs and served after
       ``STASH_ERROR``, and the next enable is ``READY``. Lines 4 to 7 are
       never read.
   * - ``top_queue_idle_window``
     - A disabled queue whose CQ line write is held refuses an SQ store.
       Stores one after another across the release are each either refused
       with card memory unchanged or served and in card memory, and none is
       refused after one is served. Stores eight cycles after ``IDLE`` is
       read are served.
   * - ``top_claim_queue``
     - A partial host store to CQ line 0 of a programmed, disabled queue,
       made and answered SLVERR, with the buffer's rewrite of the line held.
       The write of 1 to ``Q_CTRL.ENABLE`` must stay unanswered for 1,500
       cycles, is answered OKAY after the release, and four lookups then
       complete exactly. The same with the rewrite failing during the enable
       (SLVERR, ``ENABLE`` reads 0, ``SCH_ERR_LINE_LOST`` for the line, then
       an enable that succeeds), and with a partial store whose fill is held
       when the enable arrives (neither answered while held, the store
       first).
   * - ``top_claim_log``
     - A host store to move log line 0, made and answered SLVERR, with its
       rewrite held, before the first table enable. The ``ENABLE`` write
       stays unanswered for 1,500 cycles and is answered after the release.
       Then an insert with a two-kick path whose log clear is held: line 0
       must hold ``VALID``, table 0, the length and the node buckets of the
       path, and ``VALID`` is clear after the release.
   * - ``top_claim_stream``
     - Eight host agents load table 0 lines one after another, so the host
       slave never empties, while queue 5 is enabled. The ``ENABLE`` write
       must be answered within 2,576 cycles with at least one host load open
       throughout, each load returns card memory, and four lookups on the
       queue then complete exactly.
   * - ``top_claim_busy_merge``
     - A claim whose region line, stored with an applied SLVERR, has its
       rewrite held by the memory model. While the enable waits, 26 host
       stores to other lines have their write held and failing, one host
       load has its fill held and failing, and two loads of the region are
       refused. The fill fails first, then the rewrite and the stores'
       writes are released together, so the sch_fau error-log merge is busy
       with ``SCH_ERR_WRITE_SLVERR`` records when the line is lost. With the
       rewrite failing, the first table enable (move log) and a queue enable
       must get SLVERR and leave ``ENABLE`` at 0, and the log must hold
       exactly one record per failed store, fill and refused load, and
       ``SCH_ERR_WRITE_SLVERR`` of the failed rewrite and
       ``SCH_ERR_LINE_LOST``, both with the line's address, and no other
       record. The log is read until every record is in, and
       ``ERRLOG_OVERFLOW`` must read 0. With the rewrite succeeding, a queue enable and a move log
       enable must get OKAY under the same traffic. Loads of the stored lines
       return the stored data, and lookups on each enabled queue complete
       exactly.
   * - ``top_claim_held_responses``
     - With the memory latency fixed at 120 cycles, eight loads, eight
       full-line stores and eight far ``FAA64`` accepted with ``RREADY``,
       ``BREADY`` and ``far_rsp_ready`` held low, then a queue enable. The
       responses stay held for 4,000 cycles, then the far responses are
       released, 1,000 cycles later R and another 1,000 cycles later B. The
       enable must stay unanswered until the last B response and be answered
       within 664 cycles of it, the claim bound L + 544 of the interface at
       ``L`` = 120. Every load returns card memory, the stores and atomics are
       in card memory, and lookups on the queue complete exactly.
   * - ``top_claim_later_held``
     - A queue enable that waits for an earlier full-line store whose write
       the memory model holds. Eight loads are accepted 100 cycles after the
       enable, with ``RREADY`` held low. After the store is answered, the
       enable must be answered within 1,076 cycles while the loads are still
       held, because traffic accepted after the drain has started does not
       delay the answer. The interface gives no bound while a response
       channel is held, so this figure is the test's own (four cycles, a
       single-line host request bound at a latency of 400 and the register
       answer).
   * - ``top_far_claim``
     - Queue enables with a ``CAS64`` on CQ entry 0 and a ``READ2`` of CQ
       line 0 and SQ line 0 of the disabled queue accepted before the write,
       ``far_rsp_ready`` held low and the memory latency fixed at 120
       cycles. The two requests are held three ways: already executed, behind
       a held fill of the CQ line, or in the far channel behind an ``FAA64``
       that waits for a way of a set whose 8 ways are busy with ``FAA64``
       writes held in the memory model. A ``CAS64`` on the CQ line sent 200
       cycles after the write must get one ``BAD_REQUEST`` beat. The enable
       must stay unanswered while any earlier request or response is held,
       and be answered OKAY after the last earlier far response and within
       664 cycles of it. The ``CAS64`` and the ``READ2`` get what the line
       model predicts, with the ``READ2`` seeing the ``CAS64``. While the
       queue is enabled, a ``CAS64`` and two ``READ2`` on its rings get
       ``BAD_REQUEST``. After four lookups, a disable and ``IDLE``, host loads
       and a ``READ2`` of both ring lines must return card memory, which the
       engine and the queue driver have changed, and the error log must be
       empty.
   * - ``top_move_poison_lost``
     - A two-kick path of table 0 whose log write is held, then a double-bit
       ``ECC_INJECT`` that poisons the first step's copy in the bucket
       buffer, and SLVERR on the copying write and on the next four writes
       of the destination line. The insert completes with ``MEM_ERROR``.
       The destination line must be written six times: the copy with every
       strobe, the restore and its three rewrites with the strobes of the
       destination slot only, and a last write with no strobe. Card memory
       keeps both lines as before the step. The log must hold exactly seven
       records, all of the destination line: four ``SCH_ERR_WRITE_SLVERR``
       (the copy, the restore and its first two rewrites), one
       ``SCH_ERR_ECC_UNCORR``, one ``SCH_ERR_MOVE_CLEAR_LOST`` and then one
       ``SCH_ERR_LINE_LOST``. A load of the line then returns card
       memory unpoisoned, every key is found, the path's log line stays
       ``VALID`` until a disable and enable of the table repairs it, every
       key is then in exactly one slot, and the dump check follows.
   * - ``top_step_fail_reset``
     - Three cuts of a two-kick path's first step after its last write
       failed, with the next write of the failed line held: the copy made
       and answered SLVERR with the restore failing and a delete of the
       victim submitted (design review DR-29), the revert's source write
       made and answered SLVERR, and the revert's destination write failing.
       Reset, enable with the log as the reset left it, the victim in
       exactly one slot (none if the delete completed), and the dump check.
   * - ``top_log_clear_held``
     - An insert with a two-kick path whose log clear is held, and a disable
       of table 0. ``INFLIGHT`` reads 1, the command has not completed and
       ``MOVE_LOG_BASE`` writes get SLVERR. After the release the insert
       completes and a ``MOVE_LOG_BASE`` write is read back.
   * - ``top_reset``
     - Reset in mid-traffic during moves, with the move log repair on table
       enable, then delete and upsert of every key and the dump check. Also
       an access on every port in the first cycle after reset, and a start
       from random initial state.
   * - ``top_reset_open``
     - Three resets, each with one request open whose card memory access the
       memory model holds: a host load, a full-line host store and a far
       ``CAS64``. A load, a store, a far ``CAS64`` and a register read are
       presented in the first cycle after each reset and must be answered
       exactly. The cut request gets no response, and its line holds its old
       content or, for the store and the ``CAS64``, the new one. The test
       uses no table and has no dump check.
   * - ``top_w_first``
     - 16 stores whose W beat is presented one to eight cycles before AW,
       with random byte masks. Each is answered OKAY, card memory holds the
       merge and a load returns it. A two-beat store sent the same way gets
       SLVERR, changes nothing and leaves a ``SCH_ERR_HOST_BAD_SHAPE``
       record. The test uses no table and has no dump check.
   * - ``top_far_space``
     - ``far_rsp_ready`` held low while a ``READ2`` of a key's two buckets is
       offered on each of the 64 tags, until the channel takes no more. A
       ``READ2`` has two response beats, the most of any request, so it
       fills the response space with the fewest tags. The specification
       does not size that space, so the test requires only that the channel
       took a request, and prints the count (20 in ``make test``). Lookups
       of every key, host loads of the same lines and full-line stores to
       other lines must complete while the channel is stopped. After the
       release every ``READ2`` is answered once with both lines as they
       were.
   * - ``top_inline_conflict``
     - An inline key that four streams of 32-byte host stores keep swapping
       between slots 0 and 1 of its bucket, with retry limit 0. The key is
       present at every read, so 24 upserts give ``UPDATED`` or
       ``CONFLICT`` and 24 deletes ``DELETED``, ``CONFLICT`` or
       ``NOT_FOUND`` (after a delete, the next store puts the key back).
       Every returned value must be one the key held, and at least one
       upsert and one delete must give ``CONFLICT``.
   * - ``top_far_status``
     - ``CAS64`` and ``CAS128`` on a line whose fill returns SLVERR
       (``MEM_ERROR``, not applied) and whose write returns SLVERR
       (``MEM_ERROR``, applied, and a later load returns the new value), and
       ``CAS128`` and ``SWAP64`` on a poisoned line (``POISONED``, not
       applied). A refused change leaves card memory as it was. The test
       uses no table and has no dump check.
   * - ``top_mover_full``
     - 48 inserts into the 256-bucket inline table at 90% load from all 16
       queues, with every move log write that sets ``VALID`` held by the
       memory model. All 16 log lines must be held at once, so every mover
       slot holds a waiting path. After the release every insert completes
       as the set model allows and every logged path is well formed.
   * - ``top_move_clear_lost``
     - A two-kick path of table 0 whose first step's clearing write and its
       three rewrites are refused, and then, after its good copying write,
       the destination's clearing write and its three rewrites. The insert
       completes with ``MEM_ERROR``. The error log holds exactly four
       ``SCH_ERR_WRITE_SLVERR`` records of the source line, one to four of
       the destination line and one ``SCH_ERR_MOVE_CLEAR_LOST`` with the
       destination's byte address, and nothing else. The source line is as
       before the step, and the destination line is as before or holds the
       victim's copy besides. The path's log line stays ``VALID`` with its
       nodes. 48 path inserts on table 3 with the log held must then hold
       exactly 15 log lines at once and never the parked one, and all
       complete. A disable and enable of table 0 repairs from card memory as
       the log line gives (``VALID`` cleared, a second copy cleared from the
       source), the victim is then in exactly one slot, and 48 more inserts
       hold all 16 log lines at once. Lookups and the dump check follow.
   * - ``top_move_clear_lost_kept``
     - The same step, with the block's later writes of the lost destination
       line refused too, so that card memory keeps the victim's copy there.
       The records are as above, and a failed later write may add one
       ``SCH_ERR_LINE_LOST`` of the destination. Card memory must hold the
       victim in both lines before the disable, the repair of the enable must
       leave it in the destination only, host loads of both lines must return
       what card memory holds, and the dump check follows.
   * - ``top_log_full``
     - Table 0 (inline, 64 buckets, kick limit 8, budget 256) filled by
       commands from one queue to 246 keys in its buckets (96% of the slots),
       with the memory model at 4 to 12 cycles. Sixteen inserts of new keys
       whose two buckets are full, each with a path that the set model
       predicts, and with the copying write of its first step and the next
       four writes of that line refused. Each insert completes with
       ``MEM_ERROR``, its log line shows the predicted path and stays
       ``VALID`` in card memory, no two take the same line, and after an
       invalidate of the table the error log holds exactly four
       ``SCH_ERR_WRITE_SLVERR`` and one ``SCH_ERR_MOVE_CLEAR_LOST`` with the
       destination's address and card memory is otherwise as before. Lookups
       of every key then complete. One more path insert completes with
       ``MEM_ERROR`` and writes no table, stash or log line and no error
       record. A disable (OKAY), the in-flight count reaching zero and an
       enable (OKAY) follow. ``READY`` sets, every log line has ``VALID``
       clear and no slot changed, since no lost line holds a second copy. A
       last path insert completes with ``INSERTED`` and the predicted kicks,
       and the dump check follows.
   * - ``top_mover_parked``
     - The two-kick path of table 0, at a memory latency of 4 to 12 cycles,
       with every write of the first step's destination line refused. The
       same insert is sent 16 times, one after the other. Each completes with
       ``MEM_ERROR`` and parks one more log line, until all 16 are
       ``VALID``, and the error log holds one ``SCH_ERR_MOVE_CLEAR_LOST`` of
       the destination for each. A 17th insert must then complete with
       ``MEM_ERROR`` within 20,000 cycles and no move log write. The enable
       of pointer table 5 (kick limit 3) must leave the 16 lines valid, and
       an insert of table 5 whose search finds no path must give
       ``INSERTED_STASH``. After the refusals stop, a disable of table 0
       reaches an in-flight count of zero, its enable clears every line, the
       table is unchanged, and the insert gives ``INSERTED`` with two kicks.
       Lookups of both tables and the dump check follow.
   * - ``top_mem_stray``
     - Mixed commands from all 16 queues on tables 0 and 1, while the memory
       model sends, one at a time and 40 cycles apart, three rounds of a
       stray R beat and a stray B response on each port. Each stray must
       give exactly one ``SCH_ERR_MEM_STRAY`` record from sch_mem, in order,
       with only the bit of its port and channel set, and no other record.
       Every command completes as the set model expects, more commands
       after the strays too, and the dump check follows.
   * - ``top_search_landing``
     - 4,096 commands from all 16 queues on the 256-bucket inline table,
       kept between 990 and 1,004 keys (97% to 98% of its slots) by inserts
       and deletes, with lookups and updates, at a fixed memory latency of
       60 without reordering, kick limit 8 and budget 256. Every completion
       matches the set model, every logged path is well formed, the table's
       statistics match the commands sent, and a lookup of every key of the
       table follows.
   * - ``top_perf_lookup``
     - Lookup rate on a 90% inline table image placed through the memory
       backdoor, over a window, printed and compared with the target.
   * - ``top_perf_insert``
     - Insert rate on the 2,048-bucket inline table at 120 cycles of memory
       latency, kick limit 8 and budget 256. Five windows of 640 inserts of
       absent keys from all 16 queues, each after a reset with 0, 20, 40, 60
       or 80% of the slots filled through the backdoor, so the windows
       sample the fill from empty to about 88%. The placed keys and the
       window's keys are spread over the whole table. Every completion is
       checked against the set model. The rate of each window, with its
       moved and stashed inserts and the ``RETRIES`` count, is printed, and
       the rate over all windows is compared with the floor below.

Each counterexample found by a Murphi model becomes a directed test with the
model's stimulus and expected outcome.

Formal proofs
-------------

SymbiYosys proves the properties below at small sizes. Each property is also
written as concurrent SVA in the unit's checker, so it runs in every
simulation. A bounded proof states its depth in its script.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit and size
     - Properties
   * - sch_fau, 4 conflict-table entries, 8 tags
     - Exclusive ownership of ways and entries, per-line arrival order, every
       request answered exactly once, and progress within the stated bound.
   * - sch_mov, abstract memory of four buckets
     - A key is never absent, and it rests in exactly one slot when quiet.
   * - sch_qm
     - Every fetched command has a reserved CQ entry, a fence holds later
       commands, and a queue with a full CQ does not block the others.

Protocol models
---------------

Two Murphi models, checked with rumur by ``make model``, cover the protocol
of concurrent insert paths, host CAS and deletes, with a reset that cuts a
move step (also after two failed move-step writes, design review DR-29), and
the sch_fau allocation and queue pipeline cycle by cycle. Their
document says what each leaves out.

Cover points
------------

Each cover point is a cover property in a checker, or a point that the
top-level bench counts and prints at the end of a run (``cover <point>
<count>``), and ``make coverage`` reports each one as hit or missed. The bench
counts an outcome only after it has checked it, or an event that it sees at
the ports or on the wires between the units.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Area
     - Cover points
   * - Commands
     - every outcome that the specification gives each opcode, on each table
       mode: ``LOOKUP`` (``FOUND``, ``NOT_FOUND``), ``INSERT`` (``EXISTS``,
       ``INSERTED``, ``INSERTED_STASH``, ``TABLE_FULL``), ``UPSERT``
       (``UPDATED``, ``INSERTED``, ``INSERTED_STASH``, ``TABLE_FULL``,
       ``CONFLICT``), ``DELETE`` (``DELETED``, ``NOT_FOUND``, ``CONFLICT``),
       and ``MEM_ERROR``, ``POISONED``, ``TABLE_DISABLED`` and
       ``INVALID_KEY`` of any opcode. ``INVALID_COMMAND`` and
       ``FETCH_ERROR``. Kick counts 0 to 8 (``cmd.*``).
   * - Queues
     - a completion of an SQ slot that completed before since the reset (SQ
       wrap), a CQ entry of the second phase (CQ wrap), a fenced command
       sent behind open commands of its queue, a full and a partial CQ line
       write (``queue.*``), an interrupt raised by the count and one raised
       by the timer (``c_irq_by_count``, ``c_irq_by_timer`` in sch_cpl)
   * - Registers
     - reads and writes answered OKAY and SLVERR, a write with partial
       strobes, and reads and writes of each block of the map (global, table
       descriptors, table control, queues, statistics, unmapped) (``reg.*``)
   * - Reset
     - a reset that begins with commands in flight, a host load, a host
       store, a far request or a register access open, and reads or writes
       open at the memory ports, and a load, a store or a far request
       presented in the first cycle after a reset that cut one on the same
       channel (``reset.*``). A host or far request is open from its
       acceptance to its last response beat.
   * - Hash
     - checked commands by key length (inline, and pointer keys of 1, 2 to
       8, 9 to 16, 17 to 32, 33 to 63 and 64 bytes) and by ``LOG2_BUCKETS``
       (4, 5 to 10, 11 or more) (``hash.*``). Statuses that end before the
       buckets are read are not counted.
   * - Path search
     - an insert placed with exactly ``KICK_LIMIT`` kicks, two paths of one
       table in the move log at once, and all 16 log lines in use at once,
       seen from the log writes at the memory ports (``search.*``)
   * - Far channel
     - every status that the specification gives each operation:
       ``CAS64`` and ``CAS128`` (``OK``, ``CMP_FAIL``, ``MEM_ERROR``,
       ``POISONED``, ``BAD_REQUEST``), ``FAA64``, ``SWAP64`` and ``READ2``
       (``OK``, ``MEM_ERROR``, ``POISONED``, ``BAD_REQUEST``), and
       ``BAD_REQUEST`` for a bad opcode, counted per response beat. A
       ``READ2`` of one line, a request offered with its tag in flight, and a
       request with a free tag held off for 64 cycles while responses wait
       (``far.*``), and a far response held while a region claim waits for
       earlier far requests (``c_claim_far_held`` in sch_fau)
   * - Host channel
     - a W beat taken before its AW, 32 host transactions open, and a host
       store and a far request open on one line at once (``host.*``), and a
       host load accepted while a region claim waits for earlier host
       transactions (``c_claim_under_traffic`` in sch_fau)
   * - Errors
     - an error log record of every code, read through the registers
       (``error.*``)
   * - Region claims
     - a move log enable answered SLVERR for a line lost while the error-log
       merge is busy (``claim.lost_busy_merge``), and a queue enable answered
       after the host held its R and B responses for thousands of cycles
       (``claim.after_held_responses``)
   * - Fetches
     - fetches of 1 to 4 commands (``fetch.commands.*``). A fetch is seen as
       a run of consecutive SQ line reads of one queue at the memory ports
       with no gap of more than 8 cycles, and a run of more than eight lines
       is not counted.
   * - Tables
     - a ``TABLE_STATUS`` read with ``READY`` and one with ``STASH_ERROR``,
       a disable with commands of the table pending, and, at the first
       enable after a reset, a log line of the table cleared by the repair
       and a copy cleared from node ``n`` where nodes ``n`` and ``n`` + 1
       held identical content (``table.*``). The bench reads both from card
       memory before the enable and checks them after ``READY``.
   * - Corner cases of the requirements
     - a host CAS applied to a line of a held path before the path's move
       step on it (``corner.host_cas_mid_path``), a delete of a key that a
       move step took after the delete was sent (``corner.delete_moving``),
       a host request at allocation while the engine holds every conflict
       table entry outside the host reserve (``c_engine_full_host`` in
       sch_fau, reached by ``fau_lct_host``), and a write SLVERR on the
       source line of a move step, which is its clearing write
       (``corner.move_clear_slverr``)
   * - Checkers
     - the cover properties already in the checkers of sch_bfs, sch_fau,
       sch_mov and sch_reg (paths, revisits, full index sets, buffer and slot
       occupancy, abandoned paths, refused locks, repairs, contended
       statistics and error log, register SLVERR)

The corner case of an inline alternate equal to its primary is not yet a
cover point. sch_hash replaces such an alternate with ``primary XOR 1``
inside the stage that computes it, so it cannot be seen at the unit's
outputs, and a cover of it needs the raw alternate. ``top_hash_corner`` and
the sch_hash vectors drive and check the case.

The half-buffer limit of the fetch buffer, interrupt reassertion after a
partial doorbell, flush and invalidate, and a reset between the two writes of
a move step are not cover points. ``top_queue_share``, ``top_coalesce``,
``top_maint`` and ``top_path_repair`` drive and check them.

Coverage goals
--------------

Line and branch coverage of the RTL must reach 90%, measured with Verilator
over the whole suite. Every exclusion is listed with its reason beside the
coverage script. Every cover point above must be hit.

Mutation testing adds 30 one-line RTL faults, drawn across the units and half
in control logic. Each is applied to a copy of the RTL and run against the
test named for it in the mutant table. A surviving mutant gets a new test or
is proved equivalent, and at most two are waived, each with a reason.

Coverage
--------

``make coverage`` measures line and branch coverage of the RTL under
Verilator, over the benches of sch_mem, sch_hash, sch_bfs, sch_fau and the
top level (``COV_BENCHES`` in the Makefile). Every Verilator bench of ``make
test`` is built with line and user coverage in ``build/test``, so the target
uses those builds, and Verilator skips a build whose sources and options have
not changed. It runs every test of ``dv/tests.list`` on those benches under
Verilator, including those whose ``sims`` word names only the event
simulator, and takes the data of a test that ``make test`` has already run
and passed under Verilator with the same build instead of running it again.
The data of the passing tests is merged, the annotated sources are written to
``build/coverage/annotated``, and the report (``build/coverage/report.txt``)
gives lines and branches hit per module and per unit, each cover property of
the checkers and each cover point of the top-level bench as hit or missed.
Every line and branch never hit is listed in ``build/coverage/gaps.txt``.

The target fails when a bench does not build, a test fails, a unit is not
measured or is below 90% of its lines or of its branches, a cover property or
cover point is missed, or no test log holds the bench's cover points. Tests
named in ``COV_KNOWN`` in the Makefile are run, but their failure is reported
as a known issue and their data is not merged.

Verilator places a point on each statement block of an always block or
function, and a branch point on each arm of an ``if``, a ``case`` and a
``?:``, including those of continuous assignments. A line counts as hit when
every point that spans it has counted once or more, which is the rule of the
annotated sources. Verilator keeps the points of each parameter set of a
module once, summed over the instances that share it, so a line of a
module used with several parameter sets counts as hit only when every set
has reached it. An instance left idle is hidden when another instance with
the same parameters is exercised. sch_top holds only instances and wires and
carries no points, so its figure is that of the units under it.

The testbenches and the models of the SRAM macros carry no points
(``dv/coverage/coverage.vlt``), and the report drops the checkers' own lines
but keeps their cover properties. The lines below are excluded in
``dv/coverage/exclusions.tsv``, which gives each reason, and the report stops
if a row no longer matches its file.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Lines
     - Reason
   * - ``sch_hash_crc.vh`` 8 to 51
     - The CRC matrix builders run only at elaboration, to set localparams.
   * - ``sch_hash_sbox.vh`` 265
     - The default of a case that lists all 256 values.
   * - ``sch_ram_1r1w.v`` 211 to 212
     - The X result of a read of the address written in the same cycle, in
       the model of an array that the layout maps to macros, which the
       units must never cause.

Results
~~~~~~~

``make coverage`` in an earlier clean-clone run of CI merged the Verilator
data of the 140 tests of ``dv/tests.list`` that run under Verilator, over the
benches of sch_mem, sch_hash, sch_bfs, sch_fau and the top level, in 64 s
after ``make test``. Every test passed. The figures below are per unit and
from that run. The last run of CI, made before ``fau_claim_far``,
``fau_lct_host`` and ``top_far_claim`` were added, merged 149 tests and gave
98.6% of lines and 98.8% of branches, with the figures that the known issues
give (Coverage goal and cover points).

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines hit
     - Branches hit
   * - sch_bfs
     - 497 of 503 (98.8%)
     - 338 of 340 (99.4%)
   * - sch_cmp
     - 310 of 324 (95.7%)
     - 116 of 124 (93.5%)
   * - sch_cpl
     - 263 of 264 (99.6%)
     - 101 of 102 (99.0%)
   * - sch_ctx
     - 775 of 785 (98.7%)
     - 292 of 296 (98.6%)
   * - sch_fau
     - 2,534 of 2,581 (98.2%)
     - 1,735 of 1,752 (99.0%)
   * - sch_hash
     - 486 of 489 (99.4%)
     - 173 of 176 (98.3%)
   * - sch_mem
     - 156 of 156 (100%)
     - 366 of 366 (100%)
   * - sch_mov
     - 438 of 454 (96.5%)
     - 176 of 184 (95.7%)
   * - sch_qm
     - 488 of 488 (100%)
     - 154 of 154 (100%)
   * - sch_reg
     - 858 of 871 (98.5%)
     - 222 of 226 (98.2%)
   * - ``rtl/common``
     - 27 of 39 (69.2%)
     - 446 of 454 (98.2%)
   * - All measured RTL
     - 6,832 of 6,954 (98.2%)
     - 4,119 of 4,174 (98.7%)

Every unit met 90% of lines and of branches except the shared FIFO of
``rtl/common``, whose lines are counted per instance and miss for the
landing ready FIFO of sch_bfs, which sch_top cannot fill (the known issues
give the reason). All 22 cover properties that the checkers then had and
all 149 bench cover points were hit, ``error.MEM_STRAY`` by ``top_mem_stray`` and
``error.MOVE_CLEAR_LOST`` by ``top_move_clear_lost``. The bound checker of
sch_mem checks that each stray read beat gives its record on the next edge
(``a_m0_rid_stray_logged``, ``a_m1_rid_stray_logged``), and no record
without one.

In that run the poisoned arms that the restore and the revert's second
pass then had in ``sch_fau_dp_op.v`` were reached in the sch_fau bench by
``fau_move_step_poison``, but still counted as missed, because the sch_fau
instance of the top level never meets a poisoned line inside a move step.
Those passes now write their slot alone whether the line is poisoned or
not, so the arms are gone.

Uncovered groups
~~~~~~~~~~~~~~~~

``make coverage`` lists every missed line and branch in
``build/coverage/gaps.txt``. sch_mov has the lowest branch figure, and its
missed branches are at the lines below. They have not yet been traced to the
stimulus that would reach them.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - File
     - Lines of missed branches
   * - ``sch_mov_repair.v``
     - 199, 210, 221, 244, 251, 263 and 275
   * - ``sch_mov_slot.v``
     - 308, 347 and 405
   * - ``sch_mov.v``
     - 687 and 721

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Target
     - Full-size run (``make perf``)
     - Regression guard (``make test``)
   * - Lookups, at least 150 M/s
     - 2^20-bucket inline table at 90% load, all 16 queues
     - ``top_perf_lookup`` on a table image placed through the backdoor
   * - Lookups with a full stash and half of them missing, at least 150 M/s
       (design review DR-10)
     - the same table with its 32 stash entries filled, ``+MISS_PCT=50
       +STASH_KEYS=32``
     - none
   * - Inserts, at least 40 M/s
     - filling the same table from empty to 90%
     - ``top_perf_insert`` at fixed loads, floor 0.1 per cycle
   * - Load factor, under 1 in 1,000 stashed at 93%
     - filling the same table to 93%
     - ``model/loadfactor.py`` on the hash rule
   * - Hot line, one CAS64 per four cycles
     - ``hotline`` at full length
     - ``hotline``

Every target is measured with the memory model at 120 cycles of latency.
Targets are never rewritten from results.

The floor of ``top_perf_insert`` is the insert target itself, 40 M/s at
400 MHz or 0.1 inserts per cycle. Because the windows are equally spaced in
load, the inserts of all windows over their cycles estimate the average over
the fill. Each window also pays the latency of its first and last
commands, so the test reads slightly below the rate of a continuous fill.
The table is far smaller than the target's, so the guard does not replace
the full-size run. You can change the floor with ``+PERF_FLOOR=``.

In ``make test`` (``top_perf_insert``, both simulators) the windows gave
0.177, 0.176, 0.177, 0.146 and 0.122 inserts per cycle, 0.156 over all
(3,200 inserts in 20,479 cycles, 62.5 M/s at 400 MHz). The full-size fill
falls much further in its last tenths, so the guard catches a large loss of
rate but says little about the target itself.
