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
a rule speaks of a fetch or a buffer entry, from a few named signals inside
the unit.

Every proof also has a cover task. It must reach each cover statement of its
harness, which shows that the assumptions leave the cases of the rules
reachable.

Running the proofs
------------------

``make formal`` runs every task of ``formal/proofs.list`` in turn and prints
one line per task with its result, its method and depth, its engine and its
run time. A task passes only when SymbiYosys reports ``PASS``. A failure, an
``UNKNOWN`` result, an error, a missing tool or script, and a task that runs
past ``FORMAL_TIMEOUT`` seconds (1800 by default) all fail the target. You can
run some tasks by name, for example ``make formal PROOFS="qm_bmc qm_cover"``.
Each task works in ``build/formal/<unit>_<task>/`` and writes its log to
``build/formal/<unit>_<task>.log``, where a failed assertion names its line
and the counterexample trace.

A ``bmc`` task is a bounded proof: no input sequence of up to the stated
number of cycles from reset breaks an assertion. A ``prove`` task is
unbounded.

sch_qm
------

The queue manager is proved at its full size, because its sizes are fixed
localparams. Two queues can be enabled, which is the smallest case where one
queue can hold its share of the buffer while the other competes for the rest.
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
     - No queue holds more than 32 of the 64 buffer entries, counted from the
       entry allocations and releases.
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

The ``prove`` task reads the harness with ``HOLD_ONLY`` defined, which keeps
the line read and command holds alone, and proves them for every depth. The
fetch error hold stays with the bounded rules, because its induction step
starts from states where one queue head can both issue and fail, which reset
never reaches, and no helper invariant for that has been written.

sch_mov
-------

The mover is proved against an abstract memory of four inline buckets of four
slots, at line addresses 0 to 3, and abstract neighbours that answer in any
order of cycles:

* The far-atomic unit takes one request at a time and answers it atomically
  when it responds. ``RD1`` returns the line. ``CAS`` writes when the whole
  slot equals ``cmp``. ``MOVE`` copies the victim and clears the source when
  the source equals ``cmp`` and the destination key is zero, as "Move steps"
  of the specification describes, and answers ``CMP_FAIL`` otherwise. Any
  answer can instead be ``MEM_ERROR`` or ``POISONED`` with nothing written.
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
every key and value apart and keeps the solver fast. Every other slot starts with any content whose key
is not the tracked one.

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

The move-log repair at table enable, pointer tables and resets in mid-run are
not part of this proof.

Results
-------

The table gives the runs of each task on this machine while many other jobs
shared its eight cores, so the run times are long and vary from run to run.
Each task was run with ``sby`` as ``make formal`` runs it, and ``qm_prove``
was also run through ``make formal PROOFS=qm_prove``.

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
       in the buffer at 13, a fetch error taken at 16, and a fenced command
       after a completed one at 24
     - smtbmc yices
     - 1,051 s
   * - ``qm_bmc``
     - PASS to depth 20
     - bounded, every assertion at cycles 0 to 19 after reset
     - smtbmc yices
     - 1,535 s
   * - ``qm_prove``
     - PASS
     - unbounded, k-induction of depth 3, read and command holds
     - smtbmc yices
     - 125 s, 137 s under ``make formal``
   * - ``mov_cover``
     - not finished
     - a move of the tracked key reached at cycle 20. A finished path was not
       reached by cycle 20, and the run was stopped at its limit of an hour
     - smtbmc bitwuzla
     - 1,550 s to cycle 20
   * - ``mov_bmc``
     - not finished
     - bounded to depth 24. Cycles 0 to 15 passed, and the run was stopped
       at its limit of an hour
     - smtbmc bitwuzla
     - 3,500 s to cycle 15

The first run of ``qm_bmc`` was set to depth 24. It had passed every cycle
up to 19 after 1,535 s, which is the proof of depth 20 that the script now
asks for, and cycle 20 after 2,420 s, and it was stopped at its limit of an
hour. The fenced command that waits for a completed one is
first reachable at cycle 24 (``qm_cover``), so within the bound of 20 the
fence rule is checked only for fenced commands with nothing to wait for.
Within 20 cycles a queue fetches a few commands at most, so the share of 32
entries is checked far from its limit. Reaching it takes at least 64 line
reads.

The first move of the tracked key is reachable at cycle 20 (``mov_cover``),
because a path goes through its log write, the victim read, the hash and
the lock first. ``mov_bmc`` asks for depth 24, which covers one move step, and
had not finished, so ``make formal`` fails on it, as it does on
``mov_cover``. The cycles it has passed cover the log write, the victim
read, the hash and the lock request only.

Simulation counterparts
-----------------------

The sch_qm rules are also concurrent assertions of ``sch_qm_checker``, which
runs in every simulation: ``a_fetch_size``, ``a_share``, ``a_fence``,
``a_sq_order``, ``a_rd_hold``, ``a_cmd_hold`` and ``a_ferr_hold``. The sch_mov
properties need a model of card memory, so in simulation they are checked by
the dump check after each test and by the reference model, not by a checker.

Not covered
-----------

The sch_fau proof of the requirements (four line entries and eight tags) has
not been written. The sch_qm proof does not cover queue disable and re-enable,
CQ write errors, more than two queues, or the progress rule that a queue with
a full CQ never holds up the others.
