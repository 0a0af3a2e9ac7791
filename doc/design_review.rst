Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: requests that meet on one line or key, full tables and queues,
and errors and resets in the middle of an operation. Each row below gives a
case that failed, how severe it was, what changed in the design (or why
nothing did) and the test or run that covers it. Where the test does not exist
yet, the row says so. Rows DR-14 to DR-18 come from a second pass over the
fixed design, and rows DR-19 to DR-22 come from the protocol models in
``model/``. Rows from DR-23 on come from a review of later changes to the
move steps, the path search, completion writes, ``SQ_HEAD`` and the engine
request pool of sch_fau. Rows from DR-27 on come from a review of three later
changes: the table enable that fails on an unreadable stash line, the refusal
of host requests on lines the block owns, and the move-step revert of DR-22.
Row DR-38 comes from a unit test that poisons a buffer line inside a move
step, and row DR-39 from a top-level test that failed. Rows DR-46 to DR-50
come from a review of the release against the specification, the constraints
and the bound checkers.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR-1
     - A host FAA hits the copy of a key after the move's copy CAS and before
       its clear CAS, and a second FAA hits the source. Neither the clear nor
       an undo can succeed, so the key stays in two slots and one update is
       lost.
     - high
     - A move step is a single two-line request to sch_fau, reserved all or
       nothing. It checks the source and destination, copies, waits for the
       copy's write acknowledgment and then clears, so nothing lands between
       the two CASes. The undo branch was removed.
     - Protocol model (``make model``). sch_fau unit test ``fau_move_cas``
       (a host CAS between two move steps makes the next step fail with
       nothing written). Top-level tests ``top_path_host_free`` (host CAS,
       SWAP, FAA and stores on the free slot while the path's log write
       waits) and ``top_path_host_victim`` (changes of the victim's slot
       before the first step reads it, carried along or abandoning the path
       as the specification's move step rules give).
   * - DR-2
     - A lookup or insert chained behind an insert of the same key that goes
       to the stash reads a stash count taken at allocation. It returns
       NOT_FOUND for a present key or stashes the key twice.
     - high
     - sch_ctx keeps a live stash directory (valid bit and tag per entry). It
       is read when an operation leaves its same-key chain and is updated by
       the stash write before the next operation in the chain is released.
     - Top-level test ``top_path_stash_chain`` (lookup, insert, upsert,
       delete and a second insert of one key behind an insert that must go to
       the stash).
   * - DR-3
     - Pair reads whose lines fall in the same buffer sets take every way with
       their first fills. The second fills wait for ways that never free, and
       every context hangs.
     - high
     - A buffer way is reserved with each conflict-table entry, and a
       two-line request takes both entries and both ways in one cycle or
       takes nothing.
     - Pipeline model (``make model``). sch_fau unit test ``fau_set_pairs``
       (24 lines of one set, 96 pair reads, all answered).
   * - DR-4
     - A host READ2 waits for two free entries while engine single-line
       requests take each entry as it frees, so the READ2 starves.
     - medium
     - The oldest waiting two-line request claims entries and ways as they
       free until it holds both.
     - Pipeline model with endless sources and a wait bound, although
       turning the claim off starves no request at the sizes run. sch_fau
       unit test ``fau_read2_starve`` (worst READ2 161 cycles against a bound
       of 992).
   * - DR-5
     - The host adds to a key's value every four cycles, so an engine
       upsert's full-slot CAS fails every time. The upsert retries forever or
       stashes a second copy.
     - medium
     - Upsert and delete use a key-conditional update or clear in sch_fau,
       which compares only the key on inline tables. A present key never
       takes the search or stash branch. Pointer tables retry up to the limit
       and then complete with CONFLICT.
     - Top-level test ``top_path_upsert_hot`` (upsert, lookup and delete
       of a key under host FAA64 every four cycles, exact on an inline
       table, CONFLICT after the retry limit on a pointer table).
   * - DR-6
     - Queue 0's host stops reading completions. Its fetched commands cannot
       complete, they fill the fetch buffer, and every other queue stops.
     - high
     - A CQ slot is reserved when a command is fetched, a queue without a
       free CQ slot is skipped, and one queue holds at most half of the fetch
       buffer.
     - Top-level test ``top_cq_full`` (queue 0 has a CQ of four entries that
       the queue driver does not read and 12 lookups, while queues 1 to 15
       run 20 commands each: every command of the other queues completes,
       and queue 0's CQ holds at most three entries).
   * - DR-7
     - The fill for a move's clearing CAS returns SLVERR. MEM_ERROR does not
       say whether the clear happened, so the mover can leave the key in two
       slots. A copy whose write fails has the same problem.
     - high
     - Every sch_fau and far-atomic response says whether it was applied. A
       copy whose write fails is restored and the source is not cleared.
       Clearing-write failures follow DR-16.
     - Protocol model with injected SLVERR. sch_fau unit test
       ``fau_move_errors`` (SLVERR on the copying and on the clearing write).
       Top-level test ``top_path_move_errors`` (SLVERR on the copying write
       and the clearing write, poison on the victim's line at the search
       read). ``top_path_step_fills`` (SLVERR and poison on the refill of
       a step's source and destination lines after a table invalidate).
   * - DR-8
     - A reset between a move's copy and its clear leaves the key in two
       slots in card memory. A later delete removes one copy and the key
       comes back.
     - high
     - The clear is posted only after the copy is acknowledged, so card
       memory never lacks the key, and a write operation that finds two
       copies clears the extra one first. A per-step intent log was rejected
       at this point for its cost. DR-17 later added a per-path move log.
     - Protocol model with reset. Top-level test ``top_path_repair`` (reset
       with the clearing write of a step held, the dump with two identical
       copies, then upsert and delete of the key and the dump check).
   * - DR-9
     - A 16-command fetch buffer holds commands for a 126-cycle fetch, which
       limits lookups to about 51 M/s.
     - high
     - The fetch buffer holds at least 64 commands.
     - Lookup rate test ``top_perf_lookup`` and the lookup run of ``make perf``.
   * - DR-10
     - A lookup that misses on a table with a non-empty stash reads all eight
       stash lines, which limits lookups to about 80 M/s when misses are
       common.
     - high
     - The stash directory tags select the one stash line to read.
     - ``make perf PERF_RUNS=lookup PERF_ARGS="+MISS_PCT=50
       +STASH_KEYS=32"``, the lookup run with a full stash and half the
       lookups of absent keys.
   * - DR-11
     - A port carries one line per cycle for reads and writes together. With
       partial CQ writes its load reaches 94%, and the longer fill hold time
       drops the conflict-table ceiling below the lookup target.
     - medium
     - CQ entries are coalesced into full-line writes, the memory models
       serve one line per cycle per port, and a fill may hold its entry for
       about 145 cycles.
     - ``make perf PERF_RUNS=lookup``, which reports the lookup rate, the
       utilization of each port and the CQ lines per lookup.
   * - DR-12
     - A pair read needs two fill writes and one read-back of the buffer,
       1.125 accesses per cycle at the lookup target, which is more than a
       one-port macro gives.
     - medium
     - The buffer is banked with a fill-write queue per bank.
     - Lookup rate test ``top_perf_lookup``. sch_fau unit test
       ``fau_fill_bank`` (pair reads at a fixed latency of 120 whose fills
       return back to back into the first way of all 32 sets, into every way
       of one set, and beside a stream of ``CAS64`` on a resident line:
       exact data, and each pair read within 4L + 512 cycles).
   * - DR-13
     - Filling 2^20 buckets to 90% takes about 38 M cycles, more than CI can
       simulate.
     - high
     - ``make perf`` runs the full-size targets before a release, and CI
       runs short regression windows.
     - ``make perf`` (``dv/perf``), whose lookup, insert and load-factor
       runs have run at 2^20 buckets. CI runs the short windows of
       ``top_perf_lookup`` and ``top_perf_insert``.
   * - DR-14
     - CRC-32 is affine, so for keys of equal length the CRCs from two seeds
       differ by a constant. Every inline key then has the same bucket
       offset, and displacement never leaves a bucket pair.
     - high
     - The alternate bucket hashes the key after an AES S-box substitution
       of every byte, which breaks the affine relation.
     - ``model/loadfactor.py``: the two-seed rule sends about 11% of inserts
       to the stash at 93% load and the fixed rule none. sch_hash unit test
       ``hash_s1``: the key vectors of ``gen_hash_vectors.py``, whose ``h2``
       uses its own S-box checked against FIPS-197 values, at full rate and
       under back-pressure, and random keys of every length against
       ``sch_hash_ref_pkg``, with both buckets and the tag compared.
   * - DR-15
     - Busy resident lines keep both ways of a set pinned, and a request for
       another line of that set waits forever.
     - high
     - The oldest waiting request marks a victim line of the full set as
       draining. New requests to that line wait at allocation until it has no
       entry and no outstanding write, and then its way goes to the waiting
       request.
     - Pipeline model. With the drain off, engine reads of line A and
       two-line requests on lines A and B, two in flight per engine source,
       keep both ways of the set pinned and a host read of line C waits
       without end. With the drain on, it is allocated within 16 cycles.
       sch_fau unit test ``fau_set_pinned`` (worst wait 233 cycles against a
       bound of 1,744).
   * - DR-16
     - The clearing write of a move step returns SLVERR. The source copy
       stays in card memory, so a key deleted later from its new slot comes
       back when the source line is refilled.
     - high
     - sch_fau holds both lines and rewrites the source line up to three
       times. If every rewrite fails it writes the victim back to the source
       line and, once that write is acknowledged, clears and writes the
       destination, and answers MEM_ERROR not applied (DR-22). If the
       destination write fails, the error log records the lost clear. If the
       source write fails, the destination is not cleared and the step
       answers MEM_ERROR applied.
     - Protocol model with injected SLVERR. Top-level tests
       ``top_path_move_errors`` (one failed clearing write, four, and four
       with the revert's write failing too) and ``top_path_move_revert``.
   * - DR-17
     - A reset leaves two copies of a key, and a host update changes only one
       of them. A later lookup can return the stale copy.
     - high
     - Each path is written to a move-log line in card memory before its
       first step and marked invalid when it ends. Enabling a table clears
       the source of every logged step whose two slots hold identical
       content, before the table reports READY. Software must not touch a
       table's lines before READY.
     - Protocol model with reset. Top-level test ``top_reset`` (reset with
       inserts in flight, then enable and the memory dump check), and
       ``top_path_repair`` (repair of a cut step, a host CAS on the
       surviving copy after ``READY``, then lookup, upsert and delete).
   * - DR-18
     - A host store to a line that is poisoned in card memory is dropped with
       OKAY, and the line can never be repaired.
     - medium
     - A full-line store that misses allocates without a fill and clears the
       poison. A store that is not applied because of poison gets SLVERR.
     - sch_fau unit test ``fau_ecc`` (a full-line store to a line poisoned in
       card memory is applied; a partial store gets SLVERR). Top-level test
       ``top_path_poison_store`` (the same on a table's bucket line, with a
       load, a far atomic and a lookup).
   * - DR-19
     - The host CAS on a key's value is written to line A but not yet
       acknowledged. A move step copies the key from A to line B, and the
       copy is acknowledged first. A reset then leaves the new value in B and
       the old one in A. The repair ignores the pair because the copies
       differ, and a lookup can return either value.
     - high
     - A move step starts only when both of its lines have no outstanding
       write and are not dirty, so the copy in card memory matches the source
       (sch_fau scheduler).
     - Protocol model. Top-level test: host CAS on the victim with its write
       held back by the memory model, then a path that moves the victim, and
       a reset after the copy is acknowledged. After enable, the key must be
       in exactly one slot. Covered by ``top_path_repair_cas``, which resets
       while the host write is still held and the insert waits.
   * - DR-20
     - The clearing write of a move step fails, the source line is marked
       dirty, and the dirty-line rewrite lands while the step still holds
       the line. The next clear retry fails, the step reverts and clears the
       destination, and card memory no longer holds the key.
     - high
     - A dirty line is not rewritten while a move step holds it. The step
       writes its own lines, and the rewrite waits until the step has
       finished.
     - Protocol model (``DIRTY_REWRITE_ANYTIME`` set to true shows the
       failure). Top-level test ``top_path_move_errors``
       (``path_error_clear_revert``: SLVERR on the clearing write and on every
       retry of a move step, the key stays in card memory).
   * - DR-21
     - The move log of DR-17 is written by sch_mov, but sch_mov has no path
       that writes a line of card memory. sch_mem has write clients only for
       sch_fau and sch_cpl, and no engine opcode of sch_fau writes a whole
       line.
     - medium
     - sch_mov became a read and write client of sch_mem for its log lines.
     - Top-level tests: ``top_path_kicks`` checks the content of each log
       line, ``top_move_errors`` and ``top_log_abandon`` SLVERR on the log
       write, ``top_log_clear_error`` SLVERR on the write that clears
       ``VALID``, ``top_path_repair`` and ``top_path_repair_cas`` the repair
       of a duplicate copy after a reset, and ``top_reset`` the repair after
       a reset in mid-traffic. ``top_repair_acks`` covers a poisoned log read
       and a log line of another table during the repair,
       ``top_repair_errors`` a failed pair read and a failed clear of the
       repair, and ``top_repair_beside_path`` a path of table 0 that claims a
       log line while the enable of table 5 reads the log. The sch_mov proof
       leaves the log and the repair out, and sch_mov has no unit test.
   * - DR-22
     - A memory controller returns SLVERR on a clearing write of a move step
       but writes the line anyway. The retry fails the same way, so the step
       reverts and clears the destination, and card memory no longer holds
       the key.
     - high
     - The revert writes the victim back to its source line first and waits
       for that write's acknowledgment. Only when it succeeds does it clear
       the copy in the destination. If it fails, the step stays made, with
       the key in its destination, and answers MEM_ERROR applied. The
       specification no longer asks the memory controllers to answer SLVERR
       only for writes that changed nothing (sch_fau_dp_move,
       sch_fau_dp_op; checkers in ``sch_fau_move_checker.sv``).
     - Protocol model with ``SLVERR_MAY_APPLY=true`` (``REVERT_COPY_FIRST``
       set to true shows the failure). Top-level test
       ``top_path_move_revert``: the memory model writes and answers SLVERR
       on the copying write, on the clearing write and each rewrite, on the
       revert's write of the source (written or not) and on its write of the
       destination, with card memory watched every cycle, then the dump
       check and lookups, an upsert and deletes of the moved key. sch_fau
       unit test ``fau_move_errors`` (the same cases on one ``MOVE``).
   * - DR-23
     - A queue has an SQ of 16 slots and you write ``SQ_TAIL`` = 4. The
       block reads slots 0 to 3 and the memory model holds the read data for
       300 cycles. Read in that window, ``SQ_HEAD`` is 0 and
       ``Q_STATUS.INFLIGHT`` is 0, because both now count from a pointer
       that passes a command only once its lines have arrived. The
       specification said 4 and 4, since ``SQ_HEAD`` was the next slot the
       block would fetch and ``INFLIGHT`` counted fetched commands. The same
       lag hides commands whose reads are in flight from ``top_queue_share``,
       which counts the queue's share of the fetch buffer from ``SQ_HEAD``.
     - low
     - The specification now defines ``SQ_HEAD`` as the next slot whose
       command has not yet arrived in full, in SQ order, and ``INFLIGHT`` as
       the arrived commands not yet completed. ``top_queue_share`` now counts
       the queue's SQ line reads at the memory ports.
     - Top-level test ``top_sq_head_held`` (four commands with their SQ
       reads held, let go second first, and the first two waiting at a held
       record read: ``SQ_HEAD`` and ``INFLIGHT`` read exactly 3 and 0, 3 and
       0, 5 and 2, 5 and 0, then 7 and 0).
   * - DR-24
     - The far-atomic channel accepts a ``CAS64`` on line C, whose set has
       all eight ways held by busy lines, and in the next cycle a ``READ2`` of
       lines A and B in idle sets. The channel's requests arrive in the order
       it accepted them, so the ``READ2`` cannot arrive before the ``CAS64``.
       The table allows the ``CAS64`` 1,744 cycles at L = 120, so it can
       arrive about 1,600 cycles after acceptance, and the ``READ2`` then
       needs two fills. Its response comes after more than 1,700 cycles,
       although the table promised 992. An engine pair read behind an older engine
       request on a shared line in a full set has the same problem.
     - low
     - The specification now says that a request which must follow an
       earlier request still waiting (an earlier request of its channel, or
       an older engine request on one of its lines) adds that request's
       bound to its own.
     - Top-level test ``top_far_bound_chain`` (a ``CAS64`` to a set whose
       eight ways hold lines with four ``FAA64`` each waiting for their
       fills, and a ``READ2`` of two idle lines right behind it, at
       ``L`` = 120, also with host loads of those lines: exact responses, the ``CAS64`` within 1,744 cycles and
       the ``READ2`` within 1,744 + 992). Top-level test
       ``top_pair_bound_chain`` (a lookup whose bucket falls in such a set,
       and a second lookup sharing its other bucket, against the bound taken
       from an idle round).
   * - DR-25
     - A table has ``BUDGET`` = 16. Its descriptor row called the field the
       bucket reads that one search may make, but the path search counts
       only node reads and leaves out the two starting buckets. A search
       whose free bucket is its 16th node makes 18 reads and finds the path.
       A reference model written from the descriptor row stops at 16 reads
       and expects ``INSERTED_STASH``.
     - low
     - The descriptor row now says that ``BUDGET`` counts node reads, not
       the reads of the two starting buckets.
     - Top-level test ``top_budget_edge`` (quiet images whose free bucket is
       the 16th node read, and the 17th: ``INSERTED`` with 3 kicks at
       ``BUDGET`` = 16, ``INSERTED_STASH`` at 16 and ``INSERTED`` at 17, with
       exactly ``BUDGET`` + 2 bucket lines read).
   * - DR-26
     - An inline table of 2^16 buckets is filled from empty to 90% with kick
       limit 8 and budget 256 at a memory latency of 120 cycles. Every
       context is in use and the memory ports run at 0.30, because each of
       the eight mover slots holds a one-step path for about 575 cycles, and
       the fill reaches 33.7 M/s against the 40 M/s of the target.
     - high
     - sch_mov has 16 path slots and the move log 16 lines, and the mover
       slot index (``mslot``) is 4 bits wide, with 16 lock entries in the
       same-key CAM of sch_ctx. Each slot still runs its path as before, so
       the safety rules of the move steps are unchanged. Each path has its
       own log line, written and acknowledged before its first step, and the
       repair reads all 16 lines. ``MOVE_LOG_BASE`` is aligned to 1,024 bytes
       for the 16 lines. Sending the first ``RD1`` of a path with its log
       write was also built, and it passed the protocol model, but it raised
       the fill at 2^14 buckets only from 46.1 to 46.4 M/s. It was not kept,
       because it would leave no window in which a host change of the victim
       is carried along by the first step.
     - ``make perf PERF_LOG2=16 PERF_RUNS=insert``. Top-level tests
       ``top_path_crowd``, ``top_path_repair``, ``top_path_stress`` and
       ``top_reset``. The assertions ``a_wr_target``, ``a_lock_logged`` and
       ``a_move_logged`` of the sch_mov checker.
   * - DR-27
     - Queue 2 is disabled and idle, so the region check lets the host store
       part of CQ line 0 through the slave. The line write returns SLVERR.
       The store is answered SLVERR, applied, and the bucket buffer keeps the
       line dirty to write it again before it leaves the buffer. You then
       enable queue 2 and submit four commands. The engine writes their
       entries to CQ line 0 straight to card memory, and the buffer later
       writes its dirty copy over them. The four entries are lost and
       software waits for them without end. A partial store that is still
       waiting for its fill (up to 1,744 cycles in a fully held set) when you
       enable the queue can overwrite the entries in the same way with no
       error at all, when its fill returns the line as it was before the
       engine's write. The same sequence on a move log line before the first
       table enable loses the path record that the repair needs after a
       reset.
     - high
     - The write that starts a time of use (1 to ``Q_CTRL.ENABLE``, and the
       table enable that puts the move log in use) is answered only after
       every host transaction accepted before the region was refused has
       been answered, and after every buffer line of the region has been
       written and dropped. If such a
       write-back fails, the enable gets SLVERR, the queue or table stays
       disabled and ``SCH_ERR_LINE_LOST`` names the line ("Lines the block
       owns"). sch_reg_claim, sch_reg_queues, sch_reg_tables and the claim
       drain of sch_fau_maint.
     - Top-level tests ``top_claim_queue`` (CQ line store answered SLVERR with
       its rewrite held at the enable, the same with the rewrite failing,
       and a partial store waiting for its fill) and ``top_claim_log`` (move
       log line store answered SLVERR before the first table enable, then
       the path record checked with its clear held), ``top_claim_stream``
       and the unit test ``fau_claim_stream`` (claims under steady host
       traffic on other lines). The checker assertions
       ``a_queue_enable_claimed`` and ``a_log_claim_holds_enable`` of
       sch_reg, and ``a_claim_prior_answered`` and ``a_claim_bound`` of
       sch_fau.
   * - DR-28
     - Tables A and C both run inserts with paths, and a reset cuts a step
       of table A whose path is in log line 5, so key X is in two slots.
       After the reset you enable table C first and submit inserts to it.
       C's repair reads line 5, sees table A and leaves it. A path of C then
       takes mover slot 5 and writes its own path over line 5. When you
       enable A, no log line names the cut step and both copies stay. A host
       ``FAA64`` on one copy after ``READY`` is then missed by lookups that
       return the other copy, which is the failure of DR-17. Neither
       "Clock and reset" nor "Enable and disable" asks you to enable every
       table before commands run on any of them.
     - high
     - A rule on software in "Clock and reset": after a reset, every table that
       was enabled before it is enabled again, and each of these enables ends,
       before any command is submitted. "Move log and repair" says what
       breaking the rule does. The block does not check the rule, and the mask
       of log lines that the review proposed as the alternative was not built.
     - No test, because the rule binds software.
   * - DR-29
     - With a memory controller that may write a line and still answer
       SLVERR, a step's copying write returns SLVERR
       although card memory took it, and the write that restores the
       destination line fails the same way. Card memory holds the victim X
       in both slots, and the buffer holds it in the source only. The step
       answers ``MEM_ERROR``, the insert completes, its log line is cleared
       and the lock on X is released, all before the buffer writes the
       destination line again. A delete of X now clears the source and
       completes with ``DELETED``. A reset before the buffer's rewrite leaves
       X in the destination slot, so a key that software saw deleted is back
       after the enable, with no log line to repair it and the error record
       cleared by the reset. The revert whose source write fails (last case
       of "Move steps") leaves the same copy in the source slot. Without the
       delete, the two copies outlive the reset unrepaired, as the specification
       itself notes, and a host update of one copy gives the failure of
       DR-17. Every model run with ``SLVERR_MAY_APPLY`` sets ``RESETS`` = 0.
       With ``RESETS`` = 1 and ``ERRORS`` = 2 the protocol model fails its
       check "a second copy that no move log line covers" after 14 rules, on
       the copy and restore sequence above.
     - high
     - A step whose last write fails writes that line again, up to three
       times, before it answers, still holding both lines, so the path keeps
       its key lock and its log line until card memory holds one copy. If
       every rewrite fails, the error log records ``SCH_ERR_MOVE_CLEAR_LOST``
       with the line, the path leaves its log line valid, and the mover slot
       is parked until a repair of its table has read the line
       (sch_fau_dp_move, sch_mov_slot).
     - Protocol model run with ``RESETS=1``, ``ERRORS=2`` and
       ``SLVERR_MAY_APPLY=true`` in ``make model``, with only move-step writes
       failing and each write acknowledged as it lands, and the old order
       kept as a run that must fail (``RELEASE_BEFORE_REWRITE=true``). Top-level test
       ``top_step_fail_reset`` (the review's sequence with a delete of the
       key, and a reset after each kind of failed last write, each ending in
       the dump check). sch_fau unit test ``fau_move_errors`` and the
       assertions ``a_last_fail_waits`` and ``a_rewrite_answer`` of the move
       checker and ``a_kept_log_unwritten`` of the sch_mov checker.
   * - DR-30
     - Table T is the only enabled table, and an insert on it runs a path
       from log line 5. You disable T. ``MOVE_LOG_BASE`` then accepts a
       write, because no table is enabled, although the path still runs, and
       you move the log. A reset cuts a step of the path. After the reset you
       program ``MOVE_LOG_BASE`` with its value from before the reset, which
       is the new one, and the repair reads lines that do not hold the path,
       so the two copies stay (DR-17). In a second case the insert completes,
       and ``INFLIGHT`` reaches zero, once its last access to table lines is
       done, and nothing makes it wait for the write that clears ``VALID`` in
       line 5. If that write is issued after you have moved the log, given
       its old lines to a new table and zeroed them through the slave, it
       puts a non-empty slot into a bucket of that table.
     - high
     - ``MOVE_LOG_BASE`` gets SLVERR while any table is enabled, runs an enable or
       has commands in flight. A command that ran a path completes, and
       leaves the in-flight count, only once the write that clears its log
       line's ``VALID`` bit has been acknowledged, and the specification now
       says so under ``TABLE_STATUS.INFLIGHT``.
     - ``top_log_base_busy`` (SLVERR while enabled and after a disable with an
       insert in flight, OKAY once idle) and ``top_log_clear_held`` (the
       clear held in the memory model: ``INFLIGHT`` 1 and SLVERR, then OKAY
       after the release).
   * - DR-31
     - Queue 3 has 20 commands in flight. You write 0 to ``Q_CTRL.ENABLE``
       and then write ``CQ_BASE_LO``, which is accepted because only an
       enabled queue refuses base writes. The text says that the fetched
       commands run and their entries are written, but not whether to the old
       CQ or the new one. The region check uses the registers, so it now
       guards the new region while the engine may still write the old one
       directly, and host stores to the old CQ are accepted. A reference
       model cannot say where the 20 entries land.
     - medium
     - Writes to ``SQ_BASE``, ``CQ_BASE`` and ``Q_SIZE`` get SLVERR unless the queue is
       disabled and ``Q_STATUS.IDLE`` is set.
     - ``top_queue_base_busy`` (SLVERR while enabled and after the disable before
       IDLE, OKAY after IDLE, with all 20 entries checked).
   * - DR-32
     - You write 1 to ``ENABLE`` of table 7 and, while ``REPAIR`` is set,
       write 0. ``READY`` is clear, the in-flight count is zero and no flush
       runs, so the text accepts a descriptor write and a second write of 1,
       which starts a new repair and stash rebuild while the first may still
       run. Once ``ENABLE`` is clear the stash is out of use, so host stores
       to it are accepted while the rebuild reads it. Whether the disable
       stops the repair, waits for it or is refused is not given, so neither
       the RTL nor a reference model is fixed.
     - medium
     - A write of 0 to ``ENABLE``, and any descriptor write, gets SLVERR while the
       table's enable runs (``REPAIR`` set).
     - ``top_enable_running`` (stash line read held during the enable).
   * - DR-33
     - A pointer table has line 6 of its stash region poisoned. "Stash" says
       a pointer table uses lines 0 to 3, "Enable and disable" says that the
       enable reads "the table's stash lines", and "Lines the block owns"
       covers all eight. If the enable reads eight lines, the table fails with
       ``STASH_ERROR`` over a line that can hold no key, and if it reads four,
       it becomes ``READY``. A reference model can expect neither.
     - medium
     - The specification says that the enable of a pointer table reads stash
       lines 0 to 3 only, as the RTL does, and that an error on lines 4 to 7
       does not fail it.
     - Top-level test ``top_pointer_stash_lines`` (pointer table 1, poison on
       stash lines 2 and 6 and SLVERR on lines 4, 5 and 7: the enable fails
       with ``STASH_ERROR`` and one ``SCH_ERR_STASH_READ`` record for line 2,
       and once line 2 is written the next enable is ``READY``. Neither
       enable reads lines 4 to 7).
   * - DR-34
     - "Errors" now says that a failed write leaves its line
       unknown in card memory, but "Responses" still says that after
       ``SCH_ERR_LINE_LOST`` card memory keeps its older content, and
       "Clock and reset" still says that the repair removes every copy left
       by a cut step, which "Move log and repair" now contradicts. The dump
       script and the reference model cannot tell which content to expect
       for a lost line, nor whether a second copy after a reset is a fault.
     - medium
     - "Responses" now refers to "Errors", which says that after
       ``SCH_ERR_LINE_LOST`` the line leaves the buffer and card memory holds
       the line from before the first failed write or the data of one of the
       failed writes. "Clock and reset" now says that the repair removes the
       copy of a step cut while its path was logged, and not a copy left by a
       failed write, as "Move log and repair" does.
     - Top-level test ``top_line_lost`` (a store whose write and rewrite are
       each made or refused by the memory model, in all four combinations:
       card memory and a later load hold exactly the line the model took,
       within the set the reference model allows). ``top_path_repair`` and
       ``top_repair_acks`` for the repair of a cut step.
   * - DR-35
     - A queue's use ends when ``Q_STATUS.IDLE`` sets, that is, when its last
       CQ line write is acknowledged on a memory port. That is neither a
       register write nor a completion, because a command completes when its
       entry joins the CQ line. A host store accepted two cycles after that
       B response must therefore be served, although the check follows an
       internal event that a test cannot place in time. A table whose enable
       fails has the same gap, since the block clears ``ENABLE`` itself after
       its last stash read returns.
     - medium
     - The four-cycle window of "Lines the block owns" now also starts or ends
       when ``Q_STATUS.IDLE`` sets and when the block clears ``ENABLE`` after a failed
       enable.
     - Top-level test ``top_queue_idle_window`` (a disabled queue whose CQ
       line write is held refuses a store to its SQ, then stores one after
       another across the release are each either refused with card memory
       unchanged or served and in card memory, none is refused after one is
       served, and stores to the SQ and CQ eight cycles after ``IDLE`` is
       read are served). ``top_pointer_stash_lines`` (a store to a stash line
       refused while the enable runs, and served eight cycles after
       ``STASH_ERROR`` is read).
   * - DR-36
     - A reference model needs these outcomes, which the text leaves open:
       the beats and status of a ``READ2`` refused because one address lies
       in a region in use, whether a far atomic refused for a region is
       recorded as ``SCH_ERR_HOST_REGION`` (its row names host loads and
       stores only) and which address a ``READ2`` records, the encoding of
       the status in bits 10:8 of ``SCH_ERR_STASH_READ`` and
       ``SCH_ERR_SEARCH_READ`` (bits 7:3 of the tag are internal), the
       outcome of SLVERR on the write that clears a log line's ``VALID``
       bit, whether a path abandoned because its log write failed writes
       ``VALID`` zero (under the rule of DR-22, that write may have landed), and
       whether the repair's writes are acknowledged when ``READY`` or
       ``STASH_ERROR`` sets.
     - medium
     - The specification now gives each outcome. A request answered
       ``BAD_REQUEST``, ``READ2`` included, gets one beat with data zero, and
       no record, so no address is logged for it ("Status and applied
       flag"). Bits 10:8 of ``SCH_ERR_STASH_READ`` and ``SCH_ERR_SEARCH_READ``
       hold 2 for SLVERR and 3 for poison ("Error log"). SLVERR on the write
       that clears ``VALID`` is logged, changes no status and is not retried,
       and a path abandoned on a failed log write writes ``VALID`` zero
       ("Errors"). The repair's writes are acknowledged before ``READY`` or
       ``STASH_ERROR`` sets ("Move log and repair").
     - ``top_regions`` (refused ``READ2`` and far atomics, one beat each and
       no record). ``top_stash_slverr``, ``top_stash_poison`` and
       ``top_pointer_stash_lines`` (``SCH_ERR_STASH_READ``),
       ``top_search_read_error`` (``SCH_ERR_SEARCH_READ`` for SLVERR and
       poison on a node of the search). ``top_log_clear_error``,
       ``top_log_abandon`` and ``top_repair_acks`` (``READY`` held back while
       the repair's slot clear and then its ``VALID`` clear are held).
   * - DR-37
     - After a reset, the enable of a table fails with ``STASH_ERROR``, and
       "Enable and disable" tells you to write the stash line from the host
       before the next enable. "Clock and reset" forbids any host access to
       the table's lines until ``READY`` is set, which never happens first.
     - low
     - "Clock and reset" forbids host access to a table's lines until its first
       enable after the reset has ended with ``READY`` or ``STASH_ERROR``.
     - Top-level test ``top_pointer_stash_lines`` (the first enable after the
       reset fails on stash line 2, a full-line host store to that line is
       then served and in card memory, and the next enable is ``READY``).
   * - DR-38
     - A double-bit error hits the buffer copy of a line that a move step
       writes, and a later pass of the step reads it: the clear of a move
       within one line, the restore after a failed copy, the rewrite of a
       failed clear, the revert's source pass or the revert's write of the
       destination. The pass answered at once without its write, so card
       memory kept the victim in both slots. A poisoned line whose last write
       had failed was also written back whole on its way out of the buffer,
       with the flipped bits of the error.
     - high
     - A pass that finds its line poisoned writes only its own slot, from the
       victim or destination value the step carries, with the other byte
       strobes low, and the step goes on in its usual order. A poisoned
       source is cleared in place of the revert, and the step stays made. The
       step answers as without the poison, with ``OK`` turned into
       ``POISONED``. The write-back of a poisoned dirty line sets no byte
       strobe ("Uncorrectable errors in a move step", "Errors").
     - sch_fau unit tests ``fau_move_step_poison`` and
       ``fau_move_step_poison_copies`` (each of the five passes, then the
       two lines dropped and read again from card memory). Assertions in the
       datapath and move checkers (no buffer write of a poisoned line, only
       the step's slot posted, the answer's status). The write-back of a
       poisoned dirty line: ``fau_poison_wrback`` and ``top_move_poison_lost``
       (DR-41).
   * - DR-39
     - A move step loses its destination line (``SCH_ERR_MOVE_CLEAR_LOST``),
       and the write-back of that line fails too (``SCH_ERR_LINE_LOST``). The
       line stays resident in the bucket buffer, so a host load returns the
       buffer's content instead of card memory's, and the repair at the next
       enable reads the buffer, finds no second copy and leaves the victim in
       two slots of card memory.
     - high
     - A way whose write-back fails enters a lost state in which it serves no
       request and owes no write. Once no issued request can still write it,
       the line is filled again for the requests queued on it, or left
       absent. "Errors" now says what card memory holds and that a request
       accepted after the ``SCH_ERR_LINE_LOST`` record is served from card
       memory. The scheduler checker asserts that a lost way is not issued or
       written back before it is filled again.
     - Top-level tests ``top_move_clear_lost_kept`` (host load of the lost
       line equals card memory, and the repair leaves the victim once) and
       ``top_line_lost``. sch_fau unit test ``fau_lost_queue`` (a ``READ2``
       and a FAA wait on the line when its write-back fails, and the run
       prints whether they saw the buffer or a new fill).
   * - DR-40
     - A queue enable claims its rings while the error-log merge of sch_fau is
       busy with records of other sources. A line of the region is lost
       during the drain, and its ``SCH_ERR_LINE_LOST`` record waits in the
       merge past the fixed 15-cycle settle time of the claim. The enable is
       answered OKAY although a line of the region was lost.
     - high
     - The drain's own answer carries a lost flag, taken from the
       scheduler's record port before the merge, and the answer waits until
       the scheduler's record stages are empty. The settle count is gone.
       Both regions of a queue claim are drained in one request, so a loss in
       either region is in the answer ("Lines the block owns").
     - sch_fau unit test ``fau_claim_lost`` (every merge source busy, the
       lost flag exact for four claims). Top-level tests
       ``top_claim_busy_merge``, ``top_claim_held_responses`` and
       ``top_claim_later_held``. Assertions ``a_claim_lost_answered`` and
       ``a_claim_lost_before_answer`` of the claim checker.
   * - DR-41
     - A poisoned line whose last write failed is written back with no byte
       strobe. The change of the failed write is then lost, but the error log
       records only ``SCH_ERR_WRITE_SLVERR`` and ``SCH_ERR_ECC_UNCORR``, and
       no ``SCH_ERR_LINE_LOST``.
     - medium
     - The write-back with no strobe counts as a failed write, so the line is
       handled as a lost line: ``SCH_ERR_LINE_LOST`` is recorded and the line
       leaves the buffer ("Errors").
     - sch_fau unit test ``fau_poison_wrback`` (a store and a move step).
       Top-level test ``top_move_poison_lost`` (exact records, card memory
       and the memory dump check).
   * - DR-42
     - Engine requests k on line A, j on lines A and B, and s on line B are
       accepted in that order. s is picked in the cycle in which j is
       dropped from the first lookup stage, because k failed at its commit.
       s commits first, and line B queues s ahead of the older j.
     - high
     - An engine lookup is also dropped one cycle later when it depends on an
       engine lookup dropped in the cycle before, so s waits until j has
       committed. Found by the bounded check of the allocation-stage proof.
     - Proof task ``fau_alloc_prove`` (k-induction, after the fix; the
       bounded task that found it failed at step 10 before the fix).
       Assertion ``a_commit_in_order`` of the allocation checker in every
       unit and top-level test.
   * - DR-43
     - A far atomic on a line of a queue's ring is accepted before the
       region is refused and waits in the far queue. The queue enable drains
       the region and is answered OKAY, and the far atomic then brings the
       line into the bucket buffer. Once the queue is disabled, a host load
       of the line can return that copy instead of what the engine wrote.
     - low
     - No change to the block at first. The specification made it the
       user's duty to have every far request on the region answered before
       the enable. Fixed in the block since (DR-45).
     - ``fau_claim_far`` and ``top_far_claim`` (DR-45).
   * - DR-44
     - With 4 conflict-table entries, 2 kept for the host, a far ``READ2``
       of two new lines fails for general entries and takes the claim.
       Younger host loads, checked against every entry, and engine reads
       joining a line that has an entry keep at least one entry in use, so
       the ``READ2`` waits as long as that traffic lasts (9,702 cycles
       against the interface's 496). Found by the cover trace of the
       allocation-stage proof.
     - medium
     - While the claimant's pool has fewer free entries than it needs,
       every younger request is held back, joins included. While a claimant
       outside the host pool needs entries, a younger host single-line
       request counts against the general entries, and the claim withholds
       the claimant's whole need.
     - ``fau_small_claim_short`` (297 cycles after the fix, against 560
       at that size). Assertions
       ``a_claim_withheld`` and ``a_claim_short_no_join`` of the allocation
       checker. Proof tasks ``fau_alloc_prove`` and ``fau_alloc_cover``.
   * - DR-45
     - A far ``READ2`` and a ``CAS64`` on a line of a queue's ring are
       accepted before the queue enable and wait in the far request queue
       while the far responses are held. The enable drains the region and is
       answered, and the far requests then bring the line into the bucket
       buffer. After the queue is disabled, a host load of the line returns
       that stale copy instead of what the engine wrote to card memory.
     - high
     - A far request takes the claim epoch when it is accepted, in its far
       queue entry and then with its tag until the last beat of its answer
       has been taken. The claim waits until no host transaction and no far
       request of the old epoch is open ("Lines the block owns"). A far
       request accepted after the refusal is answered ``BAD_REQUEST``.
       sch_fau_far and sch_fau_maint.
     - Unit test ``fau_claim_far`` (the two far requests held behind their
       fills and in the far queue with their responses held, and one far
       request per claim at offsets from 6 cycles before the refusal to 33
       after it, with the claim sent 0, 5 or 16 cycles after the refusal).
       It failed on the earlier RTL with the claim answered first in both
       cases, and a host load returning the stale line in the second.
       Top-level test ``top_far_claim``. Assertions
       ``a_claim_prior_far_answered`` and ``a_claim_bound`` of
       ``sch_fau_claim_checker``. Proof task ``fau_front_far_prove`` (the
       far front-end's flag of an open request of the old epoch is exact).
   * - DR-46
     - Memory answers SLVERR to every write of the destination line of 16
       paths in turn, so each path ends with ``SCH_ERR_MOVE_CLEAR_LOST`` and
       keeps its log line for a repair. The next insert that needs a path
       waits for a free mover slot. The repair that frees the slots runs
       only at a table enable, and the enable is refused while that insert
       is in flight, so the command never completes until a reset.
     - high
     - While every mover slot is parked, sch_mov answers each path from the
       search at once, ``MEM_ERROR`` for a path found and no path otherwise,
       with nothing written ("Move log and repair"). The in-flight count
       then falls, and a disable and enable runs the repair.
     - Top-level tests ``top_mover_parked`` and ``top_log_full`` (both hung
       on the earlier RTL). Assertions ``a_path_parked``,
       ``a_ready_when_parked`` and ``a_bypass_bound`` of the sch_mov
       checker. Proof task ``mov_prove`` with parked slots.
   * - DR-47
     - The layout of each unit gives each side of a unit port a fifth of the
       period, assuming registered ports, but sch_ctx and sch_hash drove
       readies from their inputs and sch_mov its repair read address from
       the log base of sch_reg. A path from a register of sch_mov through
       sch_ctx and sch_hash back into sch_ctx was accepted in four pieces
       that add up to more than one period.
     - medium
     - No output of a unit depends on its inputs in the same cycle. sch_ctx
       and sch_hash take their readies from one-entry skid registers or
       from their own state, and the repair takes the log base with its
       request. The layout summary fails a unit with any timed path from an
       input port to an output port.
     - ``make pnr`` (no such path in any unit). Skid assertions of the
       sch_ctx and sch_hash checkers in every top-level test, and the
       sch_hash unit tests.
   * - DR-48
     - Each unit's ``rst_n`` comes from the synchronizer register in
       sch_top and releases every register of the unit on one edge, but the
       constraints made the port a false path, so recovery and removal were
       checked in no layout. Output hold checks used a positive minimum
       delay, which no output could fail.
     - medium
     - A unit's ``rst_n`` is timed with maximum and minimum input delays,
       and the layout summary reports and checks recovery and removal at
       both corners. Only sch_top keeps a false path, into the synchronizer.
       The minimum output delay is the negative of the neighbour's input
       minimum.
     - ``make pnr`` (recovery and removal met in every unit).
   * - DR-49
     - A legal host read of 256 beats of 4 bytes, answered with SLVERR, with
       loads behind it, trips the host answer-tail checker, whose bound
       allowed two beats for each transaction ahead. The host front-end
       proof had tied ``AWLEN`` to 0 and ``ARLEN`` to 0 or 1.
     - low
     - The checker and the specification count the beats ahead, and the
       proof takes any ``AxLEN``. The order checker's read bound had the
       same flaw and grows by the beats carried too.
     - ``fau_shape_burst`` and ``top_host_bad_long`` (both tripped the
       checkers on the earlier RTL). Proof task ``fau_front_host_prove``.
   * - DR-50
     - sch_top built with ``IL_BIT`` 41 reads ``PARAMS`` as 0x00001040
       while its memory ports interleave on bit 41, because the register
       unit kept its default parameter.
     - low
     - sch_top passes ``IL_BIT`` to the register unit.
     - ``top_params_il41`` (a second top-level bench at bit 41) and
       ``top_params_il``.
