Formal proofs
=============

Each proof is a SymbiYosys task on a harness module in ``formal/<unit>/``.
The harness instantiates the unit by its ports, drives every input from a
free top-level input, and constrains those inputs with assumptions taken from
the specification (``doc/interface.rst``) and the stream rules of
``doc/microarchitecture.rst``. Reset is held for the first two cycles and
released for good. The properties are immediate assertions in clocked
blocks, because the proof flow reads only immediate assertions and
single-expression ``assert property``. Reference counts that the rules need
are kept by the harness itself, from the handshakes at the ports and, where
a rule speaks of a fetch, a buffer entry or a path slot, from a few named
signals inside the unit.

A proof runs at a reduced size where the full size does not finish in time.
The unit's sizes are localparams of its definitions include, so the task's
``[files]`` section puts a copy with smaller sizes from ``formal/<unit>/`` in
place of the unit's include in the task's work folder, and the unit and the
harness both read the copy. ``formal/run.sh`` refuses to start when a copy
differs from the unit's include in anything but its title and the sizes it
names, so the copies follow every other change of the unit.

Every proof also has a cover task. It must reach each cover statement of its
harness, which shows that the assumptions leave the cases of the rules
reachable.

Running the proofs
------------------

``make formal`` runs every task of ``formal/proofs.list``, six at a time
(``FORMAL_JOBS``), prints one line per task as it ends, and then a summary with
each task's result, method and depth, engine and run time. A task passes
only when SymbiYosys reports ``PASS``. A failure, an ``UNKNOWN`` result, an
error, a missing tool or script, a cut-down include that no longer matches
its unit, and a task that runs past ``FORMAL_TIMEOUT`` seconds (3,600 from
the Makefile) all fail the target. A task marked with a leading ``!`` in the
list is a listed known issue: it runs, and its failure is reported without
failing the target. You can run some tasks by name, for example
``make formal PROOFS="qm_bmc qm_cover"``. Each task works in
``build/formal/<unit>_<task>/`` and writes its log to
``build/formal/<unit>_<task>.log``, where a failed assertion names its line
and the counterexample trace.

A ``bmc`` task is a bounded proof: no input sequence of up to the stated
number of cycles from reset breaks an assertion. A ``prove`` task is
unbounded, by k-induction of the stated depth: every assertion holds from
reset for that many cycles, and any run of that many cycles in which every
assertion holds, from any state, is followed by a cycle in which they hold
too. The induction proofs carry helper assertions that tie the state of the
unit to the harness's reference state, so that states which reset never
reaches cannot start a run. A ``prove`` task with the ``abc pdr`` engine
instead searches for an invariant itself, and the summary names it as
property-directed reachability.

sch_qm
------

The queue manager is proved with a command buffer of 8 entries and a queue
share of 4 (``formal/qm/sch_qm_defs.vh``), in place of 64 and 32. Every other
size is the unit's own. Two queues can be enabled, which is the smallest case
where one queue can hold its share of the buffer while the other competes for
the rest, and at 8 entries a queue reaches its share within the proof depth.
The command RAMs are replaced by the model in ``formal/common``, which keeps
bits 15:0 of each line (the opcode and flag bytes) and reads the other bits
as zero.

.. list-table:: Environment of the sch_qm proof
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Queue setup
     - Queues 0 and 1 only. SQ size 2^2 to 2^7, CQ size 2^2 to 2^6, both
       constant. SQ bases 0 and line 2^20. An enable rises once and stays
       set.
   * - SQ doorbell
     - Enabled queue only, a value inside the ring, and a tail that does not
       pass ``SQ_HEAD``.
   * - CQ doorbell
     - Enabled queue only, a value inside the ring, and it releases no more
       entries than have completed (done pulses and fetch-error entries).
   * - Line reads and responses
     - Free ready. A response carries the tag of a read that is in flight,
       with free data and free error code, in any order.
   * - Commands and fetch errors
     - Free ready on both.
   * - Done pulses
     - Only for a queue with a command handed to sch_ctx and not yet done.
   * - CQ write errors
     - None.

.. list-table:: Properties of the sch_qm proof
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Assertion
   * - Fetch size
     - A fetch takes at most four commands, stays inside its 512-byte region,
       takes no more commands than the doorbells have made available, and
       leaves the CQ entries that are reserved or not yet released at or
       below 2^c - 1.
   * - Buffer share
     - No queue holds more than its share of the buffer entries, counted
       from the entry allocations and releases.
   * - Fence
     - A command with the fence flag reaches sch_ctx only when every earlier
       command of its queue has its done pulse.
   * - Order
     - Commands of a queue reach sch_ctx in SQ order, so later commands start
       only after a fenced one.
   * - Handshakes
     - The line read, the command and the fetch error hold valid and their
       data until taken. No read reuses a tag in flight. A fetch error
       carries ``FETCH_ERROR``.

The ``bmc`` task checks every rule with both queues enabled to depth 20. The
``fence`` task checks every rule with queue 0 alone to depth 25, past cycle
24, where the cover task first reaches a fenced command that waits for a
completed one. With both queues the solver takes several minutes per cycle
beyond cycle 19, so the two-queue bound stays at 20. The ``prove`` task reads the harness with ``HOLD_ONLY`` defined, which keeps
the line read and command holds alone, and proves them for every depth. The
other rules are bounded: their induction needs the buffer's per-queue counts
tied to the harness counts, and no helper invariants for that have been
written.

sch_mov
-------

The mover is proved with two path slots (``formal/mov/sch_mov_defs.vh``) in
place of 16. The round-robin pickers of sch_mov search ``SCH_MOV_SLOTS``
positions from the last grant in a slot number of ``SCH_MOV_SLOT_W`` bits, so
they pick correctly only when ``SCH_MOV_SLOTS`` is 2 to the power
``SCH_MOV_SLOT_W``, and the copy sets the slot number to one bit. The mover
is proved against an abstract memory of four inline buckets of four slots,
at line addresses 0 to 3, and abstract neighbours that answer in any order of
cycles:

* The far-atomic unit takes one request at a time and answers it atomically
  when it responds, as early as the next cycle. ``RD1`` returns the line.
  ``CAS`` writes when the whole slot equals ``cmp``. ``MOVE`` copies the
  victim and clears the source when the source equals ``cmp`` and the
  destination key is zero, as "Move steps" of the specification describes,
  and answers ``CMP_FAIL`` otherwise. Any answer can instead be
  ``MEM_ERROR`` or ``POISONED`` with nothing written. A ``MEM_ERROR`` of a
  ``MOVE`` can also carry the flag of a lost line, which parks the slot.
* The hash returns, for each slot position, the other bucket of the key in
  that slot. The abstract pair of a key is bits 1:0 and 3:2 of the key, with
  an alternate equal to the primary remapped by flipping bit 0.
* Locks are granted or refused freely, one answer per request. Log writes are
  acknowledged with OK or SLVERR, one at a time.
* Another writer can change any slot that neither holds nor receives the
  tracked key, between engine answers, which covers host requests landing
  mid-path.

The search hands over paths with free nodes in the four buckets, up to
three moves long, at most two in the mover at a time, and with a new key
that is not the tracked one. A path can be stale or wrong, because the mover
must check each victim itself. The tracked slot content is constant, with a
key that is not zero, and the memory starts with it in exactly one slot of
one of its two buckets. Slot contents, the new key and the data of other
writers are limited to key bits 7:0 and value bits 71:64, which still tells
every key and value apart and keeps the solver fast. Every other slot starts
with any content whose key is not the tracked one.

.. list-table:: Properties of the sch_mov proof
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Assertion
   * - Never absent
     - The tracked key is in at least one slot in every cycle.
   * - One slot when quiet
     - With no engine request in flight, the tracked key is in exactly one
       slot.
   * - Placement
     - Every slot that holds the tracked key is in one of its two buckets
       and holds the whole tracked content.
   * - Requests
     - Only ``RD1``, ``CAS`` and ``MOVE`` are sent for a path, on inline
       slots inside the four buckets.
   * - Parked answer
     - A path taken while both slots are parked starts no slot. It is
       answered ``SCH_MOV_MEM_ERROR`` when ``found`` is set and
       ``SCH_MOV_NO_PATH`` when it is clear, with ``kicks`` 0, two cycles
       after it was taken if the result port is free in the cycle between.
       The path port is ready with no idle slot only while both slots are
       parked and no such answer is held.

The ``prove`` task proves these by k-induction of depth 2. An assertion in a
clocked block checks the values of the cycle before, so depth 2 is the first
at which the induction step can assume the helper assertions. The helper
assertions are:

* The tracked key is never in two slots, the repair engine stays idle, and
  reset is never entered again once it has been left.
* A ``CAS`` of a path, in the request register or in the abstract engine,
  compares against an empty slot and writes a new key that is not the
  tracked one.
* A ``MOVE`` whose victim key is the tracked key, in the request register,
  in the abstract engine, or in a path slot between its hash answer and its
  move request, names the other bucket of that key as its destination.
* A hash request of a path slot, in the request register or in the abstract
  hash unit, carries a tag that names a slot, the slot's source bucket and its
  victim, and the slot waits for its answer. The two never hold the same
  tag.
* Every busy path slot has an inline table at base 0, buckets and slot
  indices inside the abstract memory, and a new key that is not the tracked
  one.

The cover task reads the harness with ``QUICK_PATH`` defined, under which
every neighbour answers as soon as it can and without a fault, and a path
has at most one move. It must reach a move of the tracked key and a path
that finishes with ``DONE``. The assertions are proved without those
limits.

The cut leaves out paths of four to eight moves, more than two paths at a
time, pointer tables, keys and values beyond the bits named above, the
move-log repair at table enable and resets in mid-run. A parked slot
therefore stays parked to the end of a trace.

sch_fau
-------

The far-atomic unit is proved with 8 buffer lines in 2 sets of 4 ways, 4
conflict-table entries of which 2 are kept for the host, 8 far tags, 4 host
response slots, 8 request IDs, 4 engine response beats and 2 move contexts.
The line, set and conflict-table sizes are the unit's smallest, and the
request IDs and engine response beats are cut from the 16 of the unit bench
to shrink the request store and the engine response buffer. The proof script
gives the unit these sizes with ``chparam``, and the harness
(``formal/fau/sch_fau_formal.sv``) declares the same values, which it needs
for its own port widths. If you change one, you must change the other.

The unit is read by the Verilog frontend of Yosys, and only the harness by
the SystemVerilog frontend. The SystemVerilog frontend makes one net for a
function argument and shares it between every call, so the round-robin helper
that ``sch_fau_alloc_in`` calls from two processes gets conflicting drivers
and a wrong model. The harness therefore cannot name nets inside the unit.
It declares undriven probe wires instead, and the proof script ties them to
the unit's allocation, issue and release streams with ``connect`` after
flattening.

Abstract datapath
~~~~~~~~~~~~~~~~~

The rules are about allocation, queues, issue and release, and the only
results of the datapath that the control logic reads are the outcome of a
compare and the ECC check of a buffer read. The proof script therefore makes
these signals free inputs with ``cutpoint``:

.. list-table:: Cut points of the sch_fau proof
   :header-rows: 1
   :widths: 40 60

   * - Signal
     - Contract assumed by the harness
   * - ``u_dp.u_op.key_equal``, ``u_dp.u_op.slot_equal``
     - none, so a compare can match or fail in every cycle, and a slot can
       even match where its key does not
   * - ``u_dp.u_op.dest_empty``
     - none
   * - ``u_dp.s1_word_corrected``, ``u_dp.s1_word_uncorrectable``
     - both are zero, because no ECC error is injected and the buffer reads
       back what it wrote

With these cut, no data bit can reach a property. The script then keeps only
the input cone of the properties and assumptions, bit by bit, and removes
everything else: the buffer RAMs and their fill queues, the ECC encoders and
decoders, the 512-bit line, store and response data, the compare and swap
operands, and the slot copies of the move contexts. This removal is exact,
because it drops only logic that no property reads. With the 16 request IDs
and engine response beats of the unit bench, it cut the model from 72,900
flip-flop bits to about 12,300.

The proof therefore holds for every datapath that keeps the contract above,
whatever values it computes. The contract of the ECC results is checked in
every simulation by ``a_ecc_clean`` of ``sch_fau_order_checker``: the unit
reports no ECC correction or error unless an error has been injected since
reset. The proof says nothing about the values a request writes or returns,
which the unit and top-level tests check against the reference model.

Environment
~~~~~~~~~~~

Every request source is a register that takes a free request whenever it is
empty or its request is taken, so valid and the payload hold until ready.
The requests use eight line addresses, six of them in set 0 and two in
set 1, so that one set can be fully held and must be drained.

.. list-table:: Environment of the sch_fau proof
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Host AXI
     - IDs 0 and 1. ``AWLEN`` 0 with ``WLAST`` set, ``ARLEN`` 0 or 1,
       ``AxSIZE`` 6 or 5 (a bad shape). W beats come freely, before or after
       their AW. ``WSTRB`` is all ones, all zeros, or either half, because a
       full store skips the fill.
   * - Far-atomic channel
     - Tags 0 to 7, reused freely. Any opcode, including 5 to 7. ``addr0``
       takes any 8-byte word of its line and may be odd, ``addr1`` is line
       aligned.
   * - Engine clients
     - Opcodes ``RD1`` to ``MOVE``, tags 0 to 3, none reused while in
       flight, any slot and width.
   * - Response ready (host, far, engine)
     - Free.
   * - Memory reads and writes
     - An abstract memory with four read and four write slots. It takes a
       request while a slot is free and answers any waiting request, one
       per cycle, with the tag it was given and a free status (OKAY, SLVERR,
       or poison for reads).
   * - Registers and maintenance
     - No queue or table in use, so no region refuses a request. No
       maintenance request and no ECC injection.
   * - Reset
     - Held for the first two cycles only.

The proof leaves out refused requests in block-owned regions, maintenance
sweeps, ECC errors, host bursts with more than one W beat, more than two host
IDs or four engine tags per client, and resets in mid-run.

Properties
~~~~~~~~~~

.. list-table:: Properties of the sch_fau proof
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Assertion
   * - Line ownership and order
     - A request is issued to the datapath (``WRBACK`` aside) only when it
       is the oldest request allocated on each of its lines that has not
       yet left that line's queue, and no ``MOVE`` issued on those lines is
       waiting for its release. The harness checks this for one line,
       chosen freely at reset, so it holds for every line. Requests that
       arrive in one cycle are ordered by ``sch_fau_alloc_valid``.
   * - Move release
     - A release names the running ``MOVE`` at the head of the watched line,
       if any move on that line is running.
   * - Answered once
     - A far response beat only for a tag with an open request (a reused tag
       counts once more), an R beat or a B response only for an ID with an
       open read or write, and an engine response only for an open tag of
       its client. The last beat closes the request.
   * - Tag reuse
     - Once a request that reuses a far tag in flight is accepted, the
       channel accepts no other request until the earlier request with that
       tag has been answered.
   * - Progress
     - One far request, one host read and one engine request, each chosen
       freely as it is accepted, are answered within 6L + 4 ``LINES`` cycles
       for each request open in their channel at acceptance, itself
       included. The bound applies only while the memory has answered every
       request within ``L`` cycles of taking it, without an error, and no
       response was held.

The progress bound is the specification's bound for a request whose set is
fully held, the largest of its three rows, with ``LINES`` = 8 and the
abstract memory's latency ``L`` = 2: 6 x 2 + 4 x 8 = 44 cycles for a request
that waits for no earlier one. The abstract memory may answer in fewer than
``L`` cycles, and the bound is checked in those runs too.

The ``bmc`` task checks every rule but progress to depth 16, reading the
harness with ``NO_PROGRESS`` defined. Depth 16 leaves 14 cycles after reset,
which is shorter than the life of most requests. In a trace of the cover
task, requests accepted at cycles 3 and 4 reach the conflict table at cycle
10, a read is answered with an error at cycle 9, and a request is first
issued behind another on one line at cycle 15. The first answer with
``OKAY`` that the cover task reached came at cycle 27. Within this bound the
task therefore checks "Answered once" only for answers that come early, such
as errors. The ``prove`` task gives the same rules to ``abc pdr`` for an
unbounded proof. The ``live`` task checks every rule, progress included, to
depth 52, past the bound of a request accepted right after reset.

The cover task reads the harness with ``QUICK_COVER`` defined, under which
every response is taken at once, the memory answers as soon as it can and
without an error, requests come from one source chosen at reset (the host,
the far channel or one engine client), at most one new request starts in a
cycle, and none starts while two are open. A cover reached under these
limits is reachable in the full environment too. The assertions are checked
without them.

sch_fau datapath and front-ends
-------------------------------

The datapath (``sch_fau_dp`` with ``sch_fau_dp_commit``) and the three
front-ends (``sch_fau_host``, ``sch_fau_far``, ``sch_fau_eng``) are proved on
their own, with the allocation stage and the scheduler replaced by free
inputs. The harnesses are in ``formal/fau_front/``, one per part, and the
tasks are those of ``formal/fau_front/sch_fau_front.sby``. The sizes are
those of the sch_fau proof: 8 far tags, 4 host slots, 4 engine response
beats, 8 buffer lines in sets of 4 ways, 8 request IDs and 2 move contexts.

Each front-end harness drives the unit's port with requests that hold until
taken, takes the unified requests (``sch_fau_*_ureq``) with a free ready, and
answers them on the unified response port (``sch_fau_ursp``) in any order
and at any time, as the cut rules below allow. The datapath harness issues
requests with a free valid, gives fills at any time, and answers its line
writes from an abstract card memory.

Environment
~~~~~~~~~~~

.. list-table:: Environment of the datapath and front-end proofs
   :header-rows: 1
   :widths: 25 75

   * - Input
     - Assumption
   * - Far-atomic channel
     - Tags 0 to 7, reused freely. Any opcode, ``addr0`` in any word of four
       lines and odd or even, ``addr1`` line aligned.
   * - Host AXI
     - IDs 0 and 1. Any ``AWLEN`` and ``ARLEN`` (0 to 255), ``AxSIZE`` 6 or
       5 (a bad shape). W beats come freely, with full or empty strobes.
   * - Engine clients
     - Opcodes ``RD1`` to ``MOVE``, tags 0 to 3, none reused in flight.
   * - Response ready (host, far, engine ports)
     - Free.
   * - Unified request ready
     - Free.
   * - Unified responses to a front-end
     - Free in time, under the cut rules. The host harness marks the
       answer of one watched transaction (bit 0 of read data, or
       ``MEM_ERROR`` for a store) and, while it watches a store, gives the
       other stores ``OK``.
   * - Scheduler issue
     - Free in time, under the cut rules. Source and request ID 0 to 3 per
       source, so 12 requests can be open. Operands, store data and fill
       data are zero, because no property reads them.
   * - Fills
     - Any way at any time.
   * - Card memory writes
     - Taken with a free ready while one of four places is free, answered
       in order within ``L`` = 2 cycles with ``OKAY`` or ``SLVERR``.
   * - Registers and maintenance
     - No queue or table in use, no maintenance, no ECC injection.
   * - Claim epoch
     - The far harness inverts it at free times, but only while no far
       request of the old epoch is open at the port, as the maintenance
       sequencer inverts it only after the previous claim's wait. The host
       harness ties it to zero.

The datapath's compare and ECC results are cut free as in the sch_fau
proof, with the same ECC-clean contract. The bank read data is cut free as
well, because no property reads line data. The banks and their ECC logic then
leave the datapath model before it is split into bits.

Properties
~~~~~~~~~~

.. list-table:: Properties of the datapath and front-end proofs
   :header-rows: 1
   :widths: 25 75

   * - Rule
     - Assertion
   * - Far answered once
     - A response beat carries a tag with an accepted, unanswered request.
       A ``READ2`` of good shape is answered in two beats with no other
       beat between them, ``far_rsp_last`` on the second. Every other
       request, a refused ``READ2`` included, gets one beat with
       ``far_rsp_last``. A reused tag counts once for each request, and the
       earlier request is answered first.
   * - Far claim epoch flag
     - The front-end's flag of an open far request of the old claim epoch
       (``sch_fau_far_prior_open``), which a region claim waits on, is set
       exactly while a request accepted before the last epoch change has
       not had its last beat taken at the port.
   * - Far tag reuse
     - Once a request that reuses a tag in flight is accepted, the channel
       accepts no other request until the earlier one is answered.
   * - Host answered once and in order
     - An R beat or a B response only for an ID with an open read or write,
       with ``RLAST`` on the last beat the transaction asked for. A watched
       transaction, chosen freely at acceptance, is answered only after
       every earlier transaction of its ID and direction, with its own
       answer.
   * - Engine answered once
     - A response only for an open tag of its client, on the client's own
       port (reads of the context client on the compare port), with
       ``RD2`` in two beats and every other opcode in one.
   * - Front-end tail bound
     - Counted in cycles in which the response register is not held: a
       far tag is answered within 2 ``FAR_TAGS`` + 2 = 18 cycles of its
       last datapath beat, and an engine request within
       ``ENG_RSP_BEATS`` + 4 = 8 cycles of its last datapath beat. A host
       transaction is answered within 2 cycles plus one for each beat that
       its channel sends first for another transaction, counted from its
       datapath answer once every earlier transaction of its ID and
       direction is answered, and at most ``HOST_SLOTS`` - 1 = 3
       transactions go first.
   * - Datapath answered once
     - A unified response beat names an issued, unanswered source and
       request ID. ``READ2`` and ``RD2`` are answered in two beats with
       ``last`` on the second, every other request but ``WRBACK`` in one. A
       ``MOVE`` is answered only once its release has been sent.

The harnesses also assert the rules that the neighbour proofs assume of
these parts, listed with the cuts below.

Cuts
~~~~

Every assumption at a cut is labelled ``// cut <from>-><to>: <rule>`` in its
harness. The table gives each with the proof that asserts it and the
simulation assertion that checks it in every sch_fau test. The scheduler's
rules are asserted by a bounded task only, for 22 cycles after reset in the
environment of its cover task (sch_fau scheduler, Method).

.. list-table:: Cut rules of the datapath and front-end proofs
   :header-rows: 1
   :widths: 40 30 30

   * - Assumption
     - Asserted by
     - Simulation
   * - dp->far, dp->host, dp->eng: an answer only for a request ID sent on
       the unified request port and still open
     - ``fau_front_dp_*`` (an answer names an issued open request), with
       the issue rules of the allocation and scheduler proofs
     - ``a_rsp_owned``, ``a_ureq_fresh``
   * - dp->far, dp->eng: a two-beat request gets two beats with ``last`` on
       the second, any other request one beat with ``last``
     - ``fau_front_dp_*``
     - ``a_rsp_beats``
   * - host,far,eng->dp: answers are taken from the cycle after reset ends
     - ``fau_front_far_prove``, ``fau_front_host_*``, ``fau_front_eng_*``
     - ``a_rsp_ready``
   * - sched->dp: an issued request names a source and request ID that are
       not open, with an opcode of its source
     - ``fau_sched_bmc`` to depth 22 (a request ID is issued once),
       ``fau_alloc`` (the request store) and the front-end tasks (a request
       ID is sent again only after its answer)
     - ``a_exec_unique``, ``a_ureq_fresh``
   * - sched->dp: a ``MOVE`` takes a request ID that no ``MOVE`` waiting for
       its release holds
     - ``fau_sched_bmc`` to depth 22 (an issued request ID is live and not
       yet issued)
     - ``a_alloc_fresh``, ``a_release_move``
   * - sched->dp: a pair names two ways, and a fill error is ``OK``,
       ``SLVERR`` or poison
     - ``fau_sched_bmc`` to depth 22, whose card memory answers every fill
       with ``OK``, so only the pair rule is put to the test
     - none
   * - far->maint: the claim's far wait reads a flag that is set exactly
       while a far request of the old epoch is open (the harness changes the
       epoch as the maintenance sequencer does)
     - ``fau_front_far_prove`` (the flag). The sequencer's wait on the flag
       is not proved, because no proof makes a maintenance request.
     - ``a_claim_prior_far_answered``, ``a_claim_bound`` and
       ``a_claim_one`` of ``sch_fau_claim_checker``

The rules these proofs assert for their neighbours are: a unified request
holds until taken, carries its own source, sets the pair flag only for two
different lines and names a request ID that is not open (front-ends to the
allocation stage, and for the far-atomic channel also that a single-line
request names its line in both line fields), a release names an issued ``MOVE`` that waits for it,
an acknowledgment follows a post of its way and a fill completion a fill of
its way (datapath to scheduler, ``a_release_waiting``, ``a_wrack_posted``,
``a_fill_done_filled``). The tail bounds are also ``a_far_tail_bound``,
``a_eng_tail_bound`` and ``a_host_tail_bound``.

Method and results
~~~~~~~~~~~~~~~~~~

The far-atomic front-end is proved by k-induction of depth 4. Its helper
assertions tie the request queue (pointers, count, the tag, shape and opcode
of each entry, the reuse hold), the per-tag state (busy, done, beat, last
flag of the first beat, two-beat and refused flags) and the response register
to the harness's open counts per tag and its record of the unified port.
They also tie the claim epoch of each queue entry and busy tag to the
epoch that the harness recorded at acceptance, and assert that no entry of
the old epoch waits behind one of the new. The
tail bound is carried by the round-robin pointer: a done tag has at most two
beats to wait for each tag ahead of it in the pick order.

The host front-end is proved by k-induction of depth 3. Its helper
assertions tie the address queues (pointers, counts, and the ID, length and
shape of each entry), the slot table (busy, done, direction, refusal, ID,
length and response of each slot), the older-ID masks, the read data store
and the response registers to the harness's open counts and read lengths
per ID. Every two busy slots of one ID and direction are ordered by their
masks, and the masks are transitive. A slot's place among the open
transactions of its ID is then the number of bits set in its mask, plus one
while a last beat of that ID waits in the response register. The beats left
of a read burst under way and the beats that the harness has seen taken of
it add up to its slot's ``ARLEN``, and the W beats dropped for a refused
store stay within its ``AWLEN`` + 1. The harness
follows the watched transaction from its queue entry to its slot and on to
the response register, and only that slot holds the marked read data. An
earlier induction of depth 8 without helper assertions failed on
unreachable slot states.

The engine front-end is proved by k-induction of depth 3. Its helper
assertions tie the client queues, the response buffer, its skid and the
reservation count to the harness. They also assert that each queued
request carries the read flag and the distinct-line flag of its own fields,
that the reservation count is at most four above the number of two-beat
answers in progress, and that at most four beats wait behind the response
register. Two earlier inductions failed, one at depth 8 without helpers and
one at depth 4 with the helpers of the queues, buffer, skid and reservation
count, where the step failed on the tail bound.

The datapath is proved by k-induction of depth 2 (``fau_front_dp_prove``).
Its helper assertions are compiled in with ``DP_INDUCTION``. The harness
reads the datapath state through probes that the proof script ties to the
datapath's nets, and the script stops if a net is then undriven or doubly
driven (``check -assert``). The helpers count, for each source and request
ID, the places that still owe the request something, and tie the count to
the harness's record of open requests:

* An answer token is held by the response register, an entry of the
  response queue, stage 3, stage 2, stage 1 or the issue register (two
  tokens for a two-pass request before its first pass). A two-beat request
  holds two tokens until its first beat, and the token of its first beat
  comes first. Any other open request holds one, on this path or as a busy
  entry of the acknowledgment table.
* A ``MOVE`` holds one token in the issue register, a stage, stage 3 (a
  release or a context allocation) or its move context until its release
  is sent, and its answer token after that.
* A busy move context has exactly one step in flight: waiting to be
  injected, in the issue register or a stage, or in the acknowledgment
  table. A free context has none.
* The acknowledgment IDs in use are exactly those held by the post queue,
  card memory and the acknowledgment stage, at most 12, so no ID above 12
  is used. The next ID is the lowest free one, and the acknowledgment stage
  holds the fields of its table entry.
* The counts and pointers of the response, post and fill queues, the
  credits of the response queue, post queue and move contexts, the harness's
  post and fill counts per way, and the pairing of a first pass with the
  second pass behind it are tied to the same places. In the first cycle
  after reset the datapath is empty.

Five inductions failed before this one. Depth 12 without helpers failed at
once on the fill and post counts. At depth 2 with helpers, two runs failed
on the token counts of a request while those counts were 3 bits wide and
could wrap. Two more failed on the answer tokens of a ``MOVE``, because a
release in stage 3 could carry a first-pass flag into the response queue.
A helper now ties that flag to the release. The bounded task
(``fau_front_dp_bmc``, depth 22) ran for 3,600 s beside the induction
attempts, held every assertion through step 18 and was still checking step
19 at the limit. It is no longer in ``formal/proofs.list``.

The host and engine tail bounds are proved by the same inductions. For the
host, the harness counts the unheld cycles of the watched transaction's wait
in which its channel picks no beat of another transaction, and the
transactions that go first. Once the pick sees the watched slot, every
unheld cycle picks a beat, of a burst under way, of another slot or its own.
The pick works on the previous cycle's ready slots, so one cycle can pass
before the watched slot is seen, and the second is its own pick. The count
of transactions that go first, plus the slots between the round-robin
pointer and the watched slot, stays at most ``HOST_SLOTS`` - 1, and a burst
under way when the wait starts counts as one of them. The cover task
reaches a wait of exactly 2 such cycles. The induction fails, as it should,
with a bound of 1 cycle, with the pick changed to a fixed priority, and with
a read's first beat taken as its last whenever bit 0 of its ``ARLEN`` is 0,
a fault that the proof with ``ARLEN`` 0 or 1 could not see. For the
engine, a beat behind the response register waits at most the larger of
two counts, the beats ahead of it and the moves it still has to make (buffer
to read register, read register to skid, skid to response register),
because every unheld cycle moves the whole pipe by one.

The datapath task checks no progress bound. Its answer time depends on the
move contexts and the acknowledgment path. Under the bound conditions of the
specification (card memory answers without errors, response channels never
held) a ``MOVE`` takes two write round trips after its own pass, and every
other request at most one, each behind at most the 7 posts of the post
queue. No ranking invariant for these waits has been written, so no bound
is proved, and the unit's bound is not yet the sum of proved part bounds.
The front-end tail bounds above are the front-end share of it.

The cover tasks reach every cover statement. The datapath cover reads the
harness with ``QUICK_COVER`` defined, under which one request is open at a
time and card memory answers at once without an error. It reaches a request
answered after a fill at cycle 10, a two-beat answer at 11, an acknowledged
host store at 12 and a ``MOVE`` answered ``OK`` at 20.

The table gives the runs of ``make formal PROOFS=<task> FORMAL_JOBS=1``,
one task at a time beside one other proof of this section and the jobs of
other users of the machine, so the run times vary from run to run. The
datapath runs were made at a load average of 12 to 35. Building the
datapath model takes about 200 s of the cover run and 200 to 290 s of the
induction. The host and
engine rows give the load average of the eight cores beside the run time.
The host and engine tasks write each trace as a witness file (``.yw``) and
no VCD, because a VCD of their 512-bit data took minutes per trace. With
VCDs the host cover took 230 s and the engine cover 1,165 s.

.. list-table::
   :header-rows: 1
   :widths: 22 12 42 12 12

   * - Task
     - Result
     - Method
     - Engine
     - Run time
   * - ``fau_front_far_prove``
     - PASS
     - unbounded, k-induction of depth 4
     - smtbmc bitwuzla
     - 50 s
   * - ``fau_front_far_cover``
     - PASS
     - every cover reached: a reused tag accepted at cycle 5, a one-beat
       answer ``OK`` at 10 and a two-beat ``READ2`` at 12
     - smtbmc bitwuzla
     - 258 s
   * - ``fau_front_host_prove``
     - PASS
     - unbounded, k-induction of depth 3
     - smtbmc bitwuzla
     - 52 s (load 7)
   * - ``fau_front_host_cover``
     - PASS
     - every cover reached at cycle 11: a three-beat read, a watched store,
       a watched read answered while another read of its ID is open, a
       watched read waiting while a read of the other ID sends its third
       beat, and an answer after a wait of exactly 2 cycles
     - smtbmc bitwuzla
     - 23 s (load 7)
   * - ``fau_front_eng_prove``
     - PASS
     - unbounded, k-induction of depth 3
     - smtbmc bitwuzla
     - 142 s (load 25)
   * - ``fau_front_eng_cover``
     - PASS
     - every cover reached: answers on the ``ctx``, ``bfs`` and ``mov``
       ports at cycle 9, and a two-beat answer on the ``cmp`` port at 10
     - smtbmc bitwuzla
     - 242 s (load 30)
   * - ``fau_front_dp_prove``
     - PASS
     - unbounded, k-induction of depth 2
     - smtbmc bitwuzla
     - 540 s
   * - ``fau_front_dp_cover``
     - PASS
     - every cover reached, with ``QUICK_COVER``
     - smtbmc bitwuzla
     - 293 s

The two far rows were run before the harness drove the claim epoch. Run
again on the current harness (``make formal PROOFS="fau_front_far_prove
fau_front_far_cover" FORMAL_JOBS=1``, load average 22 to 29), the
induction passed in 32 s and the cover task in 123 s. The cover reached its
earlier covers at the same cycles, and at cycle 8 the answer of a reused
tag while a request of the old epoch is still open.

sch_fau allocation stage
------------------------

The allocation stage is proved on its own, with its neighbours replaced by
free inputs under the rules that their own proofs assert. The harness
(``formal/fau_alloc/sch_fau_alloc_formal.sv``) connects ``sch_fau_alloc_in``
(with ``sch_fau_alloc_pool``) and ``sch_fau_alloc`` (with
``sch_fau_alloc_lct`` and ``sch_fau_alloc_age``) as ``sch_fau`` does, at 4
conflict-table entries of which 2 are kept for the host, 8 buffer lines in 2
sets of 4 ways and 8 request IDs. The far tags do not reach this stage, so
``FAR_TAGS`` has no effect here. The proof script sets these sizes with
``chparam``, and the harness declares the same values.

The parts are read by the Verilog frontend and the harness by the
SystemVerilog frontend, as in the sch_fau proof. The harness reads the
state it needs inside the parts (the tag banks, table counts, claim, age
rows, slot rings, engine pool and free list, and the commit stage's lookup
results, the commit records and the flags kept from the cycle before)
through undriven probe wires,
which the script ties to the parts' nets with ``connect -nounset -set``
after flattening. A renamed net stops the script.

Environment
~~~~~~~~~~~

Every front-end request is a register that takes a free request whenever it
is empty or taken, so valid and the payload hold until ready. The requests
use the eight line addresses of the sch_fau proof, six in set 0 and two in
set 1.

.. list-table:: Environment of the allocation proof
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Host requests
     - ``READ`` or ``WRITE`` (a write may be full), one line, ``src`` 0
   * - Far-atomic requests
     - ``CAS64``, ``CAS128``, ``FAA64``, ``SWAP64`` on one line, or
       ``READ2`` on two lines, which is a pair when the lines differ.
       ``src`` 1
   * - Engine requests
     - ``RD1``, ``CAS``, ``KCU`` and ``KCC`` on one line, ``RD2`` and
       ``MOVE`` on two lines, a pair when they differ. ``src`` 2
   * - Queue departures (issue and release, four ports)
     - Any ways, with at most as many departures from a way in a cycle as
       the requests that the allocation results have put in its queue and
       that have not left
   * - Request ID returns (two ports)
     - Only IDs that an allocation result has handed over and that were not
       returned since, two different IDs in one cycle, and only once the
       request has left every queue
   * - Busy ways
     - Free, except that a way becomes busy only while requests are queued
       on it
   * - Sweeps, tag reads and request store reads
     - None

The proof leaves out maintenance sweeps, resets in mid-run and the operand
fields, which only pass through the request store.

Properties
~~~~~~~~~~

The harness keeps a reference of the stage: the queue length of every way,
as the allocation results and departures give it, the line each way was
tagged with by a result, the request IDs that the scheduler holds, and for
every waiting slot the request accepted into it and the slots accepted
before it.

.. list-table:: Properties of the allocation proof
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Assertion
   * - Exclusive line ownership
     - No two valid ways of a set hold the same line, and a conflict-table
       entry is only held by a valid way. A result that hits names a valid
       way tagged with its line, and one that misses names a way of the
       line's set.
   * - Two-line requests
     - A pair result names two different lines and two different ways, and
       takes its place in both queues in the same cycle. A single-line
       result names ``way0`` twice, with ``hit1`` and ``new1`` clear.
   * - New lines
     - A result that misses names a way with no queued request that was not
       busy in the cycle of the decision.
   * - Host reserve
     - At most ``LCT_ENTRIES`` entries are in use. A request other than a
       host single-line request takes new entries only while the entries in
       use stay at or below ``LCT_ENTRIES - HOST_RESERVE``.
   * - Arrival order
     - A host or far-atomic request commits only when every request that
       its source accepted before it has committed. An engine request
       commits only when every engine request accepted before it on a shared
       line has committed. The committed request carries the request ID and
       lines it was accepted with, ``move`` only for a ``MOVE``, and its slot
       is then free.
   * - Request IDs
     - An accepted request gets an ID that is not held by a waiting request,
       by the scheduler or by the result of this cycle.
   * - Claim
     - A request that fails takes the claim when none is held, when it is
       the claimant or when it was accepted before the claimant. Otherwise
       the claim stays, and it is released when the claimant commits. The
       claimant is a waiting request. A younger request commits only if the
       claimant's pool (the general pool, or every entry for a host
       single-line request) still has the entries that the claimant needs
       free after the commit. A younger request that joins a line therefore
       commits only while the claimant is not short of entries.

The helper assertions of the induction tie each table count to the
reference queue length, the pending count change of every way to the
allocation result of the cycle before, the count of entries in use to the
table's running sum, every valid way's bank word (with a tag write in flight) to the
reference tag, the age rows and the engine pool's order and dependency rows
to the reference order, the slot rings and the pool to the reference slots,
the free list to the IDs in use, and the two lookup stages to the slots they
carry. They also tie the state that a lookup carries from one cycle to the
next to the allocation results of the two cycles before, which the harness
keeps:

* the hit vectors of the commit stage to the tag banks, for every valid way
  that neither of those results tagged, and the line compares against the
  last two commits to the lines of those results,
* the two commit records, the tag writes in flight and the departures of
  the cycle before, from which the table counts the entries it frees,
* the failure and first-stage drop of the cycle before, which drop the
  lookups that must follow them,
* the age of the request in the commit stage against the claimant, and the
  claimant's pool,
* the engine line order: an engine request in the commit stage has no older
  waiting engine request on its lines, and every older one on the lines of
  an engine request in the first stage is in the commit stage, failed in
  the cycle before or was dropped in the cycle before,
* the front-end registers, which hold a request of their own source, and
  the retry wait of the engine pool, which is zero for a free slot and for
  a slot in flight.

Every rule and helper is an immediate assertion in a combinational block,
so it is checked in the cycle it describes. A clocked immediate assertion
is checked one cycle late by the proof flow, so an induction of depth k
would assume such assertions in only k - 1 cycles.

Cuts
~~~~

Each rule that the harness assumes of a neighbour is marked ``// cut
<from>->alloc`` in the harness. The rules of the front-ends are kept by the
way the harness drives its request registers.

.. list-table:: Cut assumptions of the allocation proof
   :header-rows: 1
   :widths: 40 30 30

   * - Assumption
     - Asserted by proof
     - Checked in simulation by
   * - front-end->alloc: a request holds valid and its fields until ready
     - front-end proof
     - ``a_host_hold``, ``a_far_hold``, ``a_eng_hold``
   * - front-end->alloc: ``src`` names the front-end, host requests are
       single-line, and a pair names two different lines
     - front-end proof
     - ``a_host_source``, ``a_far_source``, ``a_eng_source``
   * - front-end->alloc: a single-line request names its line in both line
       fields
     - front-end proof, far-atomic front-end only
     - ``a_single_line_fields``
   * - sched->alloc: a request leaves only a queue it is in
     - scheduler proof
     - ``a_leave_has_entry``
   * - sched->alloc: a request ID is returned once, after its allocation
     - scheduler proof
     - ``a_free_only_used0``, ``a_free_only_used1``
   * - sched->alloc: a request ID comes back only after its request left
       every queue. The harness assumes the count form of this rule: after
       the departures and returns of a cycle, no way queues more requests
       than the scheduler holds request IDs
     - scheduler proof
     - ``a_return_after_leave`` (the count form)
   * - sched->alloc: a way becomes busy only while requests are queued on it
     - scheduler proof
     - ``a_busy_rises_queued``

The two simulation assertions that this table names for the first time,
``a_single_line_fields`` and ``a_return_after_leave``, held in
``make test TEST="fau_smoke fau_mixed fau_hotline"`` under both simulators.

The scheduler proof assumes these rules of the allocation results, and this
proof asserts each of them: a request ID is handed over only when the
scheduler does not hold it, a pair names two ways and a single-line result
names ``way0`` twice with ``hit1`` and ``new1`` clear, and a new line takes
a way with no queued request that was not busy in the cycle before. The
rule that ``move`` is set exactly for a ``MOVE`` is asserted at the commit.
The request store itself is not in this proof, so its contents are not
checked here.

Progress
~~~~~~~~

No progress bound of this stage is proved, so the unit's bound cannot yet
be the sum of part bounds. The ``live`` task reads the harness with
``PROGRESS`` defined. It adds two scheduler rules at the cut: a way with
queued requests loses one within 12 cycles, and a way with no queued request
stays busy for fewer than 6 cycles. Under them it asserts that one request
holds the claim for at most 48 cycles (``CLAIM_BOUND``). The task is not in
``formal/proofs.list`` and was not run. Note that one way can queue a
request for each of the 8 request IDs, and such a queue can take 96 cycles
to empty under the 12-cycle rule, so a claimant short of entries can
outlast 48 cycles. The bound and the helper invariants that a depth-1
induction of it needs are not written yet.

Two claim rules of ``sch_fau_alloc`` let a claimant wait for as long as
younger traffic lasted, and the cover task reached both. A younger host
single-line request was checked against every entry of the table while the
claimant outside the host pool counted only general entries, so at this
size a ``READ2`` that failed for one new entry was overtaken by a host
``READ`` that took the last general entry. A younger request that joined a
line with an entry took no new entry, so it was never held back, and
steady traffic to such a line kept its entry in use. The stage now holds
back every younger request while the claimant's pool has fewer free
entries than it needs, and counts a younger host request against the
general entries while a claimant outside the host pool needs entries
(Microarchitecture, section Allocation to scheduler). The entries in use
can then only drain while the claimant is short. The unit test
``fau_small_claim_short`` shows the wait in simulation at 4 entries with 2
for the host: under steady host loads and engine reads that join a line,
its ``READ2`` took 9,702 cycles before the change and 297 with the
current RTL under the event simulator, against the specification's
4L + 2 ``LINES`` + 64 = 560 cycles at that size
(``make test TEST=fau_small_claim_short``).

Method and results
~~~~~~~~~~~~~~~~~~

Every task uses the smallest sizes above. The ``prove`` task proves every
rule and helper assertion above by k-induction of depth 1 with the smtbmc
engine and bitwuzla. The ``cover`` task reaches each cover statement of the
harness:

* a pair claimant that needs two entries and waits with every entry in use
  while a younger host request is held back,
* a pair claimant that commits,
* a request outside the host pool that takes the last general entry, and a
  host request that takes the last entry of the table,
* a pair result with one hit and one miss, and a drained way,
* a younger host request that takes a reserve entry while a claimant outside
  the host pool waits for ways only, a younger request that joins a line
  while the claimant has its entries, and a younger join that fails while
  the claimant is short of entries (see Progress).

The first run of the bounded task, with bitwuzla at depth 16, found a fault
in ``sch_fau_alloc_in``, which is now fixed. In its counterexample an engine
request committed at step 10 ahead of an older engine request on a shared
line. The case behind it is this. Three engine requests wait: ``k`` on line A,
``j`` on lines A and B accepted after it, and ``s`` on line B accepted after
``j``. The pool picks ``s`` in the cycle in which ``j`` sits in the first
lookup stage and is dropped there because ``k`` fails in the commit stage.
``s`` depends on ``j`` only, so neither the failure of ``k`` nor the drop of
``j`` drops it, and ``s`` commits while ``j`` still waits. Line B then has
``s`` queued ahead of the older ``j``. An engine lookup is now dropped one
cycle later, like the lookups picked in the cycle of a failure, when it
depends on an engine request dropped in the cycle before.

Earlier attempts at the induction, with clocked assertions, did not close.
With yices at depth 6 the base case passed and the step was stopped after 25
minutes. With bitwuzla at depth 4 the step failed on the fault above, and
after the fix the bitwuzla step of depth 4 was stopped after 15 minutes. The
bounded task that stood in for the proof is gone, because the induction now
closes. Its last run (yices, depth 13, clocked assertions) reached step 11
after 525 s and was stopped after about 1,380 s while it checked step 11.

With every assertion checked in its own cycle, the induction step of depth
1 with yices first failed on states that the stage cannot reach, each then
ruled out by a helper: a way that the commit two cycles back tagged but
whose reference tag differed, an engine lookup with an older waiting request
on its line that was neither ahead of it nor failed or dropped in the cycle
before, and a front-end register with a single-line request whose second
line differed. With those helpers the yices step was still running after 15
minutes and was stopped, while the bitwuzla step closed.

The table gives the runs of ``make formal PROOFS=<task> FORMAL_JOBS=1``,
each beside one run of the unit tests and the jobs of other users of the
machine, at the load average given.

.. list-table:: Results of the allocation proof
   :header-rows: 1
   :widths: 18 12 36 14 10 10

   * - Task
     - Result
     - Method
     - Engine
     - Run time
     - Load
   * - ``fau_alloc_prove``
     - PASS
     - unbounded, k-induction of depth 1, every rule and helper above
     - smtbmc bitwuzla
     - 226 s
     - 17 to 20
   * - ``fau_alloc_cover``
     - PASS
     - every cover reached, the last at step 14
     - smtbmc yices
     - 220 s
     - 17 to 20
   * - ``fau_alloc_live``
     - not run
     - k-induction of depth 1 of the claim bound, whose bound and helpers
       are not written yet (see Progress)
     - smtbmc bitwuzla
     - none
     - none

sch_fau scheduler
-----------------

The scheduler (``sch_fau_sched`` with ``sch_fau_sched_way``,
``sch_fau_sched_link``, ``sch_fau_sched_fill`` and ``sch_fau_sched_pick``)
is proved on its own, as one part of the sch_fau proofs. Allocation,
the request store, the datapath and card memory are free inputs of the
harness (``formal/fau_sched/sch_fau_sched_formal.sv``), held to the rules
below. The sizes are those of the sch_fau proof that concern the scheduler:
8 buffer lines (``LINES``) and 8 request IDs (``RIDS``). The 4 conflict-table
entries and 8 far tags of that proof belong to allocation and the front-ends
and do not reach the scheduler's ports.

The scheduler is read by the Verilog frontend and the harness by the
SystemVerilog frontend, as for sch_fau. The scheduler is read with deferred
elaboration, so that it is built only at the proof sizes. Built first at its
own 256 ways, as the frontend does without ``-defer``, the model took
several minutes of every task. The harness reads the issue stages,
the way queues and the link arrays through probe wires, which the proof
script ties to the scheduler's nets with ``connect -nounset`` after
flattening. Without ``-nounset`` the command also cuts the nets that the
SystemVerilog frontend has merged with a probe, and the assertions then read
free values.

Environment
~~~~~~~~~~~

.. list-table:: Environment of the scheduler proof
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Assumption
   * - Allocation
     - Any request in any cycle, under the cut rules below. The line
       addresses, new-entry flags and the tag line read are free.
   * - Request store read
     - A store model keeps the pair flag and the opcode written at
       allocation and returns them one cycle after ``sch_fau_sched_rs_ren``.
       The other fields are constant.
   * - Datapath
     - Free ``sch_fau_dp_exec_ready`` and ``sch_fau_dp_fill_ready``. Posts,
       acknowledgments, write errors, fill ends and releases in any cycle
       under the cut rules below.
   * - Card memory
     - Free read ready. A response carries the tag of a read in flight, with
       free data and the error code OK, SLVERR or poison, in any order.
   * - Maintenance and error log
     - Free flush starts and free ready of the error log.
   * - Reset
     - Held for the first two cycles only.

Cuts
~~~~

The proof assumes the rules below of its neighbours. Each is labelled
``// cut <from>-><to>`` in the harness, and each is also a concurrent
assertion that runs in every simulation.

.. list-table:: Cut rules assumed by the scheduler proof
   :header-rows: 1
   :widths: 40 30 30

   * - Rule
     - Proof that asserts it
     - Simulation assertion
   * - A request ID is allocated only after its last request was freed by
       ``sch_fau_sched_rqfree0`` or ``sch_fau_sched_rqfree1``
     - allocation (``fau_alloc``)
     - ``a_alloc_new_rqid`` of ``sch_fau_sched_checker``
   * - A two-line request names two ways. A one-line request names way 0
       twice and has no hit on way 1
     - allocation
     - ``a_pair_ways`` of ``sch_fau_sched_link_checker``, ``a_single_way``
   * - A new line (no hit) goes only to a way whose queue count, from the
       allocations and the leave reports before this cycle, is zero, and
       which ``sch_fau_sched_busy`` did not show in the cycle before
     - allocation
     - ``a_new_line_free0``, ``a_new_line_free1``
   * - The request store holds no ``WRBACK``, and ``MOVE`` exactly for a
       request allocated as a move
     - allocation
     - ``a_store_op`` of ``sch_fau_sched_checker``, read at the issue
   * - A release names an issued ``MOVE`` that has not been released
     - datapath (``fau_front``)
     - ``a_release_of_move``, ``a_release_once``
   * - A fill ends only on a way with more fills taken by the datapath than
       ended
     - datapath
     - ``a_fill_done_owned`` of ``sch_fau_dp_checker``
   * - An acknowledgment follows a post on its way, and a way never has
       255 writes in flight
     - datapath
     - ``a_write_no_underflow``, ``a_credit_bounds``

The scheduler proof asserts the rules that its neighbours assume of it,
though only to the depth and in the environment of its ``bmc`` task
(Method). Allocation assumes that a leave report takes a request off a queue
it is in, that a request ID comes back once, after its allocation, and only
after its request left every queue. The datapath assumes that a two-line
request names two ways, that a fill error is OK, SLVERR or poison, and that
a ``MOVE`` is not issued again while it waits for its release. The proof
also asserts that an issue holds until taken and that two issues to a way
are at least ``SCH_FAU_RMW_GAP`` cycles apart. Three rules that the
allocation proof assumes of the scheduler are not asserted here: a way turns
busy only while requests are queued on it, a queue with requests loses one
within 12 cycles, and a way with no queue stays busy for under 6 cycles.

Properties
~~~~~~~~~~

.. list-table:: Properties of the scheduler proof
   :header-rows: 1
   :widths: 30 70

   * - Rule
     - Assertion
   * - Issued once
     - A request is issued (``WRBACK`` aside) only while it is allocated and
       not yet issued, to the ways and with the pair flag of its allocation.
   * - One owner, arrival order
     - At its issue, every request allocated earlier on one of its ways has
       finished: a request other than ``MOVE`` at its issue, a ``MOVE`` at
       its release. Requests therefore run on a line one at a time, in the
       order of allocation.
   * - Handshakes and gap
     - The issue holds until taken, and a way is issued again no sooner
       than ``SCH_FAU_RMW_GAP`` cycles later.
   * - Frees and leave reports
     - A request ID is freed once, after its issue or release and after it
       left its queues. Leave reports fit the queue counts.
   * - Progress
     - A request that owns its lines (every request allocated before it on
       them has finished) is issued before it has owned them for 13 cycles,
       in the progress environment below.

The properties run in every simulation as concurrent assertions of
``sch_fau_sched_checker``: ``a_issue_once``, ``a_issue_ways``,
``a_line_owner_first``, ``a_order0`` and ``a_order1`` (issued once, one owner
in arrival order), ``a_exec_hold``, ``a_gap0`` and ``a_gap1`` (handshakes and
gap), ``a_free_after_issue0``, ``a_free_after_issue1``, ``a_free_distinct``
and ``a_leave_counted`` (frees and leave reports). Simulation has no
counterpart of the progress bound, whose fixed waits its memory models do
not keep. Only the looser ``a_progress`` (some request issues within 20,000
cycles while any waits) runs there.

Method
~~~~~~

The scheduler's safety is bounded. Every property but progress is checked
by the ``bmc`` task to depth 22 in the environment of the cover task, and
holds there for the first 22 cycles after reset. The ``prove`` task, which
would prove the same properties for every depth by k-induction of depth 3
with smtbmc and yices, has not finished. The harness reads ``HELPERS`` for
it, which adds helper assertions that tie the scheduler to the reference
state:

* Request flags are consistent: a request is queued, issued or finished
  only while allocated, a ``MOVE`` that went through the second stage stays
  queued until the cycle after its release, and an allocated request that
  is neither finished nor queued sits in the third stage.
* The arrival order of the harness is a strict, transitive order on the
  requests that share a way, and requests leave a way in that order.
* Each way queue is valid exactly when a queued request names the way. Its
  head is the oldest and its tail the youngest such request, the link of
  every other request names the next younger one with its slot, and the
  per-request head flags and the head checks in flight name the heads.
* The queue counts of allocation equal the queued requests plus the leave
  reports of the cycle. Held ways are the ways of queued moves that went
  through the second stage, and every held way is blocked.
* A ready way has a complete head, and the head fields of a way without a
  head check in flight are those of its head.
* The second and third stages hold requests whose older requests have all
  finished, with the ways, pair flag and opcode of their allocation. The
  stage masks equal the ways of the stages, and a way in a stage was
  issued at least two (second stage) or three (third stage) cycles before,
  unless the second stage will drop its request.
* The fill error kept per way is OK, SLVERR or poison.
* The one-hot stage-one masks are the decodes of the stage-one way numbers
  they copy.

The induction step has not finished, so the rules are not proved for every
depth, and ``formal/proofs.list`` marks ``fau_sched_prove`` as a known issue.
Its last check, with every assertion assumed in the cycles before, ran to the
3,600 s limit of ``make formal``, and at depth 2 it ran for 5 minutes with
yices and 13 with bitwuzla before those runs were stopped. No solver has
returned a counterexample of the step, which would name the state that a
further helper assertion must rule out.

The ``bmc`` task reads the harness with the definitions of the cover task
(``PROGRESS``, ``QUICK_COVER`` and ``SMALL_LOAD``, below) and without
``HELPERS``, so it checks the properties under exactly the assumptions that
the cover task reaches its covers in. Its depth of 22 is past cycle 13,
where the cover task reaches its deepest cover, and past the cover task's
own depth of 18. The environment is narrow. Two request IDs use two ways,
neighbours answer after fixed waits, the datapath takes every issue at once,
and card memory answers every fill with ``OK``, so the rules that an issue
holds until taken and that a fill error is one the datapath can answer are
never put to the test. A write-back is not reached within 22 cycles either
(see the cover task below). The other rules can fail in this environment.
Run on a copy of ``sch_fau_sched`` whose gap mask leaves out the ways issued
in the cycle before, the task failed the gap rule at step 10. The same check
in the environment of the ``prove`` task (every request ID and way, free
answer times) got through step 9 with bitwuzla in 109 s and was stopped
after 10 more minutes on step 10, which is why the bounded task uses the
cover environment. The earlier form of the ``live`` task checked every rule
beside the bound in the progress environment with ``SMALL_LOAD`` alone, with
all eight request IDs on three ways, and did not finish step 12.

The solvers were compared on the ``bmc`` task at depth 24, by SymbiYosys on
the proof script, one other proof beside each and a load average of about
25. Bitwuzla passed in 769 s, step 22 taking about 160 s and step 23 about
270 s. Through step 15 it took 42 s, where yices took 269 s and ``abc bmc3``
about 224 s, and boolector took 180 s through step 14. With every solver
each step took 1.5 to 2 times as long as the one before, so the other three
runs were stopped. ``abc bmc3`` ran only once the model was mapped to gates
and its undefined bits made free, which the AIGER writer needs. The task
uses bitwuzla at depth 22.

The ``cover`` task reads ``PROGRESS``, ``QUICK_COVER`` and ``SMALL_LOAD``.
Neighbours then answer after the fixed waits of the progress environment,
fills end without an error, and at most two requests are allocated at a
time, with request IDs 0 and 1 on ways 0 and 1. It must reach an issue after
a fill of the request's line, a two-line issue, the issue of a request that
was allocated behind another on its line, and a release. It reaches the
two-line issue at cycle 7, the issue behind another request and the release
at cycle 11, and the issue after a fill at cycle 13. A write-back has no
cover, because a way stays pinned for at least 16 cycles after the issue
whose write failed, which puts the first write-back beyond the cover depth.

Progress
~~~~~~~~

Progress is counted per request as the cycles in which it owns its lines,
that is in which every request allocated before it on them has finished.
With ``PROGRESS`` defined, the harness asserts that this count stays below
13 cycles (``HEAD_BOUND``) until the issue. The bound holds only in this
environment:

* The datapath takes every issue and every fill at once, and the error log
  is always ready.
* Card memory answers a read 2 cycles after it is taken.
* A fill ends 2 cycles after the datapath takes its data.
* A ``MOVE`` is released 4 cycles after its issue.
* Every other request posts a write on its first way 2 cycles after its
  issue, and every post is acknowledged 4 cycles later without an error.
* With ``SMALL_LOAD``, a request is allocated only while at most one other
  is live, on ways 0 to 2, and no flush starts.

A request then waits for the requests allocated before it on its lines,
each until it finishes (a ``MOVE`` 4 cycles after its issue, any other
request at its issue), and is then issued within 13 cycles, which is the
scheduler's share of the unit's bound. A lone request whose line must be
filled is issued 12 cycles after its allocation and has owned its line for
11 of them.

The bound was 12 cycles until a BMC of this case broke it. A two-line request on
ways 0 and 1, both new lines, is allocated in one cycle, and a one-line
request on way 2, also a new line, in the next. The fill of way 2 waits in
the fill queue behind the second fill of the pair, so it is read one cycle
late, and the second request is issued 13 cycles after its allocation, having
owned its line for 12. With more requests on more ways the wait grows,
because a fill can queue behind the fills of several earlier allocations and
a ready way can wait its turn in the pick behind every other ready way. No
bound is checked for that load.

The ``live`` task checks the bound by BMC to depth 18 with ``SMALL_LOAD``.
It reads ``BOUND_ONLY``, which leaves out the properties that the ``prove``
task covers, because with them the check did not get past step 12. A
request can break the bound only once it has been allocated for 13 cycles,
so depth 18 checks the requests allocated in the first two cycles after
reset, among them the case above. Property-directed reachability (``abc
pdr``) on the same check had reached frame 9 after 25 minutes and was
stopped.

The bound has not been proved by induction. Two attempts were made:

#. The ``live_prove`` task, k-induction of depth 3 with the helper
   assertions above and without ``SMALL_LOAD``. The induction step failed
   on the bound itself, because no helper assertion ties the count to the
   state of the pick, the fills and the writes.
#. The same task with ``SMALL_LOAD`` and helper assertions for the progress
   environment: the reads, fills, writes and releases in flight equal the
   harness counts, no line owes a write-back, the fill read port is running,
   the live requests are at most two on ways 0 to 2, and a request that does
   not own its lines has a count of zero. The step first failed on a read in
   flight from a state in which the fill port had not started. Once that
   was ruled out, it failed on a second read of a way whose line was still
   being read. With a helper assertion that puts a way in at most one stage
   of its fill, and only a way of ways 0 to 2, it failed on a fill started
   again for a way whose fill data was still on its way to the buffer,
   because no helper assertion ties the fill stages of a way to its line
   state.

Closing the induction needs a helper assertion that bounds the count by
the stage of the request in the fill read, the fill, the pick and the issue
stages, one for each cycle of the 13. ``live_prove`` is not in
``formal/proofs.list``.

Results of the scheduler proof
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rows come from ``make formal PROOFS=<task> FORMAL_JOBS=1`` (or 2), at
most two tasks at a time, while other jobs kept the load average of the eight
cores between 4 and 40. The ``live_prove`` rows come from SymbiYosys run on the
proof script alone.

.. list-table::
   :header-rows: 1
   :widths: 16 14 42 14 14

   * - Task
     - Result
     - Method
     - Engine
     - Run time
   * - ``fau_sched_cover``
     - PASS
     - every cover reached: a two-line issue at cycle 7, an issue behind
       another request on its line and a release at 11, and an issue after
       a fill of the request's line at 13
     - smtbmc yices
     - 21 s (load about 4)
   * - ``fau_sched_bmc``
     - PASS
     - bounded to depth 22, every rule but progress, in the environment of
       the cover task
     - smtbmc bitwuzla
     - 324 to 407 s (load 10 to 25)
   * - ``fau_sched_prove``
     - FAILED (TIMEOUT)
     - unbounded, k-induction of depth 3, every rule but progress. The base
       case passed after about 2 minutes, and the last check of the
       induction step was still being solved at the limit
     - smtbmc yices
     - 3,600 s (load 20 to 40)
   * - ``fau_sched_live``
     - PASS
     - bounded to depth 18, progress with ``SMALL_LOAD``
     - smtbmc yices
     - 211 s (load 15 to 20)
   * - ``fau_sched_live_prove``
     - FAIL (induction)
     - k-induction of depth 3 of the progress bound, second attempt above,
       with the helper assertions of its last run. The base case passed,
       and the induction step failed on the fill stage assertion
     - smtbmc yices
     - 128 s (load about 30)

Results
-------

The table gives the last run of ``make formal FORMAL_TIMEOUT=2400`` on this
machine, six tasks at a time, while many other jobs shared its eight cores
(load average about 60), so the run times are long and vary from run to run.
That run took 1,710 s in all. Its ``mov_cover`` and ``mov_prove`` tasks ran
an earlier harness, so their rows give the runs of the current one.

.. list-table::
   :header-rows: 1
   :widths: 14 14 44 14 14

   * - Task
     - Result
     - Method
     - Engine
     - Run time
   * - ``qm_cover``
     - PASS
     - every cover reached: a fetch of four commands at cycle 8, both queues
       in the buffer at 13, a fetch error taken at 16, a queue holding its
       whole share at 17, and a fenced command after a completed one at 24
     - smtbmc yices
     - 390 s
   * - ``qm_bmc``
     - PASS
     - bounded to depth 20, both queues
     - smtbmc yices
     - 632 s
   * - ``qm_fence``
     - PASS
     - bounded to depth 25, queue 0 alone. Run alone with ``make formal
       PROOFS=qm_fence`` beside lighter work (load average 5 to 20). With
       yices it took 2,990 s in the run above
     - smtbmc bitwuzla
     - 722 s
   * - ``qm_prove``
     - PASS
     - unbounded, k-induction of depth 3, read and command holds
     - smtbmc yices
     - 83 s
   * - ``mov_cover``
     - PASS
     - every cover reached: a path that finishes with ``DONE`` (no move) at
       cycle 11 and a move of the tracked key at cycle 20. Run alone with
       ``make formal PROOFS=mov_cover``, after the run above, beside two
       simulations (load average 13 to 20)
     - smtbmc bitwuzla
     - 292 s
   * - ``mov_prove``
     - PASS
     - unbounded, k-induction of depth 2, every sch_mov rule with the parked
       answer. Run alone with ``make formal PROOFS=mov_prove``, after the run
       above
     - smtbmc bitwuzla
     - 33 s

The ``fau_bmc`` row comes from ``make formal PROOFS=fau_bmc FORMAL_JOBS=1``.
The other sch_fau rows come from runs of the same proof script by SymbiYosys
on its own, one other sch_fau task beside each, which were stopped where the
row says so. Other jobs kept the load average of the eight cores near 13.
Building the model takes about 340 s of each run.

.. list-table::
   :header-rows: 1
   :widths: 14 14 44 14 14

   * - Task
     - Result
     - Method
     - Engine
     - Run time
   * - ``fau_bmc``
     - PASS
     - bounded to depth 16, every rule but progress
     - smtbmc bitwuzla
     - 448 s
   * - ``fau_cover``
     - not finished
     - two of eight covers reached with ``QUICK_COVER``: a request
       issued behind another on the watched line at cycle 15, and a host
       write answered with ``OKAY`` at cycle 27. The far, read and engine
       answers were not reached by cycle 27, where the run hit its limit
     - smtbmc bitwuzla
     - stopped at 1,500 s
   * - ``fau_prove``
     - no result
     - unbounded, property-directed reachability, every rule but
       progress. One assertion was proved, and the others had reached frame
       17 when the run was stopped
     - abc pdr
     - stopped at 2,030 s
   * - ``fau_live``
     - not finished
     - bounded to depth 52, every rule with progress. Every
       assertion held through step 13, and step 14 was still being checked
       when the run was stopped
     - smtbmc bitwuzla
     - stopped at 1,170 s

``make formal`` gives each task 3,600 s (``FORMAL_TIMEOUT``), and ``make
formal-ci`` gives the tasks that CI runs 2,400 s each (``FORMAL_CI_TIMEOUT``).
The fence rule is checked past cycle 24, where a fenced command first waits
for a completed one, with queue 0 alone. With both queues it is checked to
cycle 19.

Of the sch_fau tasks, CI runs ``fau_bmc``, every cover task of the part
proofs, the inductions of the allocation stage, the three front-ends and the
datapath, and the scheduler's two bounded tasks (``fau_sched_bmc`` and
``fau_sched_live``). The allocation stage, the far-atomic, host and engine
front-ends and the datapath are proved unbounded. The scheduler's safety is
bounded. Its rules are checked to depth 22 in the environment of its cover
task, past the cover's deepest case at cycle 13, and its induction ran to its
limit without a result. ``make formal`` runs the tasks marked ``!`` in
``formal/proofs.list`` (the scheduler's induction and the whole-unit
``fau_cover``, ``fau_prove`` and ``fau_live``) and reports their failure
without failing.

Progress of sch_fau
~~~~~~~~~~~~~~~~~~~

The unit's progress bound (interface specification, section Buffer geometry
and progress bounds) is not proved. The proofs show a share of it for some
parts, at the proof sizes, and the others rest on the bound checkers of
simulation alone. The table lists what was proved or checked for each part,
and nothing more is claimed.

.. list-table:: Progress of sch_fau by part
   :header-rows: 1
   :widths: 22 26 30 22

   * - Part
     - Bound
     - Formal
     - Simulation
   * - Far-atomic front-end
     - an answer within 2 ``FAR_TAGS`` + 2 = 18 unheld cycles of its last
       datapath beat
     - proved by k-induction (``fau_front_far_prove``)
     - ``a_far_tail_bound``
   * - Host front-end
     - an answer within 2 unheld cycles of its datapath answer, once the
       earlier transactions of its ID and direction are answered, plus one
       for each beat that its channel sends first for another transaction,
       from at most ``HOST_SLOTS`` - 1 = 3 transactions
     - proved by k-induction (``fau_front_host_prove``)
     - ``a_host_tail_bound``
   * - Engine front-end
     - an answer within ``ENG_RSP_BEATS`` + 4 = 8 unheld cycles of its last
       datapath beat
     - proved by k-induction (``fau_front_eng_prove``)
     - ``a_eng_tail_bound``
   * - Scheduler
     - an issue within 13 cycles of owning its lines, in the progress
       environment of its proof
     - checked by BMC to depth 18 with ``SMALL_LOAD`` (``fau_sched_live``),
       so only for requests allocated in the first two cycles after reset.
       Its induction failed
     - ``a_progress`` of ``sch_fau_sched_checker``: some request issues
       within 20,000 cycles while any waits
   * - Allocation stage
     - none
     - none. The claim bound of ``fau_alloc_live`` was not run
     - ``a_claim_progress`` of ``sch_fau_alloc_checker``: the claim is
       never held for ``CLAIM_BOUND`` (20,000) cycles in a row
   * - Datapath
     - none
     - none
     - no bound checker of its own. Its time is inside the unit's bounds
       below

The unit's bounds themselves, from acceptance to the last response beat,
are checked only in simulation, by ``a_far_bound``, ``a_read_bound``,
``a_write_bound`` and ``a_engine_bound`` of ``sch_fau_order_checker``
(Simulation counterparts). The whole-unit ``fau_live`` task, which asserts
them at the proof sizes, held every assertion through step 13 of 52 only.

Simulation counterparts
-----------------------

The sch_qm rules are also concurrent assertions of ``sch_qm_checker``, which
runs in every simulation: ``a_fetch_size``, ``a_share``, ``a_fence``,
``a_sq_order``, ``a_rd_hold``, ``a_cmd_hold`` and ``a_ferr_hold``.

The sch_mov rules speak of card memory, so in simulation they are checked by
the dump check after each test and by the reference model. The request rules
that the induction rests on are concurrent assertions of
``sch_mov_checker``: ``a_cas_empty`` (a path's ``CAS`` compares against an
empty slot) and ``a_move_hashed`` (a path's ``MOVE`` compares against the
slot content that its slot last sent to the hash, and names as destination
the other bucket that the hash returned for it). With a ``MOVE`` that
sch_fau applies as one step, as the specification requires, these keep a key
from being overwritten or leaving its two buckets. The parked answer is
checked by ``a_path_parked``, ``a_ready_parked``, ``a_bypass_take``,
``a_bypass_answer`` and ``a_bypass_bound``.

The sch_fau rules are concurrent assertions of ``sch_fau_order_checker``,
which is bound to every sch_fau instance with the unit's own sizes and runs
in every unit and top-level test. It follows every request ID from
allocation to its issue, or to its release for a ``MOVE``, and every port
request from acceptance to its last response beat.

.. list-table:: Simulation assertions of sch_fau
   :header-rows: 1
   :widths: 35 65

   * - Assertion
     - Rule
   * - ``a_alloc_fresh``
     - a request ID is allocated only when its last request has left every
       queue
   * - ``a_line_owner``
     - an issued request is the oldest waiting request on each of its
       lines, and no issued ``MOVE`` waits for its release on them
   * - ``a_release_move``
     - a release names an issued ``MOVE``
   * - ``a_far_answer_open``, ``a_read_answer_open``,
       ``a_write_answer_open``, ``a_engine_answer_open``
     - every response answers an open request of its tag or ID
   * - ``a_far_reuse_hold``
     - once a request that reuses a far tag in flight is accepted, the
       channel accepts no other request until the earlier one is answered
   * - ``a_far_bound``, ``a_read_bound``, ``a_write_bound``,
       ``a_engine_bound``
     - a request is answered within 6L + 4 ``LINES`` cycles for each request
       open in its channel at acceptance, itself included
   * - ``a_ecc_clean``
     - no ECC correction or error is reported unless an error has been
       injected since reset, which is the contract that the proof assumes
       of its abstract datapath

In simulation ``L`` is the longest memory latency seen so far at the unit's
memory ports, because the memory models vary their latency. A bound is not
judged for a request that was open while a response channel was held, a
memory response carried an error, an ECC error was injected or reported, or
a maintenance request was made. The checker counts every open engine request
as one the request may wait for, which is looser than the specification,
where only older engine requests on a shared line count.

Not covered
-----------

The sch_qm proof does not cover queue disable and re-enable, CQ write
errors, more than two queues, buffers larger than 8 entries, or the progress
rule that a queue with a full CQ never holds up the others. The sch_mov proof
leaves out what its cut names above, and so does the sch_fau proof.
