Microarchitecture
=================

This document fixes the interfaces between the units of Schooner-CHE and the
internal partitioning of the far-atomic unit. What is seen at the block's own
ports and registers is specified in the interface specification
(``interface.rst``). Constants named here are in ``rtl/include/sch_defs.vh``
and ``rtl/include/sch_fau_defs.vh``.

Conventions
-----------

Every interface between units is a valid/ready stream. A transfer happens on a
rising edge of ``clk`` where valid and ready are both high. Valid never depends
combinationally on ready, and once valid is asserted the payload holds until
the transfer. Every unit registers its outputs. A requester reserves the space
for a response before it issues the request, so response channels keep ready
high in normal operation and a response channel never waits on a request
channel.

A wire between two units is named after the unit that drives it and the unit
that receives it: ``sch_fau_mem_rd_addr`` is driven by sch_fau and read by
sch_mem, ``sch_mem_fau_rd_ready`` is the ready that sch_mem returns. The top
level connects units by name with wires of the same names.

Line addresses are byte addresses shifted right by six (``SCH_LINE_W`` = 42
bits). Data on every line-wide bus is little-endian: byte ``i`` of the line is
bits ``8*i+7 : 8*i``.

Error-log records are single-cycle pulses ``sch_<unit>_reg_err_valid`` with
``_code`` (``SCH_ERR_CODE_W``) and ``_info`` (``SCH_ERR_INFO_W``, usually a
byte address). sch_reg accepts one record per unit per cycle and counts the
records it cannot store as overflow.

sch_mem client ports
--------------------

sch_mem has four read clients (``fau``, ``qm``, ``cmp``, ``mov``) and three
write clients (``fau``, ``cpl``, ``mov``). Each access is one full 64-byte line. Responses return in
any order and carry the client's tag. sch_mem gives every write to one line the
same AXI ID, so writes to one line reach memory and are acknowledged in issue
order. There is no ordering between a read and a write, or between two reads;
a client that needs one waits for the earlier response.

A client's writes to one line are acknowledged in the order the client made
them. The bound checker (``a_line_order``) fires when a write is acknowledged
while an older write of the same client to that line is still in flight. The
order between two clients' writes to one line is free, because each port takes
the clients' buffered writes round-robin. Memory still performs them in the
order the port issued them, since they share one AXI ID. Two clients never
write one line in normal operation: sch_cpl and sch_mov write only CQ and move
log lines, and sch_fau refuses host requests on those lines while they are in
use (see `Block-owned lines`_).

.. list-table:: Read client ``<c>`` (``fau``, ``qm``, ``cmp``, ``mov``)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``sch_<c>_mem_rd_valid`` / ``sch_mem_<c>_rd_ready``
     - 1
     - read request handshake
   * - ``sch_<c>_mem_rd_addr``
     - 42
     - line address
   * - ``sch_<c>_mem_rd_tag``
     - 8
     - client tag, returned with the data
   * - ``sch_mem_<c>_rdrsp_valid`` / ``sch_<c>_mem_rdrsp_ready``
     - 1
     - read response handshake
   * - ``sch_mem_<c>_rdrsp_tag``
     - 8
     - tag of the request
   * - ``sch_mem_<c>_rdrsp_data``
     - 512
     - line data
   * - ``sch_mem_<c>_rdrsp_err``
     - 2
     - ``SCH_MEM_OK``, ``SCH_MEM_SLVERR`` or ``SCH_MEM_POISON`` (RUSER set)

.. list-table:: Write client ``<c>`` (``fau``, ``cpl``, ``mov``)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``sch_<c>_mem_wr_valid`` / ``sch_mem_<c>_wr_ready``
     - 1
     - write request handshake
   * - ``sch_<c>_mem_wr_addr``
     - 42
     - line address
   * - ``sch_<c>_mem_wr_data``
     - 512
     - line data
   * - ``sch_<c>_mem_wr_strb``
     - 64
     - byte enables (sch_fau always writes full lines)
   * - ``sch_<c>_mem_wr_tag``
     - 8
     - client tag, returned with the acknowledgment
   * - ``sch_mem_<c>_wrrsp_valid`` / ``sch_<c>_mem_wrrsp_ready``
     - 1
     - write response handshake
   * - ``sch_mem_<c>_wrrsp_tag``
     - 8
     - tag of the write
   * - ``sch_mem_<c>_wrrsp_err``
     - 2
     - ``SCH_MEM_OK`` or ``SCH_MEM_SLVERR``

A client keeps at most 256 requests of one kind in flight (its tag space). The
port is chosen by line address bit ``IL_BIT`` (parameter, default 0); that bit
is removed from the address sent on the port, so the port byte address is
``{line[41:IL_BIT+1], line[IL_BIT-1:0], 6'b0}``. Each read client has a
two-entry request buffer per port, so a read that waits for one port never
holds up the client's reads to the other. The client's ready is low while
either of its buffers is full. Each port keeps up to
``SCH_MEM_RD_PER_PORT`` (128) reads and ``SCH_MEM_WR_PER_PORT`` (64) writes in
flight. Reads use a unique AXI ID per outstanding read, so the memory
controller may return them in any order. Writes use one of 64 IDs, the XOR of
the port line address's six-bit fields, so every write to one line carries the
same ID. A response beat whose ID has nothing in flight is dropped and logged
with ``SCH_ERR_MEM_STRAY`` on ``sch_mem_reg_err_*``. A response is held in sch_mem while its client's ready is low, which
stalls that port's R or B channel.

sch_fau ports
-------------

Besides ``clk`` and ``rst_n``, sch_fau has the host AXI4 slave and the
far-atomic channel, which are top-level ports described in the interface
specification, the memory client ports above as client ``fau``, and the
following.

Engine requests
~~~~~~~~~~~~~~~

Three engine clients (``ctx``, ``bfs``, ``mov``) each have a request port. The
ports are merged by round robin into the engine source of the allocation
stage.

.. list-table:: Engine request ``sch_<c>_fau_req_*``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid`` / ``sch_fau_<c>_req_ready``
     - 1
     - handshake
   * - ``op``
     - 3
     - ``SCH_EOP_*``
   * - ``tag``
     - 8
     - client tag, returned in the response
   * - ``table``
     - 6
     - table of the lines, for maintenance accounting
   * - ``line0``, ``line1``
     - 42 each
     - line addresses; ``line1`` is used by ``RD2`` and ``MOVE`` only
   * - ``slot0``, ``slot1``
     - 3 each
     - slot index in ``line0`` and ``line1``
   * - ``wide``
     - 1
     - 1 for a 16-byte inline slot (index 0 to 3), 0 for an 8-byte pointer
       slot (index 0 to 7)
   * - ``cmp``
     - 128
     - expected content (``CAS``), key or slot to match (``KCU``, ``KCC``),
       victim content (``MOVE``)
   * - ``new``
     - 128
     - content to write (``CAS``, ``KCU``)

An inline slot ``i`` is bytes ``16i`` to ``16i+15`` of its bucket line: the key
in the low eight bytes and the value in the high eight. A pointer slot ``i`` is
bytes ``8i`` to ``8i+7``: the record pointer in bits 47:0 and the tag in bits
63:48. An inline slot is empty when its key is zero, a pointer slot when its
pointer is zero. Narrow slots use bits 63:0 of ``cmp`` and ``new``.

.. list-table:: Engine opcodes
   :header-rows: 1

   * - Opcode
     - Lines
     - Action
     - Response
   * - ``RD1``
     - 1
     - read the line
     - one beat, the line
   * - ``RD2``
     - 2
     - atomic read of both lines, reserved all or nothing
     - two beats, ``line0`` then ``line1``
   * - ``CAS``
     - 1
     - if the slot equals ``cmp``, write ``new`` to it
     - one beat, old slot in the low bits
   * - ``KCU``
     - 1
     - key-conditional update. Inline: if the slot's key equals ``cmp[63:0]``,
       write ``new``. Pointer: if the slot equals ``cmp[63:0]``, write ``new``
     - one beat, old slot
   * - ``KCC``
     - 1
     - key-conditional clear, the same compare as ``KCU``, writes zero
     - one beat, old slot
   * - ``MOVE``
     - 2
     - move step: if slot ``slot0`` of ``line0`` equals ``cmp`` and slot
       ``slot1`` of ``line1`` is empty, copy the victim to ``line1``, wait for
       that write's acknowledgment, then clear the source and wait for that
       write's acknowledgment
     - one beat, status, and in ``data`` bit ``SCH_MOVE_RSP_LOST_BIT`` (0)
       the flag that a line of the step could not be written
       (``SCH_ERR_MOVE_CLEAR_LOST``)

``RD2`` and ``MOVE`` with ``line0`` equal to ``line1`` are single-line requests
(``RD2`` then returns the line twice; ``MOVE`` compares and writes within the
line).

Engine responses
~~~~~~~~~~~~~~~~

There are four response ports: ``cmp`` receives the ``RD1`` and ``RD2`` data
of requests from ``ctx``, ``ctx`` receives every other response to ``ctx``,
and ``bfs`` and ``mov`` receive their own.

.. list-table:: Engine response ``sch_fau_<d>_rsp_*``
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``valid`` / ``sch_<d>_fau_rsp_ready``
     - 1
     - handshake
   * - ``tag``
     - 8
     - request tag
   * - ``status``
     - 3
     - ``SCH_FST_*``
   * - ``applied``
     - 1
     - the operation changed the line (its write may still have failed, which
       ``status`` = ``MEM_ERROR`` then says)
   * - ``last``
     - 1
     - last beat of the response
   * - ``data``
     - 512
     - line data or old slot

The beats of a two-beat response are consecutive on their port. No other
response to the same port comes between them. An ``RD2`` whose fill of either
line fails carries that fill's status (``MEM_ERROR`` or ``POISONED``) in both
beats, and its data is then undefined, because the engine treats the pair read
as one read. A far ``READ2`` differs: each beat carries the status of its own
line.

Maintenance, ECC and error log
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``sch_reg_fau_mnt_valid`` / ``sch_fau_reg_mnt_ready``
     - in / out
     - table maintenance request handshake
   * - ``sch_reg_fau_mnt_op``
     - in
     - ``SCH_MNT_FLUSH``, ``SCH_MNT_INVALIDATE`` or ``SCH_MNT_CLAIM``
   * - ``sch_reg_fau_mnt_base``, ``sch_reg_fau_mnt_mask``
     - in
     - region: lines with ``(line & ~mask) == base``
   * - ``sch_reg_fau_mnt_base1``, ``sch_reg_fau_mnt_mask1``
     - in
     - second region of ``SCH_MNT_CLAIM``, swept after the first in the same
       request. A claim of one region names it twice
   * - ``sch_fau_reg_mnt_done``
     - out
     - one-cycle pulse when the request has finished
   * - ``sch_fau_reg_mnt_lost``
     - out
     - with ``done``: a line of the region was lost during the request. It
       is exact for ``SCH_MNT_CLAIM`` only
   * - ``sch_reg_fau_ecc_inject``
     - in, 2
     - one-cycle pulse: bit 0 flips one bit, bit 1 flips two bits of the next
       buffer line written
   * - ``sch_fau_reg_ecc_corr``, ``sch_fau_reg_ecc_uncorr``
     - out
     - one-cycle count pulses
   * - ``sch_fau_reg_err_*``
     - out
     - error-log record
   * - ``sch_reg_fau_queue_busy``
     - in, 16
     - per queue, ``Q_CTRL.ENABLE`` set, its rings claimed by an enable
       that waits, or ``Q_STATUS.IDLE`` clear, one cycle after the state it
       shows
   * - ``sch_reg_q_sqbase``, ``sch_reg_q_cqbase``, ``sch_reg_q_sqlog2``,
       ``sch_reg_q_cqlog2``
     - in
     - the queue buses that sch_qm and sch_cpl also take
   * - ``sch_reg_fau_table_busy``
     - in, 64
     - per table, enabled or with commands in flight (the descriptor lock),
       one cycle after the state it shows
   * - ``sch_fau_maint_epoch``
     - internal
     - claim epoch given to each new host transaction and far request,
       inverted once per claim
   * - ``sch_fau_host_prior_open``
     - internal
     - a host transaction of the other epoch is still open, for the claim
       drain
   * - ``sch_fau_far_prior_open``
     - internal
     - a far request of the other epoch is still open, for the claim drain
   * - ``sch_reg_fau_stash_base``
     - in, 64 x ``SCH_STASH_BASE_W``
     - line address of each table's stash without its three low bits, kept in
       flops beside the descriptor RAM
   * - ``sch_reg_mov_logbase``
     - in
     - line address of the move log

Flush returns when every write to a line of the region that was posted before
the request has been acknowledged. Invalidate also drops every buffer line of
the region that has no conflict-table entry and no outstanding write,
including poisoned lines, and waits for the lines that have them to drain. A
dirty line counts as busy, so it is written again before it is dropped.

The answer of a request carries its own lost flag. From the cycle after the
request is taken to the answer, ``sch_fau_maint`` compares each
``SCH_ERR_LINE_LOST`` record that leaves the scheduler, before the error-log
merge, with the region, and for a claim with its second region too. Both
regions of a claim are drained by one request, because the flush part of a
drain waits for every write posted before it, so a line of the second region
could otherwise be lost while the first region is drained. A lost line keeps its way busy until its record has
left the log pick, so an invalidate does not finish before that. The last two
stages of the record, the tag read and the record port, are covered by
``sch_fau_sched_log_busy``, which the answer also waits for. Every lost line
of an invalidate or a claim is therefore in the flag, however long its record
then waits in the merge behind the records of the other sources.
``sch_fau_claim_checker`` asserts that the flag of a claim's answer equals
the region's lost records seen at the scheduler, and that no such record
leaves the scheduler after the answer until a line of the region is written
again.

Claim is an invalidate that first waits six cycles, so that the region's busy
bit has reached the host and far region checks, and then for the host
transactions and far requests that may have passed those checks. The region
check compares each queued request once, when it enters its queue, so a
request accepted before the claim can still be waiting there, in a front-end
queue or behind a fill in its line's queue, and must leave before the sweep.

Every host transaction carries one epoch bit. The address queue entry takes
``sch_fau_maint_epoch`` when the request is accepted, the response slot takes
it from the entry, and the R and B output registers take it from the slot
whose beat they hold. The slot's bit is written one cycle after the
allocation, to keep it off the allocation path, and the value held for that
write counts as open in the meantime. At the end of the six cycles the sequencer inverts
``sch_fau_maint_epoch`` and waits until ``sch_fau_host_prior_open`` is low,
that is until no queue head, busy slot or valid output register holds the old
epoch. The queues keep arrival order, so only their heads need to be
compared. A response slot retires when its last beat is picked, one cycle
before the host can take that beat, so the output registers are included to
make the wait end only when the host has every earlier response. Traffic
accepted after the inversion carries the new epoch and does not hold the
claim. One bit is enough because the sequencer runs one request at a time,
and the next claim inverts the epoch only after this one has seen the old
epoch drain.

Every far request carries the same bit. The far request queue entry takes
``sch_fau_maint_epoch`` when the request is accepted, and the tag takes it
from the entry when the request leaves the queue. The tag stays busy until
the last beat of its answer has been taken, so ``sch_fau_far_prior_open`` is
low when neither the queue head nor a busy tag holds the old epoch. A request
refused by the region check also counts until it is answered, which costs
the claim only that short answer. The sequencer leaves its wait when both
``sch_fau_host_prior_open`` and ``sch_fau_far_prior_open`` are low. Each is
formed from state that changes at the edge on which the last old response is
taken, so the sweep starts two cycles after that edge, within the four cycles
of the interface.

A far request accepted in the cycle of the inversion or later carries the new
epoch, and its region check runs a cycle later against a busy bit that was
set at least six cycles before, so a request on the region that is not
refused always carries the old epoch and is waited for.

Inside sch_fau
--------------

The unit is split into the modules below. The internal streams use the same
valid/ready rules as the unit interfaces.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``sch_fau``
     - wiring of the submodules
   * - ``sch_fau_host``
     - host AXI4 slave, wiring of its request and response sides
   * - ``sch_fau_host_req``
     - AR, AW and W queues, shape and region checks, AW/W join, the pick of
       one transaction per cycle, the unified request register and the
       refusal record
   * - ``sch_fau_host_rsp``
     - response slots, in-order responses per AXI ID, read data store, R and
       B selection, RUSER poison
   * - ``sch_fau_far``
     - far-atomic channel: tag tracking, a reused tag held until the earlier
       request is answered, alignment and region checks, READ2 beats
   * - ``sch_fau_region``
     - compare of one line address with every queue ring, the move log and
       every stash in use
   * - ``sch_fau_eng``
     - engine request round robin, a response buffer of 128 beats (two
       reserved for each request it issues) and response routing to the
       four ports
   * - ``sch_fau_alloc_in``
     - arrival arbiter over the three sources, request store, request id free
       list, waiting slots of the host and far-atomic sources and the pick
       for the tag lookup
   * - ``sch_fau_alloc_pool``
     - the eight waiting slots of engine requests, their line order and the
       oldest ready slot
   * - ``sch_fau_alloc``
     - tag compare and bypass of the last two commits, victim choice, way
       reservation, host reserve, claim of the oldest waiting request, victim
       drain, handoff to the scheduler
   * - ``sch_fau_alloc_lct``
     - tag banks, per-way queue counts (the conflict table), count of entries
       in use, tag valid and drain flags
   * - ``sch_fau_alloc_age``
     - acceptance order of the 16 waiting slots
   * - ``sch_fau_sched``
     - issue pipeline to the datapath, queue departures and busy ways
       reported to allocation
   * - ``sch_fau_sched_link``
     - per-request links of the arrival-order queues, new queue heads and
       their checks, move releases
   * - ``sch_fau_sched_way``
     - per-way queue pointers and readiness, line state, write counts, dirty
       and pinned ways
   * - ``sch_fau_sched_pick``
     - issue pick over the ways (write-backs first, then round robin) and the
       read of the picked queue head
   * - ``sch_fau_sched_fill``
     - fill requests and fill responses, error-log records of the scheduler,
       through the shared tag read port
   * - ``sch_fau_dp``
     - issue register, banked buffer with SECDED, fill-write queues, read
       interlock and the read, correct and operate stages of the atomic
       pipeline
   * - ``sch_fau_dp_commit``
     - stage 3 (buffer write, line write posting, immediate responses), write
       acknowledgment tracking, move-step sequencing and the response port.
       Its queues are the common flop FIFO ``sch_fifo``.
   * - ``sch_fau_maint``
     - flush and invalidate sweeps
   * - ``sch_fau_err``
     - merge of the error-log records of the submodules
   * - ``sch_fau_secded_enc``, ``sch_fau_secded_dec``
     - (72,64) SECDED encode and decode of one word

Parameters of sch_fau
~~~~~~~~~~~~~~~~~~~~~

The sizes of the unit are parameters of ``sch_fau``, passed by name to every
submodule and bound checker that needs them. Every width inside is derived
from them by ``$clog2``, so you can build the unit smaller, for a proof or a
layout, without editing its RTL. sch_top builds it with the defaults, and the
figures in the rest of this document are those of the defaults.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Parameter
     - Default
     - Meaning and legal values
   * - ``LINES``
     - 256
     - bucket-buffer lines, a power of two from 8 to 256. A way number must
       fit the eight-bit memory read tag, and the issue pick and fill search
       are at most 16 groups of 16 ways
   * - ``SET_WAYS``
     - 8
     - ways per buffer set, 2, 4 or 8 and at most ``LINES`` / 2. There are
       ``LINES`` / ``SET_WAYS`` sets, and a line's set is the low bits of its
       line address
   * - ``LCT_ENTRIES``
     - 128
     - conflict-table entries, the most lines with waiting requests, from
       ``HOST_RESERVE`` + 2 to ``LINES``
   * - ``HOST_RESERVE``
     - 16
     - entries kept for host single-line requests, 1 or more. Engine and far
       requests can use the other entries, at least two, so that a pair
       read fits
   * - ``FAR_TAGS``
     - 64
     - far-atomic tags, a power of two from 2 to 256. The far tag ports are
       ``$clog2(FAR_TAGS)`` bits wide
   * - ``HOST_SLOTS``
     - 32
     - host response slots, the most host transactions open at once, a power
       of two from 2 to 256
   * - ``RIDS``
     - 160
     - request IDs, from 4 to 1024, not necessarily a power of two
   * - ``ENG_RSP_BEATS``
     - 128
     - beats of the engine response buffer, a power of two from 4 to 256.
       Two are reserved for each open engine request
   * - ``MOVE_SLOTS``
     - 8
     - move contexts of the datapath, 2, 4 or 8

A set outside these ranges stops elaboration with a message from a parameter
check in ``sch_fau.v``. The smallest set that has been built and simulated is
``LINES`` 8, ``SET_WAYS`` 4, ``LCT_ENTRIES`` 4, ``HOST_RESERVE`` 2,
``FAR_TAGS`` 8, ``HOST_SLOTS`` 4, ``RIDS`` 16, ``ENG_RSP_BEATS`` 16 and
``MOVE_SLOTS`` 2, in the unit bench ``tb_fau_small``.

A request holds its ID from its acceptance until it is issued (a ``MOVE``
until its release), so the most IDs in use at once is ``HOST_SLOTS`` +
``FAR_TAGS`` + ``ENG_RSP_BEATS`` / 2, 160 at the defaults. ``RIDS`` defaults to that sum, so the request store and the
per-request queue links hold no entry that can never be used. With fewer IDs
the front-ends wait for a free one. The free list is a ring of ``RIDS``
entries whose pointers wrap by compare and whose fill level is a counter of
its own. When an ID is returned in the cycle the list head would read it, the
returned ID goes straight to the head. Because ``RIDS`` need not be a power of
two, an index of ``$clog2(RIDS)`` bits can name an entry past the end of the
request store and of the per-request arrays, and elaboration reports these
as possible reads past the end. No ID at or above ``RIDS`` is ever handed
out, so the reads never happen.

The buffer banks are selected by the low set bits of a way (three bits, or
fewer when there are fewer than eight sets), and the row within a bank is the
way number without those bits. The issue pick and the fill search split the
ways into groups of 2^ceil(w/2) ways, where w is ``$clog2(LINES)``, which
gives 16 groups of 16 ways at the defaults.

Unified request
~~~~~~~~~~~~~~~

``sch_fau_host``, ``sch_fau_far`` and ``sch_fau_eng`` each present requests to
``sch_fau_alloc`` as a unified request stream ``*_ureq_*`` with these fields.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``src``
     - 2
     - 0 host AXI, 1 far-atomic, 2 engine
   * - ``rid``
     - 10
     - source's request id: host response slot, far tag, or engine
       ``{client[1:0], tag[7:0]}``
   * - ``op``
     - 4
     - ``UOP_READ``, ``UOP_WRITE``, ``UOP_CAS64``, ``UOP_CAS128``,
       ``UOP_FAA64``, ``UOP_SWAP64``, ``UOP_READ2``, ``UOP_RD1``, ``UOP_RD2``,
       ``UOP_CAS``, ``UOP_KCU``, ``UOP_KCC``, ``UOP_MOVE`` (``sch_fau_uop.vh``)
   * - ``line0``, ``line1``
     - 42 each
     - line addresses; ``pair`` is set when two distinct lines are used
   * - ``pair``
     - 1
     - two-line request
   * - ``off0``, ``off1``
     - 3 each
     - 8-byte word (host atomics) or slot index (engine)
   * - ``wide``
     - 1
     - 16-byte slot or CAS128
   * - ``opa``, ``opb``
     - 128 each
     - compare and swap/add operands, or ``cmp`` and ``new``
   * - ``wdata``, ``wstrb``
     - 512, 64
     - host store data
   * - ``full``
     - 1
     - host store with every byte enabled (allocates without a fill)

Unified response
~~~~~~~~~~~~~~~~

``sch_fau_dp`` answers every request exactly once on ``sch_fau_ursp_*``:
``src``, ``rid``, ``status`` (``SCH_FST_*``), ``applied``, ``last`` and
``data`` (512). Two-line reads give two beats. The front-end named by ``src``
takes the response; each front-end reserves its response slot before it
presents a request, so it keeps its ready high.

Allocation to scheduler
~~~~~~~~~~~~~~~~~~~~~~~

``sch_fau_alloc_in`` writes the request's operands into the request store (a
RAM indexed by request id, ``RIDS`` entries). Once the request
has its ways and entries, ``sch_fau_alloc`` passes
``{req id, way0, way1, hit0, hit1, new-entry flags}`` to ``sch_fau_sched``,
which appends the request to the queue of each of its lines in the same cycle.

A line with a conflict-table entry always holds a buffer way, so the table is
kept per way: the entry of a line is the count of requests in its way's
queue, and ``LCT_ENTRIES`` bounds how many ways have a non-zero count.
The tag array is held in ``SET_WAYS`` banks with one line per set, one bank
per way of a set.

The queue counts take a commit one cycle after it is decided, to keep the
commit decision off the 256 counters. The commit stage registers a mask of
the ways that the committed request queues on, and each count adds its bit
in the next cycle. A way whose bit is set reads as in use in that cycle, both
to the next lookup and to the count of entries freed, so every allocation
decision is the same as with an immediate update. The checker keeps a shadow
of the counts updated in the commit cycle and asserts that each count plus
its pending bit equals the shadow, and that the in-use flag of every way
follows the shadow (``a_count_pending``, ``a_entry_shadow``).

A request id is taken from the free list when a front-end's request is
accepted and returned when the request has been issued (a ``MOVE`` when it is
released). A request that cannot get its entries or ways waits in a slot and
is retried, and the oldest waiting request holds the entries and ways that
free until it has all of them.

Host and far requests wait in four slots per source and are committed in the
order their source accepted them, so a waiting request holds up its source.
Engine requests wait in a pool of eight slots and are committed in any order
that keeps each line's order. A request records, when it is accepted, the
older engine requests that share one of its lines, and it goes to the tag
lookup only once these are committed or ahead of it in the lookup pipeline.
The oldest such request goes first. An engine request that fails waits seven
cycles before its next try, so a request that waits for a way in a crowded
set neither blocks the requests behind it nor takes every lookup cycle. The
oldest-waiting claim belongs to one engine slot, not to the whole source.

Age is the order in which ``sch_fau_alloc_in`` accepted the requests. The 16
waiting slots are numbered host 0 to 3, far-atomic 4 to 7 and engine 8 to
15, and ``sch_fau_alloc_age`` keeps one row per slot with the slots accepted
before it. The row of the claimant and the row of the request in the commit
stage are read in the first lookup stage, so the commit stage sees one
registered bit: whether its request is older than the claimant. A request
that fails takes the claim when none is held or when it is older than the
claimant. Until then, the ways and entries that the claimant still needs
are withheld from every younger request. An older request is not held back
by them.

The claimant draws its entries from its own pool, which is every entry of
the table for a host single-line request and the general entries
(``LCT_ENTRIES - HOST_RESERVE``) for any other request. The stage records
how many new entries the claimant needed at its last try, and a younger
request is held back by these rules:

* While the claimant's pool has fewer free entries than it needs, every
  younger request is held back, including one that would only join a line
  that already has an entry. The entries in use can then only drain, and the
  claimant gets its entries as soon as enough lines have emptied their
  queues.
* Otherwise a younger request takes new entries only if the claimant's need
  stays free in its pool afterwards. While a claimant outside the host pool
  needs entries, a younger host single-line request counts against the
  general entries, because an entry that it takes from the reserve keeps the
  general count down as long as it is in use.

A younger host request therefore uses the host reserve only while no
claimant outside the host pool is waiting for entries, and such a claimant
delays the host traffic behind it by the time its pool takes to drain. Both
rules read the registered claim and the registered count of entries in use,
so they add no path from the lookup stage. The checker asserts them with
the true count of entries in use (``a_claim_withheld``,
``a_claim_short_no_join``).

Fill requests to sch_mem issue at one per cycle. Waiting fills are picked in
allocation order from an eight-entry queue of allocations, so the two fills
of a pair read leave on consecutive picks. A fill that is not in that queue
(the queue was full, or the line is filled again after an error) is found by
a round-robin search over 16 groups of 16 ways, which gets at least one pick
in eight while it has work. The line address of a fill comes off the tag read port
one cycle after the fill is picked and is offered to sch_mem in that cycle. A
fill that sch_mem does not take moves to a one-entry hold register, and no
fill is picked while that register would still be full.

Scheduler to datapath
~~~~~~~~~~~~~~~~~~~~~

``sch_fau_sched`` issues a request whose lines are resident and which heads
every queue it is in, as ``sch_fau_exec_*``: the request store contents plus
``req id``, ``way0``, ``way1`` and an error code when a fill failed (the
datapath then answers ``MEM_ERROR`` or ``POISONED`` without touching the
buffer). Two issues to the same way are at least ``SCH_FAU_RMW_GAP`` cycles
apart, and the datapath guarantees that the second reads what the first wrote.
A single-line request leaves its queue when it is issued. A ``MOVE`` leaves
both queues only when the datapath reports ``sch_fau_dp_release`` for it.

The issue pipeline has three stages. The first picks a way: a write-back of
a dirty line goes first, and otherwise the next ready way above the one
picked last. The second reads the request store and checks the other line of
a two-line request, and the third presents the request on ``sch_fau_exec_*``.

To keep the read-modify-write gap, the pick leaves out the ways of the
requests in the second and third stages and of the request issued in the
cycle before. Each of the three sets is a registered mask of 256 bits that
moves along with its request, so the pick decodes no way number. The mask of
the second stage is decoded from the two ways of the picked head, which are
the same way for a single-line request or a write-back. The other way of a
two-line request, which the second stage checks, is registered with the pick
as the XOR of the picked way and the two ways of its head.

The second stage also keeps a one-hot copy of each of its way numbers: the
picked way, the other way and the two ways of the request. Each copy is
loaded with the decode of the number beside it, so the decode sits at the end
of the pick and not in front of the way state. Every way takes its issue,
write-back, departure and partner mark from its own bit of these copies, and
the check of the other line and the read of a fill error select through them
as well. A way tells whether the leaving request is also its tail by comparing
its own tail with the request id, so the new head of a queue is found without
reading the tail through the way number. With the decode of the way number at
every way, the design synthesized whole missed the period at the head
registers of the ways. ``sch_fau_sched_checker`` asserts in every cycle that
each copy is one-hot and has the bit of its number set.

A way is a candidate when its queue holds a ready head that is not blocked,
its line is usable, it is in none of the three masks, and, for a move, it has
no line write in flight and none owed. Every term is a register or a small
gate over registers. The usable-line flag and the no-write flag of each way are
loaded from the way's next state, so the pick never decodes a line state or
a write count. ``sch_fau_sched_way_checker`` asserts in every cycle that the
usable-line flag equals the decode of the line state. A new transition of
the line state must therefore be added to the flag's next-state terms as well.

The pick runs in 16 groups of 16 ways. Each group finds its first candidate
and reads that way's queue head at once, and the group of the way picked last
is selected by the registered pick, so the final choice only selects among 16
heads.

A two-line request often heads both its queues while one of its lines is
still being filled. When the second stage finds that other line not yet
usable, it drops the request and marks the way. A marked way stays out of
the pick until a fill of either line ends, a fill of any line fails, or the
way gets a new head. It also comes back two cycles after one in which no
other way could be picked. Without the mark, drops of requests that wait for
their second fill outnumbered the issues themselves under lookup load.

The datapath reports each posted line write and each acknowledgment, with the
way, so the scheduler can pin ways with outstanding writes and mark a line
dirty after a failed write. Fill data arrives from sch_mem at the scheduler,
which passes it with its way, unregistered, to the datapath's fill-write
queues. The datapath signals ``sch_fau_dp_fill_done`` with the way when the
line is written.

A way stays pinned for 16 to 32 cycles after each issue to it, so the
datapath must report the post of a request's line write within 16 cycles of
the ``sch_fau_exec`` handshake. The line writes of a ``MOVE`` are exempt,
because its queues hold the way until the release.

Line states
~~~~~~~~~~~

Each way of ``sch_fau_sched_way`` has a line state beside its queue. A
request is issued only on a way whose line is usable: resident, failed (the
request then gets the fill error) or, for a full-line store, taken without a
fill.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - ``WST_ABSENT``
     - the way holds no data. The tag may still be valid, and the next request
       on it starts a fill
   * - ``WST_FILLING``
     - a fill is requested or in flight
   * - ``WST_RESIDENT``
     - the buffer holds the line
   * - ``WST_FAILED``
     - the fill failed. The requests that were queued get the error, and the
       last of them ends the run
   * - ``WST_NOFILL``
     - a full-line store took the way without a fill
   * - ``WST_LOST``
     - the write-back of the line failed. The line serves no request and owes
       no write

A failed write marks the line dirty, and its write-back goes ahead of every
request in the pick. When the write-back fails too, the way records
``LINE_LOST`` and enters ``WST_LOST``. Requests that arrive meanwhile join
the queue. The way leaves ``WST_LOST`` once it has no write in flight, is no
longer pinned and is not in an issue stage, so no request issued before the
loss can write the buffer after card memory has been read again. It then
starts a fill if its queue holds a request and becomes ``WST_ABSENT``
otherwise. The tag stays valid, and allocation can evict the way as soon as
it is no longer busy. ``sch_fau_sched_checker`` asserts that a lost way is
neither issued nor written back before a fill or a full-line store.

Datapath pipeline
~~~~~~~~~~~~~~~~~

A request passes through the issue register (stage 0), the bank read
(stage 1), ECC correction and the operation (stage 2), and stage 3, which
writes the buffer, posts the line write and queues an immediate response.
Two-line requests take two passes. ``sch_fau_dp`` holds stages 0 to 2, and
``sch_fau_dp_commit`` holds stage 3 and everything that waits for a write
acknowledgment. The two halves meet at the signals below, and nothing between
them is registered twice, so the split adds no cycle. The write
acknowledgments, releases, responses and the datapath's error-log records
come from ``sch_fau_dp_commit`` and keep their ``sch_fau_dp_*`` and
``sch_fau_ursp_*`` names.

.. list-table::
   :header-rows: 1

   * - Signals
     - From, to
     - Meaning
   * - ``sch_fau_dp_<field>_s2``
     - dp, commit
     - the operated pass: ``valid``, the request fields, the new line, the
       response, the acknowledgment kind and the move and poison actions.
       Stage 3 takes it on the next edge without a ready
   * - ``sch_fau_commit_valid_s3``, ``_way_s3``, ``_write_s3``,
       ``_code_s3``, ``_clear_s3``, ``_move_s3``
     - commit, dp
     - the pass in stage 3, for the read interlock, the bank write, the
       poison bits and the move credit
   * - ``sch_fau_commit_rsp_count``, ``_post_count``, ``_ack_used``,
       ``_move_free``
     - commit, dp
     - fill levels of the response queue, post queue and acknowledgment
       table, and the number of free move contexts. The issue register takes
       a request only when the queues and the table have room for every pass
       in flight plus two, and a ``MOVE`` only when a context is left for it
       after the moves already in the pipeline
   * - ``sch_fau_commit_inject_*`` and ``sch_fau_dp_inject_take``
     - commit, dp
     - the next step of a move, which the issue register takes ahead of the
       scheduler. A step stays offered until it is taken

``sch_fau_dp_move`` holds the eight move contexts. Each write acknowledgment
of a step picks the next pass, which the issue register takes ahead of the
scheduler: the clear after the copy, a rewrite of the clear, the revert's
source pass, the revert, or the restore after a failed copy. When the last
write of a step fails (the restore, the revert's source write or the
revert's destination write), the context sets its rewrite flag and injects
again the pass that writes that line as the buffer holds it. These are the
restore and the revert for the destination, and the clearing pass for the
source, whose slot is already clear in the buffer. The context answers when a
rewrite succeeds, or after ``SCH_FAU_CLEAR_RETRIES`` failed rewrites with
``ack_lost`` set, which logs ``SCH_ERR_MOVE_CLEAR_LOST`` and sets bit
``SCH_MOVE_RSP_LOST_BIT`` of the response data. Both lines stay held until
the answer.

A pass of a step that finds its line poisoned leaves the bank alone and
posts a line that holds only its slot, taken from the victim or the
destination value of the context. It raises ``sch_fau_dp_poison_post_s2``,
and stage 3 then queues a word mask with the post, which sets
``sch_fau_mem_wr_strb``: the slot's one or two words for a move pass, and no
word for the write-back of a poisoned dirty line. Such a write-back loses the
change that the line owed, so its entry in the acknowledgment table carries a
blank flag, and its acknowledgment reaches the scheduler with ``err`` set
whatever card memory answered. The way then records ``LINE_LOST`` and leaves
the buffer as after a failed write-back. The same mark sets the
context's poison flag, which turns a final ``OK`` into ``POISONED``. On a
poisoned source the revert's source pass clears the slot instead and posts
with acknowledgment kind ``SCH_FAU_DP_AK_STAY``. Its acknowledgment ends the
step made, and a failure starts the source rewrites as a failed revert source
write does.

The revert's source pass posts the line with the victim back in its slot but
leaves the buffer as it is, so it does not write back a corrected line. It
therefore does not pulse ``sch_fau_reg_ecc_corr``. The step's next pass on
the line (the revert, or the rewrite of the source) reads the same error,
counts it and writes the corrected line back.

The issue register holds the way, line, fill error and no-read flag of its
current pass in registers of their own. They are loaded for the first pass
and loaded again with the second line's fields when the first pass leaves,
so the read interlock and the bank enables start from flops. A bank with a
read waiting in the issue register takes no fill write in that cycle, even
while the interlock holds the read, so the fill pick does not wait for the
interlock.

Block-owned lines
~~~~~~~~~~~~~~~~~

The host and far front-ends check every request against the regions that the
engine writes outside the serialization point. Each entry of the AR, AW and
far request queues is compared in the cycle after it is written, and the queue
head waits for that result. The queues hold four entries, so the extra cycle
does not lower the rate of one request per cycle on each channel. The line
address of the entry is also copied into a register of its own when the entry
is written, and a one-hot mask of the written slot is registered beside it, so
the check reads no queue entry and its result is written to the slot's
ownership bit through one level of enables. The check (``sch_fau_region``)
compares the line with each ring base above the ring size, 32 masked compares
of 42 bits with no carry chain, and compares it with the move log base and the
64 stash bases. A masked compare gives the same answer as an offset from the
base only for a base aligned to its ring size, which every ring in use has,
because an enable with an unaligned base is refused. The AR queue and the second line of a far request skip the stash
compare, because loads and ``READ2`` are served on a stash. The host side and
the far side have two checkers each (AR and AW, first and second line).

A refused host transaction takes a response slot that is done at once with
SLVERR and zero data, like a bad shape, and its record names
``HOST_REGION``. A refused far request is answered ``BAD_REQUEST`` in one beat
and leaves no record.

Error-log merge
~~~~~~~~~~~~~~~

The host front-end, the far front-end, the scheduler and the datapath each
give error-log records to ``sch_fau``, which holds one record per source and
sends one per cycle on ``sch_fau_reg_err_*``. No record is lost inside the
unit. The datapath cannot wait, so its record always goes first, and it
never finds its holding register full because it makes at most one record
per cycle. The other sources wait, through ``sch_fau_<s>_err_ready``, until
their holding register is free and none of their records is on the way:

* the host front-end holds a refused transaction (``HOST_BAD_SHAPE`` or
  ``HOST_REGION``) before it takes a response slot,
* the far front-end holds the channel ready low,
* the scheduler holds its next log record (``FILL_SLVERR``, ``FILL_POISON``,
  ``LINE_LOST``).

The other three sources are served round robin. A record that reaches the
error log while its FIFO is full is dropped there and counted in
``ERRLOG_OVERFLOW``, as the specification says. A record of the other
sources can wait here for as long as the datapath keeps sending records, so
the time of a record at the merge output is never used to order anything.
The drain answer takes its lost flag from the scheduler's record port
instead (`Maintenance, ECC and error log`_).

Internal signal lists
~~~~~~~~~~~~~~~~~~~~~

The submodules of sch_fau connect through the signals below. ``rqid`` is the
request-store index (``$clog2(RIDS)`` bits), ``way`` a buffer line index
(``$clog2(LINES)`` bits).

.. list-table::
   :header-rows: 1

   * - Signals
     - From, to
     - Meaning
   * - ``sch_fau_<s>_ureq_*`` (``s`` = ``host``, ``far``, ``eng``) and
       ``sch_fau_alloc_<s>_ready``
     - front-end, alloc
     - unified request (fields above)
   * - ``sch_fau_exec_valid`` / ``sch_fau_dp_exec_ready``, ``sch_fau_exec_*``
     - sched, dp
     - ``rqid``, ``src``, ``rid``, ``op``, ``line0``, ``line1``, ``way0``,
       ``way1``, ``pair``, ``off0``, ``off1``, ``wide``, ``opa``, ``opb``,
       ``wdata``, ``wstrb``, ``err`` (``SCH_MEM_*`` of a failed fill).
       ``SCH_UOP_WRBACK`` rewrites ``way0`` to memory and has no response.
   * - ``sch_fau_fill_valid`` / ``sch_fau_dp_fill_ready``, ``_way``, ``_data``
     - sched, dp
     - fill data to be written into the buffer
   * - ``sch_fau_dp_fill_done_valid``, ``_way``
     - dp, sched
     - the fill is in the buffer
   * - ``sch_fau_dp_wrpost_valid``, ``_way``
     - dp, sched
     - a line write of this way was posted to sch_mem
   * - ``sch_fau_dp_wrack_valid``, ``_way``, ``_err``
     - dp, sched
     - a line write of this way was acknowledged; ``err`` set for SLVERR
       (the line is then dirty until a ``WRBACK`` succeeds) and for the
       write-back of a poisoned line, which carries no byte
   * - ``sch_fau_dp_release_valid``, ``_rqid``
     - dp, sched
     - a ``MOVE`` has finished; it leaves both of its queues
   * - ``sch_fau_alloc_valid``, ``_rqid``, ``_pair``, ``_move``, ``_full``,
       ``_way0``, ``_way1``, ``_hit0``, ``_hit1``, ``_new0``, ``_new1``,
       ``_line0``, ``_line1``
     - alloc, sched
     - an accepted request in arrival order, one per cycle and without a
       ready. ``hit`` is set when the line was in the tag array, ``new`` when
       the request takes a new conflict-table entry
   * - ``sch_fau_sched_rs_ren``, ``_rqid`` and ``sch_fau_alloc_rs_*``
     - sched, alloc
     - request store read, data one cycle later
   * - ``sch_fau_sched_tag_way`` and ``sch_fau_alloc_tag_line``
     - sched, alloc
     - tag array read for fill addresses, write-backs and log records, line
       one cycle later
   * - ``sch_fau_sched_busy``
     - sched, alloc
     - 256 bits, the ways pinned by a fill, posted writes, a dirty or lost
       line, a pending log record, a ``MOVE`` in progress or a recent issue
   * - ``sch_fau_sched_issue_leave0_*``, ``_leave1_*``,
       ``sch_fau_sched_release_leave0_*``, ``_leave1_*``
     - sched, alloc
     - ``valid`` and ``way``: a request left the queue of the way at issue or
       at a ``MOVE`` release; the entry is freed when the count reaches zero
   * - ``sch_fau_sched_rqfree0_*``, ``_rqfree1_*``
     - sched, alloc
     - ``valid`` and ``rqid``: request ids returned to the free list
   * - ``sch_fau_maint_sweep_valid`` / ``sch_fau_alloc_sweep_ready``,
       ``_set``, ``_base``, ``_mask``
     - maint, alloc
     - one set of an invalidate sweep; lines of the region are marked
       draining and dropped once unpinned
   * - ``sch_fau_alloc_inval_busy``
     - alloc, maint
     - a line marked draining is not yet dropped
   * - ``sch_fau_maint_flush_start`` and ``sch_fau_sched_flush_busy``
     - maint, sched
     - the count of posted writes of every way is taken, and busy holds until
       that many of each way have been acknowledged
   * - ``sch_fau_sched_err_*``
     - sched, sch_fau and maint
     - error-log records ``FILL_SLVERR``, ``FILL_POISON`` and ``LINE_LOST``
   * - ``sch_fau_sched_log_busy``
     - sched, maint
     - a record has left the log pick and is not yet through the record port
   * - ``sch_fau_<s>_err_ready`` (``s`` = ``host``, ``far``, ``sched``)
     - sch_fau, front-ends and sched
     - the source may start an error-log record
   * - ``sch_fau_ursp_*`` and ``sch_fau_<s>_ursp_ready``
     - dp, front-ends
     - unified response; ``src`` selects the front-end

Engine units
------------

An operation lives in a context of sch_ctx from the moment sch_qm hands over
its command until sch_ctx hands its completion to sch_cpl, one cycle before
the context is free again. sch_cpl keeps only the CQ entry from then on.
sch_ctx sequences it: descriptor read, checks, hashing, the same-key chain,
the stash directory, the pair read and compare, the direct CAS, key-conditional
update and clear, and the hand-off to sch_bfs and sch_mov. The full key is
needed only by the pointer-table compare, so the key store (128 x 512 bits)
sits in sch_cmp, and sch_ctx keeps a short record per context (queue, SQ slot,
command id, opcode, table, key length, inline key and value, buckets, tag and
state). The tables below fix every stream between the engine units. Each
stream is named ``sch_<from>_<to>_<channel>_<field>``; a ready is named after
the receiver (``sch_<to>_<from>_<channel>_ready``). A stream without a ready
is a pulse that the receiver always takes.

Queues and commands
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stream
     - Fields
     - Meaning
   * - ``sch_qm_ctx_cmd`` (ready)
     - ``queue`` 4, ``sqslot`` 16, ``cmd`` 1024
     - a command in arrival order; sch_qm releases a fenced command only when
       every earlier command of its queue has completed
   * - ``sch_qm_cpl_ferr`` (ready)
     - ``queue`` 4, ``sqslot`` 16, ``status`` 8
     - the first command of a queue, in SQ order, whose line read returned
       SLVERR or poison: sch_cpl writes a ``FETCH_ERROR`` entry. The commands
       behind it get no entry
   * - ``sch_cpl_qm_done`` (pulse)
     - ``queue`` 4
     - one command of the queue has completed: its entry is staged in sch_cpl
       (fence accounting and ``Q_STATUS.INFLIGHT``). There is one pulse for
       each command passed on ``sch_qm_ctx_cmd`` and none for a
       ``FETCH_ERROR`` entry
   * - ``sch_reg_qm_sqtail``, ``sch_reg_qm_cqhead``, ``sch_reg_cpl_cqhead``
       (pulses)
     - ``queue`` 4, ``value`` 16
     - doorbell writes; sch_qm frees reserved CQ slots and sch_cpl clears the
       queue's interrupt on a CQ head doorbell
   * - ``sch_reg_q_*`` (static buses)
     - per queue: ``enable``, ``sqbase`` 42, ``cqbase`` 42, ``sqlog2`` 5,
       ``cqlog2`` 5, ``coal_count`` 8, ``coal_timer`` 16
     - queue setup registers, as 16-entry flat buses (queue ``q`` in bits
       ``q*W +: W``)
   * - ``sch_qm_reg_q_*`` (static buses)
     - per queue: ``sqhead`` 16, ``inflight`` 8, ``idle`` 1, ``ferr`` 1
     - ``SQ_HEAD``, fetched commands not yet completed, no fetched command
       left, and the fetch error stop (``FETCH_ERR``)
   * - ``sch_cpl_reg_q_*`` (static buses)
     - per queue: ``cqtail`` 16, ``phase`` 1, ``idle`` 1, ``cqerr`` 1
     - ``CQ_TAIL``, phase of the next entry, every entry written, and the CQ
       write error stop (``CQ_ERR``)
   * - ``sch_cpl_qm_cqerr`` (static)
     - 16
     - the CQ write error stop of each queue, the same bits as
       ``sch_cpl_reg_q_cqerr``. sch_qm fetches nothing for a queue while its
       bit is set
   * - ``sch_qm_reg_q_idle``, also read by sch_cpl as ``sch_qm_cpl_q_idle``
       (static)
     - 16
     - no fetched command of the queue is left without a staged entry.
       sch_cpl then writes the queue's gathered line. The bit follows the
       staging by three cycles

sch_qm keeps 64 fetched commands (``SCH_QM_BUF_CMDS``) in two 1R1W RAMs, one
for each line of a command, and one queue holds at most 32 of them. A fetch
starts at the queue's fetch pointer and ends at the end of its 512-byte
region of the SQ and never wraps. Each command is read as two line reads
with tag ``{0, entry[5:0], line}``, which bounds the reads of sch_qm in
flight at 128. A queue with a CQ of 2^c entries has at most 2^c - 1 entries
reserved or not yet released by the CQ head doorbell, because a doorbell
that releases a whole ring would repeat the old head.

``SQ_HEAD`` advances when both lines of a command are in the buffer. A scan
pointer per queue walks the queue's list in SQ order and passes one arrived
command per cycle, so a slot is handed back to software only after its data
has been read, and a command whose reads return out of order waits for the
ones before it. A command issues to sch_ctx only after the scan has passed
it. ``Q_STATUS.INFLIGHT`` counts the scanned commands still in the buffer
plus those issued and not yet completed, so it never exceeds the commands
that ``SQ_HEAD`` shows as fetched less those completed. The queue's idle bit
also waits for the line reads still in flight. A failed command stops the
scan, which leaves ``SQ_HEAD`` on it.

Register unit
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``sch_reg``
     - wiring, the error-source merge and the busy vectors for sch_fau
   * - ``sch_reg_slave``
     - AXI4-Lite handshakes, the row clear after reset, the address decode and
       the one-access-at-a-time sequence
   * - ``sch_reg_global``
     - global registers, ECC counters and event interrupts
   * - ``sch_reg_desc``
     - descriptor RAM, descriptor checks and the stash base flops
   * - ``sch_reg_tables``, ``sch_reg_maint``, ``sch_reg_queues``,
       ``sch_reg_stats``, ``sch_reg_errlog``
     - table state, flush and invalidate, queue registers, statistics, error
       log
   * - ``sch_reg_claim``
     - region drains that start a time of use

A queue enable that passes its checks sets the queue's claim bit, which
joins ``sch_reg_fau_queue_busy``, and hands the SQ and CQ regions to
``sch_reg_claim``. A table enable while ``sch_reg_desc_locked`` is zero for
every table claims the move log in the same way, and no table's enable goes
to sch_ctx while that claim runs. ``sch_reg_claim`` sends one
``SCH_MNT_CLAIM`` that names both regions (the move log twice) through
``sch_reg_maint``, which serves it ahead of the table flushes and
invalidates. The claim ends with the answer of that drain, and its
``sch_fau_reg_mnt_lost`` says whether a line of either region was lost. The
``SCH_ERR_LINE_LOST`` record itself still goes to the error log, and it can
arrive there after the claim has ended. The register unit then answers the
write: OKAY
with the queue's ``ENABLE`` set, or SLVERR with the claim bit cleared (for a
table, ``ENABLE`` and the pending enable cleared) when a line of a claimed
region was lost. The slave holds every other access until then.

Descriptors and table state
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stream
     - Fields
     - Meaning
   * - ``sch_ctx_reg_desc`` (pulse)
     - ``table`` 6
     - descriptor read
   * - ``sch_reg_ctx_desc`` (pulse, two cycles later)
     - ``row`` ``SCH_DESC_W``, ``ready`` 1
     - the descriptor row and the table's ``TABLE_STATUS.READY``
   * - ``sch_ctx_reg_inflight`` (pulse)
     - ``table`` 6
     - an operation of the table was accepted (sch_cpl's statistics event
       counts it down)
   * - ``sch_reg_ctx_enable`` (ready)
     - ``table`` 6
     - a table was enabled: run the move-log repair and the stash directory
       rebuild
   * - ``sch_ctx_reg_ready`` (pulse)
     - ``table`` 6, ``stash_error`` 1
     - the enable sequence of the table has ended. The table is ready and
       accepts commands, or with ``stash_error`` its enable failed
   * - ``sch_ctx_reg_resize`` (pulse)
     - ``table`` 6
     - set the table's resize request

Hash, compare and key store
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stream
     - Fields
     - Meaning
   * - ``sch_ctx_hash_req`` / ``sch_hash_ctx_rsp`` (ready)
     - as the ports of sch_hash
     - key hash, four cycles, one per cycle
   * - ``sch_bfs_hash_req``, ``sch_mov_hash_req`` / ``sch_hash_bfs_rsp``,
       ``sch_hash_mov_rsp`` (ready)
     - as the ports of sch_hash
     - other bucket and tag of every slot of a bucket line
   * - ``sch_ctx_cmp_key`` (pulse)
     - ``ctx`` 7, ``key`` 512, ``keylen`` 7
     - write the key store at allocation
   * - ``sch_ctx_cmp_setup`` (pulse)
     - ``ctx`` 7, ``mode`` 1, ``tag`` 16, ``stash`` 1
     - how to compare the next read data of this context; sent before the
       read is issued to sch_fau
   * - ``sch_fau_cmp_rsp`` (ready)
     - as the engine response
     - bucket or stash line data of a context's ``RD2`` or ``RD1``
   * - ``sch_cmp_ctx_rsp`` (ready)
     - ``ctx`` 7, ``status`` 3, ``hit`` 1, ``hit_bucket`` 1, ``hit_slot`` 3,
       ``hit_data`` 128, ``dup`` 1, ``dup_bucket`` 1, ``dup_slot`` 3,
       ``dup_data`` 128, ``free`` 1, ``free_bucket`` 1, ``free_slot`` 3,
       ``fp`` 4
     - compare result of a pair (bucket 0 is the primary) or of one stash
       line; ``status`` is ``SCH_FST_*`` of the read or of a record fetch
   * - sch_mem read client ``cmp``
     - as the memory client ports
     - record fetch for pointer tables
   * - ``sch_cmp_reg_err`` (pulse)
     - ``code`` 8, ``info`` 48
     - error-log record ``SCH_ERR_RECORD_ERROR`` with the byte address of a
       record line that returned SLVERR or poison
   * - ``sch_cmp_ctx_raw`` (pulse)
     - ``tag`` 8, ``status`` 3, ``data`` 512
     - an ``RD1`` of sch_ctx whose tag has bit 7 set, passed on whole one
       cycle after its beat instead of being compared

sch_cmp numbers the slots of a pair in bucket order, primary bucket first,
and reports the first slot that holds the key as ``hit``, the second as
``dup`` and the first empty slot as ``free``. Every slot of a stash line is
in bucket 0. An inline slot holds the key when its key word equals bits 63:0
of the stored key. A pointer slot that is not empty and carries the setup tag
is a candidate, and sch_cmp reads its record's first line and compares the
key length and the key bytes. A candidate whose record holds another key is
counted in ``fp``, which saturates at 15. ``status`` is the first error of
the line beats, else the error of a record fetch (``MEM_ERROR`` for SLVERR,
``POISONED`` for poison), else ``OK``. The other fields are meaningful only
with ``OK``. When two record fetches fail, which of their errors is reported
is free.

A pointer compare holds one of 16 compare jobs from its first beat to its
result, and sch_cmp stops taking beats while no job is free. Inline lines
are compared at one beat per cycle, so the ``cmp`` response port is not held
while sch_ctx takes the results. The key store and the setup of a context
must not be written between the first beat of its read and its result.

When a table is enabled, sch_ctx rebuilds its stash directory with one
``RD1`` per stash line (eight for an inline table, four for a pointer table),
tagged ``{1, 0000, line}``. sch_cmp passes each of these lines back on
``sch_cmp_ctx_raw``, and sch_ctx takes the tag of every used slot from the
line, hashing inline keys again for theirs. The rebuild writes nothing. A
line whose read fails is logged as ``SCH_ERR_STASH_READ`` with the table,
and the rebuild still reads the other lines and writes the row. It then ends
with ``sch_ctx_reg_ready_stash_error`` set beside ``sch_ctx_reg_ready_valid``,
so sch_reg clears the table's ``ENABLE`` and sets ``STASH_ERROR`` instead of
``READY``. The row is never read while the table is not ready, and the next
enable writes it again.

sch_ctx handles one event per cycle in a three-stage dispatcher: select,
decide, and push into one of three request queues (``fau``, ``bfs``,
``cpl``). Responses from sch_fau, sch_cmp and sch_mov are taken before
refused commands, and refused commands before the next pair read of a
context that has left its same-key chain. A lookup costs two events (pair
read and compare result), which is 0.75 events per cycle at the lookup
target.

The select stage reads the event's record and the stash directory row of the
event's table, and the decide stage uses both in the next cycle. Neither
address waits for the choice of event, which depends on the room check. The
record macros (40 of them, for the record and the hash record) are read at
the context of the first valid candidate in the order of the choice (the
heads of the three response streams, the oldest refused command and the
picked context). That candidate is the event whenever one is taken, and the
read is unused otherwise. The table of every candidate is read from the
context table in parallel, and the choice only selects one of the five. The
chosen context loads only ``ctx_s1``.

The ``fau`` and ``bfs`` queues (``sch_ctx_queue``) hold 128 requests in a
1R1W RAM behind a four-entry flop head, and a context has at most one request
queued or outstanding, so they never fill. A response therefore waits only
while the eight-entry ``cpl`` FIFO holds more than five completions, and
sch_cpl drains that FIFO without waiting for sch_ctx. This matters because
sch_fau stops issuing engine requests while its undelivered responses fill
its response buffer. A pair read is taken only while at most three requests
are in the ``fau`` queue or still in the dispatcher pipeline, so that the
requests that responses make do not wait behind many pair reads. That count
is kept in a register (``fau_waiting``) from the queue's pushes and pops and
the pipeline's valids, so the choice does not wait for an adder.

No output of sch_ctx has a combinational path from an input. The ``fau``
response ready is the room check alone, and the ``cmp`` and ``mov`` responses,
which the dispatcher takes only behind a ``fau`` response, pass through
one-entry skid registers (``sch_ctx_skid``) that are ready while empty. A lock
request that meets a hash result is parked in a skid register of the CAM, and
the hash port takes no result in the next cycle, so the lock enters then and a
stream of results cannot starve sch_mov.

The hash port (``sch_ctx_hash_port``) merges the key hashes of new commands
with the rehash of stash keys during an enable, keeps its choice while a
request waits, and tracks the owner of every hash in flight in an
eight-entry FIFO. The enable sequence (``sch_ctx_enable``) drives its
descriptor read, stash line reads and hash requests from registers, because
each of them selects a whole shared port, and it hashes only the used inline
entries, lowest first.

Search, move and stash
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stream
     - Fields
     - Meaning
   * - ``sch_ctx_bfs_req`` (ready)
     - ``ctx`` 7, ``table`` 6, ``mode`` 1, ``log2`` 5, ``base`` 42,
       ``seed1`` 32, ``seed2`` 32, ``kick`` 4, ``budget`` 9, ``bucket1`` 30,
       ``bucket2`` 30, ``new`` 128, ``keytag`` 16
     - search for a path from the two full candidate buckets; ``new`` is the
       slot content of the key being inserted
   * - ``sch_bfs_mov_path`` (ready)
     - the request fields, ``found`` 1, ``length`` 4 (moves, 0 to 8),
       ``bucket`` 9 x 30, ``slot`` 9 x 3
     - entry 0 is the root (a candidate bucket and the slot the new key
       takes), entry ``length`` the bucket with the free slot
   * - ``sch_mov_ctx_lock`` (ready) / ``sch_ctx_mov_lock`` (pulse)
     - ``mslot`` 4, ``table`` 6, ``bucket`` 30 (lower of the victim's pair),
       ``tag`` 16 / ``mslot`` 4, ``granted`` 1
     - take a move lock for a victim key in the same-key CAM; refused when the
       key is locked or has an operation in flight
   * - ``sch_mov_ctx_unlock`` (pulse)
     - ``mslot`` 4
     - release the mover slot's lock
   * - ``sch_mov_ctx_done`` (ready)
     - ``ctx`` 7, ``status`` 3 (``SCH_MOV_*``), ``kicks`` 4
     - the path finished, was abandoned (the context retries the search or
       goes to the stash) or failed with a memory error
   * - ``sch_ctx_mov_repair`` (ready) / ``sch_mov_ctx_repair_done`` (pulse)
     - ``table`` 6, ``mode`` 1, ``base`` 42 / ``table`` 6
     - run the move-log repair of a table being enabled
   * - sch_mem read and write client ``mov``
     - as the memory client ports
     - move log lines
   * - ``sch_reg_mov_logbase`` (static)
     - 42
     - line address of move log line 0 (``MOVE_LOG_BASE``)

sch_bfs holds eight searches, each with its request fields, level counters
and read count in flops. The searches share one issue pipeline, one landing
buffer for bucket data and one expansion stage.

.. list-table:: sch_bfs memories
   :header-rows: 1

   * - Memory
     - Size
     - Contents
   * - Parent store
     - 8 banks of 256 x 42
     - per node: bucket, parent reference, slot in the parent. Bank is node
       id bits 2:0, row is search and node id bits 7:3
   * - Index of buckets read
     - 1,024 x 188, and 1,024 row flags
     - row = search and bucket bits 6:0. Eight tags (bucket bits 29:7) and a
       fill count of 0 to 8
   * - Landing buffer
     - 64 x 515
     - line and status of each bucket read in flight

The issue stage picks one search per cycle in turn, a starting bucket first
and then the next node of the current level, and reserves a landing entry.
The node's bucket leaves the parent store one cycle later and is looked up in
the index. In the third cycle the index answers. A bucket already recorded is
skipped and frees its landing entry. So is a node that arrives after the read
count has reached ``budget``, since the two cycles of the pipeline can hold
nodes issued before the budget ran out. Any other bucket is queued as an
``RD1`` and recorded in the next free way of its set, unless the set is full.
The index row written in one cycle is forwarded to a lookup of the same row
in the next, because the RAM returns the old row then. The row flags of a
search are cleared when it starts, and a row whose flag is clear reads as
empty, so the RAM itself is never cleared.

A landed bucket with a free slot ends its search at the lowest free slot. A
bucket without one, below the kick limit, goes to sch_hash, and the expansion
stage writes the distinct other buckets of its slots into the parent store in
slot order while the search holds fewer than 256 nodes. A level is complete
when its last node has been issued and every read and expansion of it has
finished. The next level is then the nodes added meanwhile.

An ended search is walked back from its free end, one parent-store read per
level, and the finished path is checked for a bucket that appears twice. Such
a path is handed over with ``found`` clear. The search slot is free as soon as
the walk has read the store.

The read address of the parent store comes from flops, not from the issue
pick. Each bank keeps its own registered copy of the next node id of all
eight searches, and the pick only selects one of them in each bank, so no
net drives the address pins of all 64 macros. The budget and level flags that
the pick reads (``sch_bfs_spent``, ``sch_bfs_open``) are registered from the
next values of the read count and the level counters, and the walk's read
flag is a register with one copy per bank. The pick and its outcome are the
same as with the flags decoded from the counters.

The landing queue keeps its oldest entry in a head register, from which the
owner fields of the entry are read, and a landing goes straight into that
register when it is free and the queue is empty. The expansion stage counts
the live children ahead of each slot when the hash result arrives, so a
child is numbered and accepted from that count and the search's node count
without a chain through the slots.

sch_mov has 16 path slots. Slot ``s`` uses move log line ``s`` and move
lock ``mslot`` = ``s``, and the same-key CAM of sch_ctx holds one lock entry
for each slot after its 128 context entries. A slot writes the path to its
log line, waits for the acknowledgment, and then works from the free end one
step at a time: an ``RD1`` of the victim's line, a hash request that carries
the victim alone in its slot position, the lock request, and the ``MOVE``.
After the last step it
sends a ``CAS`` of ``new`` into the root slot, expecting the slot empty, and
then writes the log line as all zeros. The slot turns idle as soon as that
write is sent and can take the next path, whose log write sch_mem keeps in
order behind the clear. A ``MOVE`` answered with bit 0 of its data set
leaves the log line valid: the slot sends no clear, gives its result and
parks. A parked slot takes no path and counts as untouched for the repair,
and it turns idle when ``sch_mov_ctx_repair_done`` names its table. The result waits in a register of the slot until the
clear is acknowledged, so a command still completes only after every write of
its path. A path with ``found`` clear is
answered at once with ``SCH_MOV_NO_PATH``. A path of length 0 is the ``CAS``
alone, without a log write. ``kicks`` in the result counts the move steps
that completed, whatever the status.

While all 16 slots are parked, the mover still takes paths, but into a bypass
register (``sch_mov_bypass_*``) instead of a slot. The register answers on the
next free result cycle, ahead of the slots, with ``SCH_MOV_MEM_ERROR`` when
``found`` is set and ``SCH_MOV_NO_PATH`` when it is clear, and ``kicks`` 0.
``sch_mov_bfs_path_ready`` stays low while the register holds an answer, so
such paths are taken at most every other cycle. A path that waited for a
slot here would keep its table's in-flight count above zero, and the enable
whose repair frees the slots would be refused.

.. list-table:: Path results
   :header-rows: 1

   * - Event
     - Status
   * - the final ``CAS`` is answered ``OK``
     - ``SCH_MOV_DONE``
   * - the victim slot is empty, its other bucket is not the next bucket of
       the path, its lock is refused, or a ``MOVE`` or the ``CAS`` answers
       ``CMP_FAIL``
     - ``SCH_MOV_ABANDONED``
   * - the log write returns SLVERR (no step has been made)
     - ``SCH_MOV_ABANDONED``
   * - an ``RD1``, ``MOVE`` or ``CAS`` answers ``MEM_ERROR`` or ``POISONED``
     - ``SCH_MOV_MEM_ERROR`` or ``SCH_MOV_POISONED``
   * - the path arrives with ``found`` set while all 16 slots are parked
     - ``SCH_MOV_MEM_ERROR``

Engine and hash requests of a slot carry the slot number as their tag. The
repair uses engine tag 16. A log write carries the line number as its tag,
with bit 4 set when the repair writes it, and a log read carries the line
number. Bit 5 of a slot's log write alternates from one write to the next,
so that the acknowledgment of a path's clear is told apart from that of the
next path's log write.

A slot spends nearly all of its time waiting for card memory. At a memory
latency of L cycles a one-step path holds its slot for about 5L cycles: L for
the log write, L for the ``RD1``, 2L for the copy and the clear of the
``MOVE``, and L for the final ``CAS``. Sixteen slots at L = 120 carry about
one path every 36 cycles.

The repair reads the 16 log lines in order, with one read in flight. For
a line that holds a path of the table being enabled (2 to 9 nodes), it reads
each pair of consecutive nodes with one ``RD2`` and clears node ``n`` with a
``KCC`` when both slots hold the same non-empty content. It then writes the
line as zeros, unless a path slot has taken that line since the repair
started, because that path's own log write replaces it.

sch_mov writes these error-log records, each with the byte address of the
log line: ``SCH_ERR_WRITE_SLVERR`` for a log write that returns SLVERR, and
``SCH_ERR_FILL_SLVERR`` or ``SCH_ERR_FILL_POISON`` for a log read of the
repair that returns SLVERR or poison. The repair skips such a line.

Completion and statistics
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Stream
     - Fields
     - Meaning
   * - ``sch_ctx_cpl_done`` (ready)
     - ``queue`` 4, ``sqslot`` 16, ``cmdid`` 32, ``status`` 8,
       ``result`` 64, ``kicks`` 4, ``opcode`` 8, ``table`` 6, ``retries`` 3,
       ``stash`` 1, ``fp`` 4, ``counted`` 1
     - a finished operation, after every sch_fau response of its context;
       ``counted`` says it was counted in flight. sch_ctx frees the context
       in the next cycle
   * - ``sch_cpl_reg_stat`` (pulse)
     - ``table`` 6, ``opcode`` 8, ``status`` 8, ``kicks`` 4, ``retries`` 3,
       ``stash`` 1, ``fp`` 4, ``counted`` 1
     - statistics event and in-flight count-down
   * - ``sch_reg_cpl_event_irq`` (static)
     - 16
     - error-log and resize events routed to queue interrupts
   * - sch_mem write client ``cpl``
     - as the memory client ports
     - CQ lines

sch_cpl stages each entry in one of two line buffers of its queue, one RAM
bank per entry position, and counts the command done for sch_qm in the next
cycle. A line is queued for writing when its fourth entry is staged, when
``sch_qm_cpl_q_idle`` shows the queue's bit, or 256 cycles after its first
unwritten entry (``SCH_CPL_LINE_CYCLES``). A full line goes ahead of a
partial one in the same cycle, and partial lines are taken one per cycle,
lowest queue first. An entry position is not staged again until the queued
write has read it. Each line write carries one of 256 tags, and its
acknowledgment counts the entries written for the interrupts and
``Q_STATUS.IDLE``.
