Schooner-CHE interface specification
====================================

Schooner-CHE is a cuckoo hash-table engine and far-atomic unit placed at the
memory-side point of coherence of a CXL memory card. The card's coherence
controller forwards every host access to a table line to the block, and the
engine's own accesses to table lines pass through the same serialization
point, so host atomics and the engine's displacements are ordered in one
place. The engine runs lookup, insert, upsert and delete commands for 64
tables from 16 submission and completion queue pairs kept in card memory.
Card memory is reached through two AXI4 masters.

This document describes what you see at the block's ports, in card memory and
in its registers. It is written so that you can build a reference model and
tests from it without reading the RTL. Where requests can meet on one address
or resource, it gives the outcome, or says that the order is free.

Clock and reset
---------------

The block has one clock, ``clk``, at 400 MHz, and one active-low asynchronous
reset, ``rst_n``. Every port is synchronous to ``clk``. The block and its AXI
peers (the coherence controller and the memory controllers) form a single
reset domain, and there is no other clock domain to reset on its own.

While ``rst_n`` is low, every valid and ready output of the block is low, so
no port accepts or offers a transfer, and every ``irq`` output is low. After
``rst_n`` is released the block clears its internal state, which can take a
few hundred cycles. Every request channel accepts a transfer presented to it
no later than 512 cycles after ``rst_n`` rises. A transfer that you present in
the first cycle after reset is therefore held valid until it is accepted, as
the AXI rules require.

A reset has these effects:

* Every register returns to its reset value. Every table and every queue is
  disabled, and the error log, the statistics and the resize requests are
  cleared.
* Every buffer line, conflict-table entry, operation context and fetched
  command is dropped. Requests that had not been answered are lost, and no
  response is given for them after the reset.
* Card memory keeps its contents. Every line write acknowledged to the block
  before the reset is in card memory. This includes every host
  store answered with ``BRESP`` OKAY and every far atomic answered as applied
  with status ``OK``.
* A move step cut by the reset can leave the moving key in both of its slots
  with identical content, never in neither (see `Move steps`_). The move log
  records every path in progress, and enabling the table again runs a repair
  that removes the copy left by each step cut while its path was logged. A
  copy left by a step that ended with a failed write can outlast its log line,
  and the repair does not remove it (see `Move log and repair`_).

After a reset you must program the registers again, including
``MOVE_LOG_BASE`` with its value from before the reset. You must then enable
every table that was enabled before the reset, and wait until each shows
``TABLE_STATUS.READY`` or ``STASH_ERROR``, before you submit any command
(`Move log and repair`_). You must not access a table's lines from the host between the reset and the
end of the table's first enable after it, marked by ``READY`` or
``STASH_ERROR``, because host traffic is not gated by the block and the repair
must see the lines as the reset left them. Once either bit is set the repair
has run, so you can then write a failed stash line from the host
(`Enable and disable`_).

Ports
-----

All ports are synchronous to ``clk``. Every transfer takes place on a rising
edge where valid and ready are both high.

Clock, reset and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released synchronously inside the
       block
   * - ``irq``
     - out
     - 16
     - one level-sensitive interrupt per queue, active high
       (`Interrupts`_)

Host AXI4 slave signals
~~~~~~~~~~~~~~~~~~~~~~~

The slave carries host loads and stores of table lines. It has no lock,
cache, protection, QoS, region or user signals other than ``s_axi_ruser``.

.. list-table::
   :header-rows: 1
   :widths: 50 15 10 25

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_axi_awid``, ``s_axi_arid``
     - in
     - 8
     - transaction ID
   * - ``s_axi_bid``, ``s_axi_rid``
     - out
     - 8
     - ID of the response
   * - ``s_axi_awaddr``, ``s_axi_araddr``
     - in
     - 48
     - byte address
   * - ``s_axi_awlen``, ``s_axi_arlen``
     - in
     - 8
     - must be 0
   * - ``s_axi_awsize``, ``s_axi_arsize``
     - in
     - 3
     - must be 6 (64 bytes)
   * - ``s_axi_awburst``, ``s_axi_arburst``
     - in
     - 2
     - ignored
   * - ``s_axi_awvalid``, ``s_axi_wvalid``, ``s_axi_arvalid``
     - in
     - 1
     - request handshakes
   * - ``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready``
     - out
     - 1
     - request handshakes
   * - ``s_axi_bvalid``, ``s_axi_rvalid``
     - out
     - 1
     - response handshakes
   * - ``s_axi_bready``, ``s_axi_rready``
     - in
     - 1
     - response handshakes
   * - ``s_axi_wdata``
     - in
     - 512
     - store data, byte ``i`` in bits ``8i+7:8i``
   * - ``s_axi_rdata``
     - out
     - 512
     - load data
   * - ``s_axi_wstrb``
     - in
     - 64
     - byte enables
   * - ``s_axi_wlast``
     - in
     - 1
     - last write beat
   * - ``s_axi_rlast``
     - out
     - 1
     - last read beat
   * - ``s_axi_bresp``, ``s_axi_rresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``s_axi_ruser``
     - out
     - 1
     - poison, valid with the read data

Far-atomic channel signals
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 12 8 50

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``far_req_valid`` / ``far_req_ready``
     - in / out
     - 1
     - request handshake
   * - ``far_req_tag``
     - in
     - 6
     - request tag
   * - ``far_req_op``
     - in
     - 3
     - ``CAS64`` 0, ``CAS128`` 1, ``FAA64`` 2, ``SWAP64`` 3, ``READ2`` 4
   * - ``far_req_addr0``, ``far_req_addr1``
     - in
     - 48
     - byte addresses. ``addr1`` is the second line of ``READ2`` and is
       ignored by the other operations
   * - ``far_req_cmp``
     - in
     - 128
     - compare value of ``CAS64`` (bits 63:0) and ``CAS128``
   * - ``far_req_swp``
     - in
     - 128
     - swap value of ``CAS64`` (bits 63:0), ``CAS128`` and ``SWAP64`` (bits
       63:0), addend of ``FAA64`` (bits 63:0)
   * - ``far_rsp_valid`` / ``far_rsp_ready``
     - out / in
     - 1
     - response handshake
   * - ``far_rsp_tag``
     - out
     - 6
     - tag of the request
   * - ``far_rsp_status``
     - out
     - 3
     - ``OK`` 0, ``CMP_FAIL`` 1, ``MEM_ERROR`` 2, ``POISONED`` 3,
       ``BAD_REQUEST`` 4
   * - ``far_rsp_applied``
     - out
     - 1
     - the operation changed the line
   * - ``far_rsp_last``
     - out
     - 1
     - last beat of the response (``READ2`` has two beats)
   * - ``far_rsp_data``
     - out
     - 512
     - old value in the low bits, or one line of ``READ2``

Memory AXI4 masters
~~~~~~~~~~~~~~~~~~~

There are two masters, ``m0_axi_*`` and ``m1_axi_*``, one for each memory
controller. Each has the signals below. The signals that this table does not
list (lock, cache, protection, QoS, region, and user signals other than
``ruser``) are not present.

.. list-table::
   :header-rows: 1
   :widths: 50 15 10 25

   * - Signal (``mN_axi_`` prefix)
     - Dir
     - Width
     - Meaning
   * - ``awid``, ``arid``
     - out
     - 8
     - transaction ID
   * - ``bid``, ``rid``
     - in
     - 8
     - ID of the response
   * - ``awaddr``, ``araddr``
     - out
     - 48
     - port byte address
   * - ``awlen``, ``arlen``
     - out
     - 8
     - always 0
   * - ``awsize``, ``arsize``
     - out
     - 3
     - always 6
   * - ``awburst``, ``arburst``
     - out
     - 2
     - always INCR (1)
   * - ``awvalid``, ``wvalid``, ``arvalid``, ``bready``, ``rready``
     - out
     - 1
     - handshakes
   * - ``awready``, ``wready``, ``arready``, ``bvalid``, ``rvalid``
     - in
     - 1
     - handshakes
   * - ``wdata``
     - out
     - 512
     - write data
   * - ``wstrb``
     - out
     - 64
     - byte enables
   * - ``wlast``
     - out
     - 1
     - always 1
   * - ``rdata``
     - in
     - 512
     - read data
   * - ``rlast``
     - in
     - 1
     - must be 1
   * - ``bresp``, ``rresp``
     - in
     - 2
     - OKAY or SLVERR (EXOKAY and DECERR are taken as SLVERR)
   * - ``ruser``
     - in
     - 1
     - poison on read data

Every transaction is one aligned 64-byte beat. A line write from the bucket
buffer sets every ``wstrb`` bit, except the writes of a line that is poisoned
in the buffer (`Uncorrectable errors in a move step`_), which set the bytes of
one slot or none. The port is chosen by bit
``IL_BIT`` of the line address (a parameter, default 0, read back in
``PARAMS``), and that bit is removed from the address sent on the port, so
each controller sees contiguous memory. For a line address ``L`` (the byte
address shifted right by six), the port byte address is
``{L[41:IL_BIT+1], L[IL_BIT-1:0], 6'b0}``, zero-extended to 48 bits.

Each port has up to 128 reads and 64 writes outstanding. Every outstanding
read has its own ID, so the memory controller may return reads in any order.
Every write to one line uses the same ID, so writes to one line are performed
and acknowledged in issue order, as AXI requires for one ID. A write and a
read of the same line are never outstanding together from the bucket buffer,
but the block does not rely on any order between reads and writes. The
block keeps ``bready`` and ``rready`` high in normal operation and can lower
them for a while when a response cannot be delivered inside the block at
once.

Register slave
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 45 15 10 30

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``s_axil_awvalid``, ``s_axil_wvalid``, ``s_axil_arvalid``,
       ``s_axil_bready``, ``s_axil_rready``
     - in
     - 1
     - handshakes
   * - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
       ``s_axil_bvalid``, ``s_axil_rvalid``
     - out
     - 1
     - handshakes
   * - ``s_axil_awaddr``, ``s_axil_araddr``
     - in
     - 16
     - byte address, bits 1:0 ignored
   * - ``s_axil_awprot``, ``s_axil_arprot``
     - in
     - 3
     - ignored
   * - ``s_axil_wdata``
     - in
     - 32
     - write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - must be all ones
   * - ``s_axil_rdata``
     - out
     - 32
     - read data
   * - ``s_axil_bresp``, ``s_axil_rresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2)

The register slave answers requests in the order it accepts them. A write is
answered after it has taken effect, so a read accepted after the write's
response sees its effect.

Host AXI4 slave
---------------

Every host transaction covers exactly one aligned 64-byte line. A load returns
the line as the serialization point holds it, and a store writes the bytes
whose ``WSTRB`` bits are set. Every store that changes a line is written
through to card memory, and the store is answered only when card memory has
acknowledged that write, so a store answered with OKAY is in card memory.

Shapes
~~~~~~

A transaction is accepted for execution when ``AxLEN`` is 0, ``AxSIZE`` is 6
and the address is 64-byte aligned. ``AxBURST`` is ignored. Any other shape
is answered with SLVERR and never reaches a line:

* A read gets ``AxLEN`` + 1 beats with ``RRESP`` SLVERR, ``RDATA`` zero,
  ``RUSER`` 0 and ``RLAST`` on the last beat.
* A write has all of its ``AxLEN`` + 1 W beats consumed and gets one ``BRESP``
  SLVERR.
* The error log records ``SCH_ERR_HOST_BAD_SHAPE`` with the transaction's
  byte address.

AW and W may arrive in either order, and a W beat may arrive before its AW.
The slave holds at most 32 accepted transactions, loads and stores together,
that have not been answered, and back-pressures the request channels beyond
that.

Responses
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Case
     - Load
     - Store
   * - normal
     - OKAY, ``RUSER`` 0, the line
     - OKAY, applied
   * - fill of the line returned SLVERR
     - SLVERR, ``RUSER`` 0, data undefined
     - partial store: SLVERR, not applied. Full-line store: as normal
   * - line poisoned (fill returned poison, or uncorrectable ECC error in the
       bucket buffer)
     - OKAY, ``RUSER`` 1, data undefined
     - partial store: SLVERR, not applied. Full-line store: as normal, and
       the poison is cleared
   * - write of the line to card memory returned SLVERR
     - (not applicable)
     - SLVERR, applied

A store is full-line when every ``WSTRB`` bit is set. A full-line store that
misses the bucket buffer takes a line without reading card memory and makes it
resident with its data. A store with ``WSTRB`` zero is a partial store that
changes no byte.

When a store is applied but its write returns SLVERR, the bucket buffer keeps
the new data. Later loads and atomics see it, and the line is written to card
memory again before it leaves the buffer. If that write fails too, the error
log records ``SCH_ERR_LINE_LOST`` with the line's byte address, and the line
leaves the buffer. `Errors`_ gives what card memory then holds and what later
requests see.

Lines the block owns
~~~~~~~~~~~~~~~~~~~~

The engine reads and writes its queues and its move log through the memory
ports directly, not through the serialization point, and it keeps a directory
of every stash. A host access to such a line could be reordered against the
engine's own write of it, or be served from a stale copy in the bucket buffer,
so the slave refuses it while the region is in use. A region is in use over
the times given below. Such a time starts or ends with a register write, a
completion, the acknowledgment of a queue's last CQ line write (when
``Q_STATUS.IDLE`` sets) or the clearing of ``TABLE_CTRL.ENABLE`` by the block
when an enable fails. Whether a request accepted within four cycles of that
event is refused is free.

.. list-table::
   :header-rows: 1
   :widths: 22 34 22 22

   * - Region
     - In use while
     - Load
     - Store
   * - SQ of a queue, 2^``SQ_LOG2`` x 128 bytes at its ``SQ_BASE``
     - ``Q_CTRL.ENABLE`` is set or ``Q_STATUS.IDLE`` is clear
     - refused
     - refused
   * - CQ of a queue, 2^``CQ_LOG2`` x 16 bytes at its ``CQ_BASE``
     - as for the SQ
     - refused
     - refused
   * - move log, 16 lines at ``MOVE_LOG_BASE``
     - any table is enabled or has commands in flight
     - refused
     - refused
   * - stash of a table, eight lines at its ``STASH``
     - the table is enabled or has commands in flight
     - served normally
     - refused

A refused load gets ``RRESP`` SLVERR, ``RDATA`` zero and ``RUSER`` 0, and a
refused store gets ``BRESP`` SLVERR and changes nothing. Neither reaches the
serialization point or card memory. The error log records
``SCH_ERR_HOST_REGION`` with the byte address. Stash loads are served because
the engine writes stash lines through the serialization point, so a load sees
every stash write in arrival order. Lines of the buckets and of the records of
pointer tables are not checked. The far-atomic channel applies the same
regions (`Status and applied flag`_).

While a region is not in use, host loads and stores on it pass through the
bucket buffer like any other line, and the buffer can still hold such a line
when the region comes into use. A time of use is therefore started by a
register write that is answered only when the region is free of host
traffic. Two writes start one: a write of 1 to ``Q_CTRL.ENABLE`` starts the
time of use of the queue's SQ and CQ, and a write of 1 to
``TABLE_CTRL.ENABLE`` while no table is enabled, runs an enable or has
commands in flight starts that of the move log. Such a write waits until:

* every host transaction and every far-atomic request accepted before the
  claim starts (below) has been answered, and
* every bucket buffer line of the region has been written to card memory, if
  it was changed, and dropped from the buffer.

The region is refused to the host from the cycle in which the write is
accepted, with the window of four cycles given above. The block starts the
claim when the write has been
accepted and any flush or invalidate of a table in progress has finished, at
most 16 cycles after the later of the two. It then waits for the host
transactions and far-atomic requests accepted before the claim started, on
any line. Whether it also waits for one accepted within eight cycles after
the start is free, and traffic accepted later is not waited for. A request on
a line of the region that is accepted and not refused is always waited for,
whenever it was accepted. This wait is
bounded by the response bounds of the earlier requests
(`Buffer geometry and progress bounds`_). A partial store among them that
waits for its fill delays the answer by up to the bound of that fill. A host
that holds ``RREADY``, ``BREADY`` or ``far_rsp_ready`` low while such a
response is offered, or that has not yet sent the W beat of such a store,
delays the answer for as long as it does so.

The block stops waiting at most four cycles after the last of these responses
has been transferred, or at the start of the claim if there are none, and
then drains the region's buffer lines. The drain has a bound of its own
(`Buffer geometry and progress bounds`_).

A far request on a line of the region that is accepted before the region is
refused is therefore executed and answered before the drain starts, and the
drain then removes the line it brought into the bucket buffer. One accepted
after the region is refused is answered ``BAD_REQUEST``
(`Status and applied flag`_).

If a buffer line of the region is lost during the claim (`Errors`_), the
write gets SLVERR. The queue or the table then stays disabled, and card
memory holds unknown content in that line. You write the line again, from
the host or by another path, and repeat the enable, which then finds the
line gone from the buffer. The lines that make the write fail are these:

* A line of the region makes the write fail if card memory answers the
  write that loses it after the claim has started.
* A line whose ``SCH_ERR_LINE_LOST`` record can already be read from the
  error log when you write 1 has left the buffer, and it does not make the
  write fail.
* For a line lost between these two times, whether the write fails is free.

The error log records ``SCH_ERR_LINE_LOST`` for every such line, as for any
lost line, but the record can be placed in the log after the write has been
answered. Read the log until the record appears.

Ordering per ID
~~~~~~~~~~~~~~~

Read responses are returned in ``AR`` order among reads with the same ID, and
write responses in ``AW`` order among writes with the same ID. Responses with
different IDs may be returned in any order. There is no ordering between reads
and writes at the port. Where loads and stores take effect relative to other
requests is given in `Ordering and outcomes`_.

Far-atomic channel
------------------

The far-atomic channel carries host atomics and the paired-bucket read. Every
request is answered exactly once, and responses may be returned in any order.
A response says whether the operation changed the line (``far_rsp_applied``)
and gives a status.

Atomic operations
~~~~~~~~~~~~~~~~~

Words are little-endian. The 64-bit word at byte address ``A`` is bytes ``A``
to ``A + 7`` of the line, with byte ``A`` in bits 7:0. The 128-bit word at
``A`` is bytes ``A`` to ``A + 15``.

.. list-table::
   :header-rows: 1
   :widths: 12 20 40 28

   * - Operation
     - Alignment of ``addr0``
     - Action
     - Response data
   * - ``CAS64``
     - 8 bytes
     - if the word equals ``cmp[63:0]``, write ``swp[63:0]`` to it
     - old word in bits 63:0
   * - ``CAS128``
     - 16 bytes
     - if the 128-bit word equals ``cmp``, write ``swp`` to it
     - old word in bits 127:0
   * - ``FAA64``
     - 8 bytes
     - write the old word plus ``swp[63:0]``, modulo 2^64
     - old word in bits 63:0
   * - ``SWAP64``
     - 8 bytes
     - write ``swp[63:0]``
     - old word in bits 63:0
   * - ``READ2``
     - 64 bytes, and ``addr1`` too
     - read both lines at one point in the arrival order
     - two beats: the line at ``addr0``, then the line at ``addr1``

In a single-beat response, the data bits above the old word are zero and
``far_rsp_last`` is 1. A ``CAS`` returns the old word whether or not the
compare matched.

A ``READ2`` response has two beats with the same tag. The first carries the
line at ``addr0`` with ``far_rsp_last`` 0, and the second the line at
``addr1`` with ``far_rsp_last`` 1. No other response is transferred between
the two beats. Each beat carries the status of its own line, and
``far_rsp_applied`` is 0 in both. A ``READ2`` whose two addresses are the same
line is a single-line request, answered with that line in both beats.

Status and applied flag
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Status
     - Applied
     - Given when
   * - ``OK``
     - 1
     - ``CAS64`` or ``CAS128`` matched, ``FAA64``, ``SWAP64``, and the write
       of the line was acknowledged OKAY
   * - ``OK``
     - 0
     - ``READ2`` beat of a readable line
   * - ``CMP_FAIL``
     - 0
     - ``CAS64`` or ``CAS128`` did not match. Nothing is written
   * - ``MEM_ERROR``
     - 1
     - the operation changed the line, but the write to card memory returned
       SLVERR. The buffer keeps the new value, as for a host store
   * - ``MEM_ERROR``
     - 0
     - the fill of the line returned SLVERR. Data undefined
   * - ``POISONED``
     - 0
     - the line is poisoned (fill poison, or an uncorrectable ECC error in the
       bucket buffer). Data undefined
   * - ``BAD_REQUEST``
     - 0
     - ``addr0`` (or, for ``READ2``, either address) is not aligned as the
       table above requires, or the opcode is 5, 6 or 7. Data zero
   * - ``BAD_REQUEST``
     - 0
     - ``addr0`` of a ``CAS64``, ``CAS128``, ``FAA64`` or ``SWAP64`` lies in a
       region in use that refuses host stores, or either address of a
       ``READ2`` lies in a region in use that refuses host loads
       (`Lines the block owns`_). Data zero

A request answered ``BAD_REQUEST`` does not reach a line. It gets a single
beat with ``far_rsp_last`` 1, ``far_rsp_applied`` 0 and data zero, a
``READ2`` included, and the error log records nothing for it, whether it was
refused for its shape or for a region in use. The status already tells the
requester why the request was refused.

Tags
~~~~

A tag is in flight from the cycle its request is accepted until the cycle the
last beat of its response is transferred. There are 64 tags, so at most 64
requests are in flight. These are the figures of sch_top, which builds sch_fau
with its default ``FAR_TAGS`` of 64. The tag ports of sch_fau on its own are
``$clog2(FAR_TAGS)`` bits wide, and the tag in the error log then fills the
low bits of the field. You must not send a request whose tag is in flight. If
you do, the block handles it as follows:

* The error log records ``SCH_ERR_FAR_TAG_REUSE`` with the tag in bits 5:0
  of the information field.
* The new request is held, and the channel accepts no request after it, until
  the earlier request with that tag has been answered. Whether the reusing
  request itself is accepted at once or only then is free.
* The held request is then executed and answered normally. Both requests are
  answered exactly once, and the earlier one is answered first.

A request whose tag is accepted in the same cycle as the last response beat of
the earlier request with that tag is not a reuse.

Back-pressure
~~~~~~~~~~~~~

You may hold ``far_rsp_ready`` low for any time. The channel then stops
accepting requests once its response space is used up, but host AXI and engine
traffic go on, including on the lines that the waiting requests have touched.

Tables
------

A table is an array of 64-byte buckets in card memory, described by a
descriptor in the registers. Its mode, inline or pointer, is chosen in the
descriptor.

Geometry
~~~~~~~~

A table has 2^k buckets, with k (``LOG2_BUCKETS``) from 4 to 30. Its base
byte address must be aligned to the table size, 2^(k + 6) bytes. Bucket ``b``
is the line at byte address ``base | (b << 6)``. Each table also has a stash of
eight lines at its own base, aligned to 512 bytes. The bucket region, the
stash, the move log, the queues and the records of pointer tables must not
overlap one another or the regions of other tables.

Before you enable a table for the first time, you must fill its buckets and
its stash with zeros, because an all-zero line holds only empty slots.

Inline buckets
~~~~~~~~~~~~~~

An inline bucket holds four 16-byte slots. Slot ``i`` (0 to 3) is bytes
``16i`` to ``16i + 15`` of the line.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Bytes of the slot
     - Field
     - Meaning
   * - 0 to 7
     - key
     - 64-bit key, little-endian. Zero marks an empty slot
   * - 8 to 15
     - value
     - 64-bit value, little-endian

Key zero cannot be stored, and a command that gives it is refused. The engine
clears a slot by writing zero to all 16 bytes.

Pointer buckets
~~~~~~~~~~~~~~~

A pointer bucket holds eight 8-byte slots. Slot ``i`` (0 to 7) is the 64-bit
little-endian word at bytes ``8i`` to ``8i + 7``.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Bits of the slot
     - Field
     - Meaning
   * - 5:0
     - key length
     - key length minus 1 (0 to 63)
   * - 47:6
     - record
     - line address of the record, never zero
   * - 63:48
     - tag
     - 16-bit tag of the key (`Hash rules`_)

Bits 47:0 of a slot form its record pointer, and a slot is empty when they
are zero. A record is a 64-byte aligned
region of card memory that you own. Its first line holds the key in bytes 0
to length minus 1. The rest of the record is yours and is never read or
written by the block. A record must not be at line address zero.

The engine compares a key with a slot by its tag first. When the tags match,
it reads the record's first line and compares the key length and the key
bytes. A tag match whose full key differs is a false positive and is counted
in the statistics. The engine clears a slot by writing zero to all 8 bytes.

Stash
~~~~~

Each table has a stash of 32 entries, used when an insert cannot find room
in the key's two buckets. The stash lines have the bucket format of the
table's mode. Entry ``e`` (0 to 31) is placed as follows:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Mode
     - Line
     - Slot
   * - inline
     - ``STASH + 64 * floor(e / 4)``, eight lines
     - ``e`` mod 4
   * - pointer
     - ``STASH + 64 * floor(e / 8)``, four lines
     - ``e`` mod 8

A pointer table uses only the first four of its eight stash lines. The enable
of an inline table reads stash lines 0 to 7, and the enable of a pointer table
reads lines 0 to 3 only, so a read error on lines 4 to 7 of a pointer table
cannot fail its enable. The engine
keeps a directory of the stash (a valid bit and the tag of every entry) and
rebuilds it from the stash lines when the table is enabled. The directory does
not follow other changes, so host stores and far atomics to the stash lines are
refused while the table is enabled or has commands in flight
(`Lines the block owns`_).

Descriptor
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Field
     - Range
     - Meaning
   * - ``BASE``
     - aligned to 2^(k + 6) bytes
     - byte address of bucket 0
   * - ``STASH``
     - aligned to 512 bytes
     - byte address of stash line 0
   * - ``LOG2_BUCKETS`` (k)
     - 4 to 30
     - the table has 2^k buckets
   * - ``MODE``
     - 0 or 1
     - 0 inline, 1 pointer
   * - ``KICK_LIMIT``
     - 1 to 8
     - longest path, in displacements, that an insert executes
   * - ``BUDGET``
     - 16 to 256
     - node reads that one search may make, besides the reads of its two
       starting buckets (`Path search`_)
   * - ``RETRY_LIMIT``
     - 0 to 4
     - retries of one operation (`Retries`_)
   * - ``SEED1``, ``SEED2``
     - any
     - CRC-32 seeds of the two hashes

The descriptor registers are given in `Table registers`_. A write to a
descriptor register gets SLVERR and changes nothing while the table is
enabled, its enable runs (``TABLE_STATUS.REPAIR`` set) or its in-flight count
is not zero. The fields are checked when the
table is enabled, not when they are written.

Enable and disable
~~~~~~~~~~~~~~~~~~

You enable a table by writing 1 to ``TABLE_CTRL.ENABLE``. The write gets
SLVERR, and the table stays disabled, when any descriptor field is out of
range, when the table's in-flight count is not zero, or when a flush or
invalidate of the table is running. When no other table uses the move log,
the write is answered once the log is free of host traffic, and it gets
SLVERR, with the table left disabled, if a buffered log line could not be
written (`Lines the block owns`_). Otherwise the block does the following,
with ``TABLE_STATUS.REPAIR`` set while it runs:

1. It repairs what a reset may have left behind, from the table's lines of
   the move log (`Move log and repair`_).
2. It rebuilds the stash directory by reading the table's stash lines (eight
   for an inline table, four for a pointer table, see `Stash`_).
3. It sets ``TABLE_STATUS.READY`` if every stash line was read.

Apart from the repair, enabling a table writes nothing to card memory.

If a stash line read returns SLVERR or poison, the enable fails, because a
key held in that line would be missing from the directory and an insert of
it could store it a second time. The block logs ``SCH_ERR_STASH_READ`` for
each such line, reads the remaining stash lines, and then clears
``TABLE_CTRL.ENABLE`` and sets ``TABLE_STATUS.STASH_ERROR`` instead of
``READY``. The table is then disabled, so every command for it, lookups and
deletes included, completes with ``TABLE_DISABLED``, and you can change its
descriptor. To retry, you correct the stash line if it is damaged (a poisoned
line must be written again in full) and write 1 to ``ENABLE`` again. The
repair has run by the time ``STASH_ERROR`` is set, so you can write the line
from the host before that enable.
``STASH_ERROR`` stays set until the next enable of the table starts. A failed
enable writes nothing to card memory besides the repair.

Writing 1 to ``ENABLE`` of an enabled table changes nothing. While the enable
runs, that is while ``REPAIR`` is set, a write of 0 to ``ENABLE`` gets SLVERR
and the table stays enabled, because the repair and the stash reads would go
on under a descriptor that can then be changed. You disable the table after
``READY`` is set. A failed enable needs no disable.

Commands for the table are executed only while ``READY`` is set. A command
that reaches the engine while the table is not ready completes with
``TABLE_DISABLED``. You should wait for ``READY`` before submitting
commands.

You disable a table by writing 0 to ``TABLE_CTRL.ENABLE``. ``READY`` clears at
once. Commands that the engine accepted before the write took effect run to
completion with the descriptor they started with. Commands that reach the
engine later complete with ``TABLE_DISABLED``. For a command already in a
submission queue when you disable the table, either outcome is possible.

``TABLE_STATUS.INFLIGHT`` counts the table's commands that the engine has
accepted and that may still access the table's lines or its paths' move log
lines. A command that ran a path counts until the write that clears
``VALID`` in its log line has been acknowledged. The count reaches zero after
a disable once those commands have finished their last access, and their
completion entries may still be on their way to the completion queue. When
it is zero you can flush or invalidate the table, change its descriptor, or
enable it again.

Flush and invalidate
~~~~~~~~~~~~~~~~~~~~

Writing 1 to ``TABLE_CTRL.FLUSH`` starts a flush of the table's bucket region
and stash. It ends when every line write to those lines that was posted before
the request has been acknowledged by card memory. Writing 1 to
``TABLE_CTRL.INVALIDATE`` starts an invalidate, which also drops every buffer
line of the region that no request holds, poisoned lines included, and waits
for held lines to drain. Each bit reads 1 while its request runs, and
``TABLE_STATUS.MAINT`` is set meanwhile. Starting a request while one is
running for the same table gets SLVERR. Both work whether or not the table is
enabled. You invalidate a table after card memory under it has been changed
by a path that does not pass through the block.

Resize requests
~~~~~~~~~~~~~~~

The block sets a table's bit in ``RESIZE_REQ`` when an insert or upsert on the
table completes with ``INSERTED_STASH`` or ``TABLE_FULL``. The bit stays set
until you write 1 to it. The block does not resize tables itself.

Hash rules
----------

Every key has a primary bucket, an alternate bucket and a 16-bit tag, computed
from two CRC-32 values.

CRC-32 from a seed
~~~~~~~~~~~~~~~~~~

``crc32(data, seed)`` is the IEEE 802.3 CRC-32 in the form of Python's
``zlib.crc32(data, seed)``: the register starts at the complement of
``seed``, each byte is processed least significant bit first with the
reflected polynomial ``0xEDB88320``, and the result is the complement of the
register. ``crc32(b"123456789", 0)`` is ``0xCBF43926``.

Key bytes
~~~~~~~~~

An inline key is the eight bytes of its 64-bit value, least significant byte
first. A pointer-table key is its key-length bytes (1 to 64), in command
order. ``S(key)`` replaces every byte of the key by its value in the AES
S-box of FIPS-197 (for example ``S(0x00)`` is ``0x63`` and ``S(0x01)`` is
``0x7C``).

Rules
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Quantity
     - Rule
   * - ``mask``
     - 2^k - 1
   * - ``h1``
     - ``crc32(key, SEED1)``
   * - ``h2``
     - ``crc32(S(key), SEED2)``
   * - ``tag``
     - ``(h2 >> 16) XOR (h2 & 0xFFFF)``
   * - primary bucket
     - ``h1 & mask``
   * - alternate, inline
     - ``h2 & mask``, replaced by ``primary XOR 1`` when it equals the
       primary
   * - ``m``, pointer
     - ``crc32(tag as two bytes, low byte first, 0) & mask``, replaced by 1
       when it is zero
   * - alternate, pointer
     - ``primary XOR m``

The substitution makes ``h2`` independent of ``h1``. Two plain CRCs of keys of
equal length differ by a constant, so every key would share its pair offset
and displacement would never leave a bucket pair.

In a pointer table the other bucket of a slot follows from its bucket and its
tag alone, and applying the rule twice gives the bucket back. In an inline
table the other bucket of a slot is found by hashing its key again: it is the
key's alternate if the slot is in the key's primary bucket, and its primary
otherwise. The tag is used in both modes to identify a key for ordering and in
the stash directory, and only pointer tables store it.

Examples
~~~~~~~~

The examples below are printed by ``dv/tests/cases/gen_hash_vectors.py``,
which also writes the test vectors in ``dv/tests/cases/hash_vectors.txt``.
Keys are shown as bytes in memory order. The third example has an inline
alternate equal to its primary, and the last a pointer ``m`` that masks to
zero.

.. list-table::
   :header-rows: 1
   :widths: 8 5 18 19 11 11 7 9 12

   * - Mode
     - k
     - Seeds 1, 2
     - Key
     - ``h1``
     - ``h2``
     - ``tag``
     - ``m``
     - Primary, alternate
   * - inline
     - 20
     - ``00000000``, ``00000000``
     - ``0100000000000000`` (key 0x1)
     - ``a988dff7``
     - ``8d1858b5``
     - ``d5ad``
     - not used
     - ``8dff7``, ``858b5``
   * - inline
     - 20
     - ``12345678``, ``9abcdef0``
     - ``efcdab8967452301`` (key 0x123456789abcdef)
     - ``fe4035b6``
     - ``8c0ce693``
     - ``6a9f``
     - not used
     - ``35b6``, ``ce693``
   * - inline
     - 4
     - ``00000000``, ``00000000``
     - ``1400000000000000`` (key 0x14)
     - ``9dd3e0b8``
     - ``184cd4e8``
     - ``cca4``
     - not used
     - ``8``, ``9``
   * - pointer
     - 16
     - ``ffffffff``, ``5a5a5a5a``
     - ``7363686f6f6e6572`` ("schooner")
     - ``1f36dcd2``
     - ``47ec7247``
     - ``35ab``
     - ``b3fe``
     - ``dcd2``, ``6f2c``
   * - pointer
     - 30
     - ``00000001``, ``00000002``
     - 64 bytes, ``00 01`` to ``3f``
     - ``9f3be319``
     - ``97de5756``
     - ``c088``
     - ``29e7c20c``
     - ``1f3be319``, ``36dc2115``
   * - pointer
     - 4
     - ``00000000``, ``00000000``
     - ``3094c69673b507530c9d785b``
     - ``5c7aaba1``
     - ``1ec49e14``
     - ``80d0``
     - ``1``
     - ``1``, ``0``

All values are hexadecimal except k.

Queues
------

Software submits commands through 16 queue pairs. Each pair has a submission
queue (SQ) of 128-byte commands and a completion queue (CQ) of 16-byte
entries, both rings in card memory.

Rings and doorbells
~~~~~~~~~~~~~~~~~~~

An SQ holds 2^s commands and a CQ 2^c entries, with s and c from 2 to 16. The
SQ base must be aligned to the SQ size (2^(s + 7) bytes) and the CQ base to
the CQ size (2^(c + 4) bytes). Slot ``i`` of the SQ is at ``SQ base + 128i``
and entry ``i`` of the CQ at ``CQ base + 16i``.

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Index
     - Written by
     - Meaning
   * - ``SQ_TAIL``
     - you
     - slot after the last command you have placed. Writing it is the SQ
       doorbell
   * - ``SQ_HEAD``
     - block
     - next slot whose command the block has not yet received in full. Slots
       before it are free for you again
   * - ``CQ_TAIL``
     - block
     - entry that the block will write next
   * - ``CQ_HEAD``
     - you
     - entry after the last one you have consumed. Writing it is the CQ
       doorbell

The SQ is empty when ``SQ_HEAD`` equals ``SQ_TAIL``, so it holds at most
2^s - 1 commands. You write the commands to card memory before you write the
doorbell. A doorbell value at or above the ring size gets SLVERR, and so does
a CQ head that passes ``CQ_TAIL`` or a doorbell write to a disabled queue.

Enabling a queue sets all four indices to zero and the CQ phase to 1, and
clears ``STOPPED``, ``FETCH_ERR`` and ``CQ_ERR``.

Fetch
~~~~~

The block serves queues with work in round-robin order. One fetch reads up to
four consecutive commands of a queue (512 bytes). A fetch takes no more
commands than the SQ holds and no more than the free CQ entries, and it
reserves one CQ entry for each command it takes, so every fetched command has
room for its completion. A CQ entry is free unless it is reserved for a
fetched command or holds a completion that your CQ head doorbell has not yet
released. One CQ entry always stays free, so a CQ of 2^c entries holds at most
2^c - 1 reserved or unreleased entries, and a head doorbell that releases the
whole ring cannot look like no change. A queue whose CQ has no free entry is
not fetched, and this never holds up the other queues. One queue
never holds more than half of the block's buffer of fetched commands.

Commands of one queue are passed to the engine in SQ order. Commands of
different queues interleave in any order.

``SQ_HEAD`` passes a command once both of its lines have arrived and every
earlier command of the queue has passed. It can therefore stay behind slots
whose reads are still in flight, and those commands are not yet counted in
``Q_STATUS.INFLIGHT``.

Fence
~~~~~

A command with the fence flag set starts only after every earlier command of
its queue has completed, and the later commands of its queue start only after
it has started. Every effect of the earlier commands is therefore visible to
the fenced command, although their entries may not yet be written
(`Completion writes`_). A fence has no effect on other queues.

Command format
~~~~~~~~~~~~~~

A command is 128 bytes, with multi-byte fields little-endian.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bytes
     - Field
     - Meaning
   * - 0
     - opcode
     - ``LOOKUP`` 0x01, ``INSERT`` 0x02, ``UPSERT`` 0x03, ``DELETE`` 0x04
   * - 1
     - flags
     - bit 0 fence. Other bits are ignored
   * - 2
     - table
     - 0 to 63
   * - 3
     - key length
     - 8 for inline tables, 1 to 64 for pointer tables
   * - 4 to 7
     - command ID
     - returned in the CQ entry
   * - 8 to 15
     - value
     - inline: the value to store. Pointer: the record pointer to store in
       bits 47:0 (bits 63:48 are ignored). Used by ``INSERT`` and ``UPSERT``
   * - 16 to 63
     - reserved
     - ignored
   * - 64 to 127
     - key
     - key bytes 0 to length minus 1. An inline key is bytes 64 to 71 as a
       64-bit little-endian value. Bytes beyond the length are ignored

Completion entry
~~~~~~~~~~~~~~~~

A CQ entry is 16 bytes, with multi-byte fields little-endian.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - command ID
     - from the command, zero for ``FETCH_ERROR``
   * - 39:32
     - status
     - `Status codes`_
   * - 40
     - phase
     - 1 on the first pass through the ring after the queue is enabled, 0 on
       the second pass, and so on
   * - 43:41
     - reserved
     - zero
   * - 47:44
     - kicks
     - displacements made by an insert that completed with ``INSERTED``
       (0 to 8), otherwise zero
   * - 63:48
     - SQ slot
     - slot of the command in its SQ
   * - 127:64
     - result
     - value or record pointer (`Operations`_), otherwise zero

Entries are written in completion order, which is not the SQ order. You
consume the entry at your head while its phase bit equals the phase you
expect, and you invert the expected phase each time your head wraps to zero.

Completion writes
~~~~~~~~~~~~~~~~~

A command completes when the engine has made its last access to table lines
and to its path's move log line, and has added its entry to the CQ line being
gathered for its queue. From then
on the block keeps only the entry, and the command no longer counts in
``Q_STATUS.INFLIGHT`` or in its table's ``TABLE_STATUS.INFLIGHT``.

The block gathers the entries that fall in one 64-byte line of the CQ and
writes the line when the first of these holds:

* its fourth entry is added;
* every command that the block has fetched from the queue has its entry, so
  no further entry can join the line soon;
* 256 cycles have passed since its first unwritten entry was added.

A line written before it is full is written with byte enables for its new
entries only. An entry counts as
written when card memory has acknowledged its write.

An entry can therefore reach card memory up to 256 cycles after its command
completed, plus the time of the write. ``Q_STATUS.IDLE`` and ``STATUS.IDLE``
wait for every entry to be written.

Interrupts
~~~~~~~~~~

``irq[q]`` is a level output. For the completions of queue ``q`` it depends
on the number ``P`` of CQ entries that have been written and that your CQ head
doorbell has not yet released, and on the queue's ``COAL_COUNT`` and
``COAL_TIMER``:

* It is asserted when ``COAL_COUNT`` is not zero and ``P`` reaches
  ``COAL_COUNT``, no later than 48 cycles after the acknowledgment of the CQ
  write that brings ``P`` to ``COAL_COUNT``.
* It is asserted when ``COAL_TIMER`` is not zero and ``P`` has been above
  zero for ``COAL_TIMER`` cycles since it last rose from zero or since your
  last CQ head doorbell, whichever is later, no later than 48 cycles after
  ``P`` has been above zero for ``COAL_TIMER`` cycles.
* A CQ head doorbell write deasserts it no later than 4 cycles after the
  write's response. It is asserted again when a condition above holds again,
  so entries that the doorbell did not release raise it again.

An entry counts in ``P`` only once it is written (`Completion writes`_), so a
line that waits for more entries also delays the interrupt.

With both fields zero, completions raise no interrupt and you poll the CQ.

Two events can also be routed to a queue's interrupt by ``EVENT_ROUTE``.
While ``ERR_EN`` is set and the error log holds a record, ``irq[ERR_QUEUE]``
is asserted. While ``RESIZE_EN`` is set and any ``RESIZE_REQ`` bit is set,
``irq[RESIZE_QUEUE]`` is asserted. These parts of the level follow the error
log and the resize requests and are not cleared by a doorbell.

Queue enable, disable and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

You enable a queue by writing 1 to ``Q_CTRL.ENABLE``. The write gets SLVERR,
and the queue stays disabled, when a size is out of range, a base is not
aligned, or the queue is not idle. Otherwise it is answered once the rings
are free of host traffic, with SLVERR if a buffered ring line could not be
written (`Lines the block owns`_). The queue fetches nothing before that
answer. Writing 1 to ``ENABLE`` of an enabled queue is answered OKAY and
changes nothing. A write to ``SQ_BASE_LO``, ``SQ_BASE_HI``, ``CQ_BASE_LO``,
``CQ_BASE_HI`` or ``Q_SIZE`` gets SLVERR, and changes nothing,
unless the queue is disabled and ``Q_STATUS.IDLE`` is set. Until then the
entries of commands already fetched are still written at the old CQ base, and
the region check of `Lines the block owns`_ still covers the old rings. The
coalescing register can be written at any time.

Writing 0 to ``ENABLE`` stops fetching at once. Commands already fetched run
to completion and their entries are written. ``Q_STATUS.IDLE`` is set when no
fetched command of the queue remains and every entry has been written.

A fetch that returns SLVERR or poison stops the queue. The failed command gets
a CQ entry with ``FETCH_ERROR`` and its SQ slot, and it is not executed. The
commands of the same fetch that come before it run normally. The commands after
it are not executed and get no entry. ``Q_STATUS.STOPPED`` and ``FETCH_ERR``
are set, ``SQ_HEAD`` points at the failed command, and the error log records
``SCH_ERR_FETCH_SLVERR`` or ``SCH_ERR_FETCH_POISON``. Only the failed
command's line is recorded, and when both of its lines failed, the first.

A CQ line write that returns SLVERR also stops the queue, with
``Q_STATUS.STOPPED`` and ``CQ_ERR`` set and the error log recording
``SCH_ERR_CQ_SLVERR`` with the line's byte address. The entries of that line
may be missing from card memory. Commands already fetched still run, and
their entries are still written.

A stopped queue fetches nothing more. To restart it, you disable it, wait for
``IDLE``, and enable it again.

Operations
----------

Each command runs as one operation on one key of one table. Two commands are
for the same key when they name the same table, the same key length and the
same key bytes.

Command checks
~~~~~~~~~~~~~~

A command is checked in the order below. The first check that fails gives its
status, and the command then touches no table line.

1. An opcode other than 1 to 4, or a table number above 63, gives
   ``INVALID_COMMAND``.
2. A table whose ``READY`` bit is clear gives ``TABLE_DISABLED``.
3. A key length other than 8 on an inline table, or outside 1 to 64 on a
   pointer table, or an inline key of zero, gives ``INVALID_KEY``.
4. An ``INSERT`` or ``UPSERT`` on a pointer table whose record pointer has
   bits 47:6 zero, or bits 5:0 other than the key length minus 1, gives
   ``INVALID_COMMAND``.

Outcomes
~~~~~~~~

A key is present when it is in a slot of its primary bucket, of its
alternate bucket, or of the table's stash. The result field of the CQ entry is
the value for inline tables and the record pointer (bits 47:0) for pointer
tables.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 44

   * - Opcode
     - Key
     - Status
     - Effect and result
   * - ``LOOKUP``
     - present
     - ``FOUND``
     - result: the stored value or pointer
   * - ``LOOKUP``
     - absent
     - ``NOT_FOUND``
     - none
   * - ``INSERT``
     - present
     - ``EXISTS``
     - nothing written. Result: the stored value or pointer
   * - ``INSERT``, ``UPSERT``
     - absent, room found
     - ``INSERTED``
     - the key is written to a free slot of one of its buckets, directly or
       after a path of displacements. Kicks: the path length
   * - ``INSERT``, ``UPSERT``
     - absent, no room
     - ``INSERTED_STASH``
     - the key is written to the lowest free stash entry, and the table's
       resize request is set
   * - ``INSERT``, ``UPSERT``
     - absent, stash full
     - ``TABLE_FULL``
     - nothing written, and the table's resize request is set
   * - ``UPSERT``
     - present
     - ``UPDATED``
     - the slot is rewritten with the new value or pointer where the key is
       (bucket or stash). Result: the old value or pointer
   * - ``DELETE``
     - present
     - ``DELETED``
     - the slot is cleared (bucket or stash). Result: the old value or
       pointer
   * - ``DELETE``
     - absent
     - ``NOT_FOUND``
     - none

Which free slot a direct insert takes, and which path a displacement takes
among equally short ones, are free. A key is never written to the stash while
it is present in a bucket, and never twice to the stash.

An upsert compares only the key of an inline slot, so host updates of the
value half of the slot cannot make it fail. On a pointer table it compares the
whole slot, so a host change of the slot makes it retry.

Status codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 24 68

   * - Code
     - Status
     - Given when
   * - 0x00
     - ``FOUND``
     - a lookup found its key
   * - 0x01
     - ``NOT_FOUND``
     - a lookup or delete did not find its key
   * - 0x02
     - ``INSERTED``
     - an insert or upsert placed an absent key in one of its buckets
   * - 0x03
     - ``INSERTED_STASH``
     - an insert or upsert placed an absent key in the stash, after the
       search found no path or the retries ran out
   * - 0x04
     - ``EXISTS``
     - an insert found its key present
   * - 0x05
     - ``UPDATED``
     - an upsert found its key present and replaced its value or pointer
   * - 0x06
     - ``DELETED``
     - a delete removed its key
   * - 0x07
     - ``TABLE_FULL``
     - an insert or upsert needed the stash and every stash entry was in use
   * - 0x08
     - ``CONFLICT``
     - an upsert or delete of a present key ran out of retries because its
       slot kept changing under it (host writes to the slot)
   * - 0x10
     - ``INVALID_COMMAND``
     - bad opcode, table number or record pointer (`Command checks`_)
   * - 0x11
     - ``TABLE_DISABLED``
     - the table was not ready
   * - 0x12
     - ``INVALID_KEY``
     - bad key length, or inline key zero
   * - 0x20
     - ``MEM_ERROR``
     - a read the operation needed returned SLVERR, a write it made
       returned SLVERR (`Errors`_), or its search ended in a path while all
       16 move log lines waited for a repair (`Move log and repair`_)
   * - 0x21
     - ``POISONED``
     - a line or record the operation needed was poisoned
   * - 0x22
     - ``FETCH_ERROR``
     - the command could not be fetched (`Queue enable, disable and
       errors`_)

Retries
~~~~~~~

An operation retries, re-reading the key's two buckets, in these cases:

* The compare-and-swap that fills a free slot fails, because the slot was
  taken in the meantime.
* A path is abandoned (`Move steps`_).
* A key-conditional update or clear fails, because the slot no longer holds
  the key (inline) or the whole slot has changed (pointer).

Each retry is counted in the table's statistics. Only retries that are made
are counted. After ``RETRY_LIMIT`` retries, an insert, or an upsert of an
absent key, goes to the stash, and an upsert or delete of a present key
completes with ``CONFLICT``.

Path search
~~~~~~~~~~~

When both buckets of an absent key are full, the engine searches breadth
first for the shortest path of displacements to a free slot. The key's two
buckets are the starting buckets, at distance 0. The search reads them again
and then works one distance at a time, reading every bucket at distance ``d``
before any bucket at distance ``d`` + 1.

When a bucket that the search reads has a free slot, the search ends there.
When it has no free slot and its distance is less than ``KICK_LIMIT``, the
search follows each slot to that slot's other bucket (`Hash rules`_), which
becomes a node at the next distance. A bucket named by two slots of the same
bucket gives one node. A bucket at distance ``KICK_LIMIT`` is read but not
followed. The search holds at most 256 nodes. The nodes of one bucket are
added in slot order while there is room, and the rest are dropped.

The search reads a node's bucket only if it has not read that bucket before.
A node whose bucket it has already read, a starting bucket included, is
skipped: it is not read, not followed and not counted against ``BUDGET``. To
find earlier reads, the search records the full number of each bucket it
reads in an index of 128 sets of eight entries, the set being given by bits
6:0 of the bucket number. A bucket whose set already holds eight buckets is
read without being recorded, so it can be read a second time later. A bucket
that the search has not read is never taken for one that it has read.

``BUDGET`` counts the reads of nodes. The reads of the two starting buckets
and the skipped nodes do not count. Once ``BUDGET`` nodes have been read, the
search reads nothing more and ends when its reads in flight have returned. A
read that returns an error is logged (`Error log`_), and the bucket is
neither a free end nor followed.

A path of ``d`` displacements runs from a starting bucket through one bucket
at each distance to the bucket with the free slot at distance ``d``. If that
path would hold a bucket twice, which only a bucket read twice can cause, the
search reports no path. When the search reports no path, the insert goes to
the stash (`Outcomes`_).

You can predict the outcome on a table that no other request changes during
the search. Let R(0) be the two starting buckets. For ``d`` of 1 and more,
let N(d) be the number of nodes at distance ``d``, which is the sum, over the
buckets of R(d - 1), of the number of distinct other buckets of their slots,
and let R(d) be the buckets named by those nodes that are in none of R(0) to
R(d - 1). Let ``d*`` be the least ``d`` for which R(d) holds a bucket with a
free slot. Then:

* When there is no such ``d*`` of at most ``KICK_LIMIT``, no path is found.
* When the sizes of R(1) to R(d*) add up to at most ``BUDGET``, N(1) to N(d*)
  add up to at most 256, and no nine buckets of R(0) to R(d*) share bits 6:0,
  a path of ``d*`` displacements is found.
* When the sizes of R(1) to R(d* - 1) add up to ``BUDGET`` or more, or N(1) to
  N(d* - 1) add up to 256 or more, no path is found.
* Otherwise, whether a path is found is free, and a reference model must
  accept either ``INSERTED`` with ``d*`` kicks or ``INSERTED_STASH``.

On such a table, a path that is found always has ``d*`` displacements. Which
of the equally short paths is taken, and which free slot of its last bucket
receives the move, are free.

Move steps
~~~~~~~~~~

A path is executed backward from its free end, one move step for each
displacement. A step begins by reading its source slot again, and the content
read there is the victim. For the first step of a path this read comes after
the path's move log write has been acknowledged (`Move log and repair`_). If
the victim slot is empty, or the victim's other bucket (`Hash rules`_) is not
the next bucket of the path, the path is abandoned. Otherwise the engine takes
a lock on the victim's key and sends the move step, an atomic request on the
two lines involved, which the serialization point holds together from start
to end:

1. It checks that the source slot still holds the victim, compared over the
   whole slot, and that the destination slot is still empty. If not, nothing
   is written and the path is abandoned.
2. It writes the victim into the destination slot and waits for card memory
   to acknowledge that line write.
3. It clears the source slot and waits for that write's acknowledgment.

No other request touches either line between steps 1 and 3, so a key is in at
least one slot at every moment, in the bucket buffer and in card memory, and
a ``READ2`` of a key's two buckets always finds it in exactly one of them,
unless the key is in the stash.

A memory controller may answer SLVERR on a write whether or not it wrote the
line, and the block never relies on either (`Errors`_). When a write of a
step is answered SLVERR, the step keeps holding both lines and ends in one of
the orders below, so that card memory holds the victim at every moment
whatever each failed write did there:

* The copying write fails. The destination slot is restored in the bucket
  buffer and its line written again, and the source is never cleared. The
  victim stays in its source slot.
* The clearing write fails. The source line is written again, up to three
  times, and the first rewrite that succeeds completes the step.
* The clearing write and its three rewrites fail. The step is reverted in two
  writes, one after the other. First the source line is written with the
  victim back in its slot, and the step waits for that write's
  acknowledgment. Only when that write succeeds is the victim put back into
  the source slot in the bucket buffer and the destination slot cleared, and
  the destination line written. The victim then ends in its source slot.
* The revert's write of the source line fails. The destination is not
  cleared and the step stays made: the victim is in its destination slot,
  where card memory acknowledged the copy, and the source slot stays clear in
  the bucket buffer.

The last write of each of these orders can itself fail, and card memory can
then hold a second copy of the victim in the failed line. Before the step
ends, it writes that line again as the buffer holds it, up to three times,
still holding both lines. The first rewrite that succeeds leaves the victim
in one slot of card memory. If all three fail, the error log records
``SCH_ERR_MOVE_CLEAR_LOST`` with the line's address and the line stays
unknown in card memory.

The error log records ``SCH_ERR_WRITE_SLVERR`` once for each write of a step
that is answered SLVERR, whatever its order, restores and rewrites included.
The one exception is the failure of the third rewrite of the last write,
which is recorded as ``SCH_ERR_MOVE_CLEAR_LOST`` in place of
``SCH_ERR_WRITE_SLVERR``.

A step that ends in one of these ways answers ``MEM_ERROR``. The path stops
there, with no retry, and the insert completes with ``MEM_ERROR``
(`Errors`_ gives each case). The path keeps the lock on the victim's key and
its move log line until the step has answered, so no other operation on the
key and no reset finds a second copy that the log does not cover.

After the last step, the new key is written into the freed slot of its own
bucket with a compare-and-swap that expects the slot empty.

An abandoned path leaves every completed step in place, since each step is a
complete move. The operation retries from a new search. A path is also
abandoned when the victim's key is locked by another operation, for example a
delete of that key in flight. A memory error in a step ends the operation
instead, as described above.

Uncorrectable errors in a move step
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A line of a step can become poisoned in the bucket buffer while the step
holds it, when an uncorrectable error hits the buffer copy that a later pass
of the step reads again. The step does not stop there. Each pass that finds
its line poisoned writes to card memory only the bytes of its own slot, with
``wstrb`` low for the rest of the line, and takes the slot's value from the
step rather than from the buffer:

* The clear and its rewrites write the source slot empty.
* The restore and the revert's write of the destination write the
  destination slot with the content it had when the step began.

The poisoned line stays as it is in the buffer, and card memory keeps every
other byte of it. The step then goes on in the order that `Move steps`_
gives, with one change. If the source line is poisoned when the revert would begin,
the source slot is written empty instead, and the step stays made with the
victim in its destination, as when the revert's write of the source line
fails. This ends the step in one write, on the line that failed, and leaves
alone the destination, where card memory has acknowledged the copy. A failed
slot write is written again like any other write of the step, up to three
times.

When the slot write of a poisoned line and its three rewrites all fail, the
step answers and the error log records ``SCH_ERR_MOVE_CLEAR_LOST`` as in
`Move steps`_. The line still owes card memory its last change. The write that
repeats it after the step carries no byte, because the line is poisoned, so
the line is lost (`Errors`_). The error log records ``SCH_ERR_LINE_LOST`` for
the line after ``SCH_ERR_MOVE_CLEAR_LOST``, and the line leaves the buffer.

The step answers as it would without the poison, except that ``OK`` becomes
``POISONED``. The table lists the cases.

.. list-table::
   :header-rows: 1
   :widths: 52 16 10 22

   * - Pass that finds its line poisoned
     - Status
     - Applied
     - Victim in card memory
   * - none (a poisoned copy is never read again by the step)
     - ``OK``
     - 1
     - destination
   * - the clear, or a rewrite of a failed clear, in a one-line or two-line
       step
     - ``POISONED``
     - 1
     - destination
   * - the restore after a failed copy
     - ``MEM_ERROR``
     - 0
     - source
   * - the revert's source pass, after the clear and its three rewrites
       failed
     - ``MEM_ERROR``
     - 1
     - destination
   * - the revert's write of the destination
     - ``MEM_ERROR``
     - 0
     - source

In every case the victim is in exactly one of its two slots in card memory
once the step has answered, unless the error log records
``SCH_ERR_MOVE_CLEAR_LOST``.

The error log records ``SCH_ERR_ECC_UNCORR`` once for a line when it becomes
poisoned, at the first pass that reads the error, and not again while the
line stays poisoned. A step therefore gives at most one such record for each
of its lines. Write failures are recorded as in `Move steps`_. For example,
when a double-bit error hits the destination line after the copy, and the
copy, the restore and the three rewrites of the restore are all answered
SLVERR, the step gives four ``SCH_ERR_WRITE_SLVERR`` records (the copy, the
restore and the first two rewrites), one ``SCH_ERR_ECC_UNCORR`` and one
``SCH_ERR_MOVE_CLEAR_LOST``, all with the destination's address.
``SCH_ERR_LINE_LOST`` for the line follows. A fifth
``SCH_ERR_WRITE_SLVERR`` is recorded only if the write that carries no byte
after the step is answered SLVERR too.

Move log and repair
~~~~~~~~~~~~~~~~~~~

The move log is 16 lines of card memory at ``MOVE_LOG_BASE``, one for each
path that can be in progress. Before the first step of a path, the engine
writes the path to its log line and waits for the acknowledgment. When the
path ends, whether it completed or was abandoned, the engine clears the
line's ``VALID`` bit. You must place the log in memory that nothing else
uses, set ``MOVE_LOG_BASE`` before you enable the first table, and clear the
16 lines before the first use.

.. list-table:: Move log line
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``VALID``
     - the line holds a path in progress
   * - 13:8
     - ``TABLE``
     - table of the path
   * - 19:16
     - ``LENGTH``
     - number of nodes in the path, 2 to 9
   * - 64 + 48n + 29 : 64 + 48n
     - node ``n`` bucket
     - bucket index of node ``n`` (``n`` from 0 to ``LENGTH`` - 1)
   * - 64 + 48n + 34 : 64 + 48n + 32
     - node ``n`` slot
     - slot index of node ``n``

Other bits are zero. Node 0 is the slot that receives the new key and node
``LENGTH`` - 1 is the free slot at the far end. Each step moves the content of
node ``n`` into node ``n + 1``, for ``n`` from ``LENGTH`` - 2 down to 0.

A reset can cut a step between its two writes, and then the key is in two
slots with identical content. The same holds for a reset during the error
handling of a step: card memory then holds the victim in its source slot,
its destination slot or both, with identical content. When you enable a
table, the block reads the
16 log lines first. For every line whose ``VALID`` bit is set and whose
``TABLE`` is this table, it compares each pair of consecutive nodes ``n`` and
``n + 1``. Where both slots hold identical content that is not empty, it
clears the slot of node ``n``. Then it clears the line's ``VALID`` bit. The
repair uses the descriptor as it is at the enable. Every write of the repair,
slot clears and ``VALID`` clears alike, has been answered by card memory before
``READY`` or ``STASH_ERROR`` sets, so once either bit reads 1 card memory
holds the repaired lines. The exception is a slot clear answered SLVERR,
which the bucket buffer keeps and writes again like any failed line write
(`Errors`_).

A path clears its log line only after its last step has answered, and so
after every write of its steps has succeeded. The exception is a step whose
line could not be written (``SCH_ERR_MOVE_CLEAR_LOST``). Its path leaves the
log line valid, and the line is not given to another path until a repair of
the path's table has read it. That repair runs at the table's next enable,
after a disable or a reset, and removes a second copy of the victim if the
lost line holds one. The key lock is released when the step answers, so a
delete of the victim can then clear the other copy. If the lost line still
holds the victim at the repair, the key is back in the table, and you delete
it again after the enable.

While all 16 log lines wait for a repair, the engine carries out no path. An
insert or upsert whose search ends in a path, of any length, then completes
with ``MEM_ERROR`` and changes nothing in the table or the move log. One whose
search finds no path goes to the stash as usual (`Outcomes`_). Such a command
leaves ``TABLE_STATUS.INFLIGHT`` when it completes, so it does not hold up the
disable and the enable whose repair frees the lines. For a search that ends
while the repair that frees a line is finishing, either outcome is possible.

The log lines are shared by all tables, and a repair handles only the lines
of its own table. For this reason `Clock and reset`_ requires that every
table enabled before a reset is enabled again, and that each of these enables
ends, before any command is submitted. If this rule is broken, a path of
another table can take over a log line that still holds a cut step, the
repair of the first table then never sees that step, and a second copy of the
moving key can remain in that table.

An insert, upsert or delete that finds its key in two slots, which only a
reset can leave behind, first clears one of them. Which copy is cleared is
free. A lookup returns either copy, since they are identical.

Ordering and outcomes
---------------------

Same line
~~~~~~~~~

Every request that touches a table line, whether a host load or store, a far
atomic or an engine access, takes effect atomically at one point, the
serialization point. Requests on one line take effect in the order in which
they arrive there, and each sees the effect of every earlier one. A ``READ2``
and every two-line engine request take their place in the arrival order of
both of their lines at once, so a ``READ2`` sees both lines as they were at
one moment.

The arrival order follows these rules, and is otherwise free:

* Requests accepted on one channel arrive in the order that channel accepted
  them. The channels are the host read channel, the host write channel and
  the far-atomic channel.
* A request accepted after you have received the response to another request
  arrives after it. A store counts as accepted once its AW and its last W
  beat have both been taken.
* Requests from different channels in flight at the same time, including
  requests presented in the same cycle, arrive in any order.

A reference model must therefore accept any interleaving that keeps these
rules. For example, when several sources send ``FAA64`` to one word, the old
values returned are distinct and the final value is the start value plus all
addends, and when several ``CAS64`` with the same expected value race, exactly
one succeeds.

Same key
~~~~~~~~

Operations on the same key take effect and complete in the order in which the
engine accepts them. Commands of one queue are accepted in SQ order, so two
commands of one queue for the same key complete in SQ order. Commands of
different queues for the same key take effect in some order, the same for every
observer, which is not fixed by their submission times. A command that you
submit after you have seen the completion entry of another takes effect after
it. The CQ lines of each queue are written on their own, so when two commands
for one key come from different queues, you can see the entry of the later
one before the entry of the earlier one. Operations on different keys of a table are independent, except that the
room left in the buckets and the stash depends on every insert and delete.

A move takes a lock on the key it moves. A delete of that key waits until the
move step in progress has finished and then finds the key in its new slot,
or in its old slot if the path was abandoned. The delete completes with
``DELETED`` and the key is absent afterwards, and the insert that was moving
it completes normally.

Same queue
~~~~~~~~~~

Commands of one queue start in SQ order and may complete in any order, except
for the same key and around a fence (`Fence`_).

Same table
~~~~~~~~~~

Disabling a table does not cancel its commands in flight
(`Enable and disable`_). A command either runs normally or completes with
``TABLE_DISABLED``.

Host requests on block-owned lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The engine writes CQ entries and move log lines straight to card memory, and
the bucket buffer writes host stores there too. The two writers are not
ordered against each other, so the block never lets them meet: host loads,
stores and far atomics on a queue or the move log are refused while the region
is in use, and so are host stores and far atomics on a stash
(`Lines the block owns`_). A refused request has no effect, so the engine's
queues, move log and stash directory stay as the engine wrote them, and every
other request goes on normally. Outside the times of use, and apart from
the four-cycle window around each start and end given there, these lines are
served at the serialization point like table lines. Such a request can leave
a copy of the line in the bucket buffer, which the engine's later direct
writes would not update. The claim that starts the next time of use waits for
these requests, writes the line back if it was changed and drops it
(`Lines the block owns`_), so a load after that time of use returns what the
engine wrote.

Same far tag
~~~~~~~~~~~~

Two requests with the same tag are answered one after the other in the order
they were sent (`Tags`_).

Host atomics on table lines
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A command completes only after every line write it made has been acknowledged,
so a host request sent after you have seen its completion entry sees its
effect. The host may change table slots directly, and each host request is
atomic at the serialization point. A host request that changes the
destination slot of a move step, or its source slot after the step has read
it, makes that step's check fail. The path is abandoned with every completed
step in place, the engine retries, and the host's change is kept. A change of
a source slot that lands before its step reads the slot is carried along: the
step moves the slot as it was read, provided it is not empty and its other
bucket is still the next bucket of the path, and abandons the path otherwise.
Because the engine's read of a source slot is not visible at the ports, a
reference model must accept either outcome for a change that lands while a
path is in progress, except for a change that lands while the path's move
log write waits for its acknowledgment, which comes before the first step's
read. The insert completes with ``INSERTED``, ``INSERTED_STASH`` or
``TABLE_FULL``.

The engine's guarantees on key placement (each key in exactly one slot of its
two buckets or the stash, and never absent) hold for keys that only commands
add and remove. If the host writes keys or tags itself, those guarantees
cover only what it leaves consistent. Host updates of inline values are safe
at any time.

Errors
------

Every engine access and every far atomic reports whether it took effect, so
an error never leaves you unsure what memory holds. The table gives the
outcome of each case.

A memory controller may answer SLVERR on a write whether or not it changed
the line in card memory, and the block works with either. It treats a line
whose write failed as unknown in card memory: the bucket buffer writes it
again before the line leaves the buffer, and a move step never clears one
copy of its victim before card memory has acknowledged the other
(`Move steps`_).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Outcome
   * - Fill read of a line returns SLVERR or poison
     - The line is not made resident. Each request waiting for it gets
       ``MEM_ERROR`` or ``POISONED``, not applied, in arrival order. A host
       load gets SLVERR, or OKAY with ``RUSER`` 1, and a host store gets
       SLVERR. A full-line host
       store among them is applied instead, and makes the line resident for
       the requests behind it. Requests arriving later start a new fill. The
       error log records ``SCH_ERR_FILL_SLVERR`` or ``SCH_ERR_FILL_POISON``.
   * - Uncorrectable ECC error in the bucket buffer
     - The line is poisoned. Requests that read it get ``POISONED``, not
       applied. A full-line host store clears the poison, and the line is
       also dropped by an invalidate, or when its way is needed, after which
       it is read again from card memory. The error log records
       ``SCH_ERR_ECC_UNCORR``. A poisoned line is never written to card
       memory from the buffer. If its last write had failed, the write that
       repeats it sets no ``wstrb`` bit, so card memory keeps what it holds.
       The change of the failed write is then lost, and the line is handled
       as a lost line (next row) once the repeated write has been answered,
       whatever its response. A move step that holds the line writes its own
       slot alone (`Uncorrectable errors in a move step`_).
   * - Correctable ECC error in the bucket buffer
     - Corrected, counted once in ``ECC_CORR_COUNT``, and the corrected line
       is written back into the buffer.
   * - Line write returns SLVERR
     - The request that made the change gets ``MEM_ERROR``, applied (host:
       SLVERR, command: ``MEM_ERROR``). The buffer keeps the new content and
       writes the line again before it leaves the buffer. If that write fails
       too, or the line is poisoned by then, the line is lost. The error log
       records ``SCH_ERR_LINE_LOST`` and the line leaves the buffer without
       another write. The error log records ``SCH_ERR_WRITE_SLVERR`` once for
       each write of the line answered SLVERR, the rewrite included, so a
       line whose one failed write is followed by a failed rewrite has two
       such records. A rewrite of a poisoned line that carries no byte is
       recorded in the same way when it is answered SLVERR. Because a write
       answered SLVERR may still have been made, card memory then holds the line as the last write
       answered OKAY before the first failure left it, or the whole line of
       one of the writes after that one. A request accepted after the ``SCH_ERR_LINE_LOST`` record can be
       read from the error log sees that content, read by a new fill that can
       fail like any other, with the changes of the requests ahead of it on
       the line. For a request accepted before the record, whether it sees
       the buffer's content or card memory's is free.
   * - SLVERR on the copying write of a move step
     - The destination slot is restored and its line written again, and the
       source is not cleared. The step fails with ``MEM_ERROR``, not
       applied, with the key in its source slot, the path stops without a
       retry, and the insert completes with ``MEM_ERROR``. The error log
       records ``SCH_ERR_WRITE_SLVERR`` for the destination line. If the
       restoring write fails too, the step writes the line again, up to three
       times, before it answers (`Move steps`_).
   * - SLVERR on the clearing write of a move step
     - Both lines stay held and the source line is written again, up to three
       times, each failure recorded as ``SCH_ERR_WRITE_SLVERR``. If a rewrite
       succeeds, the step succeeds and the path goes on. If all fail, the
       step is reverted: the source line is written with the victim back in
       its slot, and only after card memory has acknowledged that write is
       the destination slot cleared and its line written. The step fails
       with ``MEM_ERROR``, not applied, with the key in its source slot only,
       the path stops without a retry, and the insert completes with
       ``MEM_ERROR``. If the destination's write fails, the step writes that
       line again, up to three times, before it answers.
   * - SLVERR on the revert's write of the source line
     - The destination is not cleared, and the step stays made: the key is
       in its destination slot, where card memory acknowledged the copy, and
       the source slot stays clear in the bucket buffer. The step fails with
       ``MEM_ERROR``, applied, the path stops without a retry, and the insert
       completes with ``MEM_ERROR``. The error log records
       ``SCH_ERR_WRITE_SLVERR`` for the source line, which the step writes
       again, up to three times, before it answers.
   * - SLVERR on the last write of a move step and on its three rewrites
     - The step answers ``MEM_ERROR`` as its case above says. The error log
       records ``SCH_ERR_MOVE_CLEAR_LOST`` with the failed line, whose
       content in card memory is unknown. The path's move log line stays
       valid until a repair of the table reads it (`Move log and repair`_).
   * - Search ends in a path while all 16 move log lines wait for a repair
     - The insert or upsert completes with ``MEM_ERROR``. Nothing is written
       to the table or the move log, and the error log records nothing for
       it. A search that finds no path sends the key to the stash as usual
       (`Move log and repair`_).
   * - Record fetch of a pointer table returns SLVERR or poison
     - The operation completes with ``MEM_ERROR`` or ``POISONED``. The error
       log records ``SCH_ERR_RECORD_ERROR``.
   * - Move log write returns SLVERR
     - The path is abandoned before its first step and counts as a retry. The
       error log records ``SCH_ERR_WRITE_SLVERR`` from the mover. The failed
       write may have been made, so the log line is then written with
       ``VALID`` zero, as at the end of any path.
   * - Write that clears a log line's ``VALID`` returns SLVERR
     - The error log records ``SCH_ERR_WRITE_SLVERR`` from the mover with the
       log line's byte address. The command still completes with the status
       of its path, once this write is answered, and the line is not written
       again. Card memory can keep the line with ``VALID`` set until
       the next path in that line or the next repair. A path that ended leaves
       no two consecutive nodes with identical content, so the repair of such
       a line only clears its ``VALID`` bit.
   * - Move log read returns SLVERR or poison while a table is enabled
     - That log line is skipped by the repair. The error log records
       ``SCH_ERR_FILL_SLVERR`` or ``SCH_ERR_FILL_POISON`` from the mover. A
       pair read of the repair that fails skips that pair without a record from
       the mover.
   * - Stash line read returns SLVERR or poison while a table is enabled
     - The enable fails with ``TABLE_STATUS.STASH_ERROR`` and the table stays
       disabled (`Enable and disable`_). The error log records
       ``SCH_ERR_STASH_READ``.
   * - Command fetch returns SLVERR or poison
     - A ``FETCH_ERROR`` entry, an error log record, and the queue stops
       (`Queue enable, disable and errors`_).
   * - CQ write returns SLVERR
     - An error log record, and the queue stops.
   * - Bad command
     - ``INVALID_COMMAND``, ``TABLE_DISABLED`` or ``INVALID_KEY``.
   * - Stash full
     - ``TABLE_FULL``, nothing written.
   * - Descriptor write to an enabled table
     - AXI4-Lite SLVERR, descriptor unchanged.

A command that completes with ``MEM_ERROR`` because the write of its final
change failed (the compare-and-swap that placed the key, the update or the
clear) has made that change. It is in the bucket buffer, and it reaches card
memory unless the error log records ``SCH_ERR_LINE_LOST`` for the line. A
command that completes with ``MEM_ERROR`` or ``POISONED`` for any other reason
has left its key as it was, apart from completed move steps. A step whose
revert could not write the source line counts as completed: its victim is in
its other bucket.

A host store that is not applied because of poison gets ``BRESP`` SLVERR,
since a write response has no poison bit. A host load of a poisoned line gets
``RRESP`` OKAY with ``RUSER`` 1, and a far atomic gets ``POISONED``.

Error log
~~~~~~~~~

The error log is a FIFO of 32 records, read through registers
(`Error log registers`_). A record that arrives while the FIFO is full is
dropped and counted in ``ERRLOG_OVERFLOW``. Each record has a unit, a code
and a 48-bit information field.

.. list-table::
   :header-rows: 1
   :widths: 8 30 14 48

   * - Code
     - Name
     - Unit
     - Information
   * - 0x01
     - ``SCH_ERR_FILL_SLVERR``
     - fau, mov
     - byte address of the line
   * - 0x02
     - ``SCH_ERR_FILL_POISON``
     - fau, mov
     - byte address of the line
   * - 0x03
     - ``SCH_ERR_WRITE_SLVERR``
     - fau, mov
     - byte address of the line
   * - 0x04
     - ``SCH_ERR_LINE_LOST``
     - fau
     - byte address of the line
   * - 0x05
     - ``SCH_ERR_ECC_UNCORR``
     - fau
     - byte address of the line
   * - 0x06
     - ``SCH_ERR_FAR_TAG_REUSE``
     - fau
     - tag in bits 5:0
   * - 0x07
     - ``SCH_ERR_HOST_BAD_SHAPE``
     - fau
     - byte address of the transaction
   * - 0x08
     - ``SCH_ERR_FETCH_SLVERR``
     - qm
     - byte address of the SQ line
   * - 0x09
     - ``SCH_ERR_FETCH_POISON``
     - qm
     - byte address of the SQ line
   * - 0x0A
     - ``SCH_ERR_CQ_SLVERR``
     - cpl
     - byte address of the CQ line
   * - 0x0B
     - ``SCH_ERR_RECORD_ERROR``
     - cmp
     - byte address of the record line
   * - 0x0C
     - ``SCH_ERR_MOVE_CLEAR_LOST``
     - fau
     - byte address of a line that a move step wrote three more times
       without success
   * - 0x0D
     - ``SCH_ERR_MEM_STRAY``
     - mem
     - a memory response whose ID has nothing in flight; bit 0 port 0 read,
       bit 1 port 1 read, bit 2 port 0 write, bit 3 port 1 write
   * - 0x0E
     - ``SCH_ERR_STASH_READ``
     - ctx
     - a stash line that could not be read while a table was enabled, so
       the enable failed; bits 7:0 the read's tag (stash line in bits 2:0),
       bits 10:8 the status, bits 21:16 the table. The read is a request of
       sch_fau, which logs the error too, as ``SCH_ERR_FILL_SLVERR`` or
       ``SCH_ERR_FILL_POISON`` for a failed fill and as
       ``SCH_ERR_ECC_UNCORR``, once for the line, for a line poisoned in the
       bucket buffer
   * - 0x0F
     - ``SCH_ERR_SEARCH_READ``
     - bfs
     - a bucket read of a path search that failed; the bucket is left out of
       the search. Bits 7:0 the read's tag, bits 10:8 the status. The read
       is a request of sch_fau, which logs the error too, as
       ``SCH_ERR_FILL_SLVERR`` or ``SCH_ERR_FILL_POISON`` for a failed fill
       and as ``SCH_ERR_ECC_UNCORR``, once for the line, for a line poisoned
       in the bucket buffer
   * - 0x10
     - ``SCH_ERR_HOST_REGION``
     - fau
     - byte address of a host load or store refused because its line lies in
       a queue, stash or move log in use

.. list-table:: Unit numbers
   :header-rows: 1
   :widths: 10 10 10 10 10 10 10 10 10 10

   * - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
   * - reg
     - mem
     - fau
     - qm
     - hash
     - ctx
     - cmp
     - bfs
     - mov
     - cpl

In ``SCH_ERR_STASH_READ`` and ``SCH_ERR_SEARCH_READ``, bits 10:8 hold the
status of the read in the codes of ``far_rsp_status``: 2 (``MEM_ERROR``) for
SLVERR and 3 (``POISONED``) for poison. Bits 7:3 of the tag are internal and
can take any value.

Records from one unit are kept in the order that unit produced them. The
order between records of different units in the same cycle is free.

Register map
------------

Registers are 32 bits wide on a 16-bit byte address. The access types are
read-only (RO), read-write (RW), write-only (WO, reads zero), write 1 to clear
(W1C), write 1 to start (W1S, reads 1 while running) and write to clear (WC,
any written value clears the register). A register counter wraps at 2^32.

The register slave answers SLVERR, and changes nothing, for a write whose
``WSTRB`` is not all ones, for an address not listed below (a read then
returns zero), for a write to an RO register, and for the cases named with
each register.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 9 22 9 14 46

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x53434845
     - ASCII "SCHE"
   * - 0x0004
     - ``VERSION``
     - RO
     - 0x00010000
     - major version in 31:16, minor in 15:0
   * - 0x0008
     - ``PARAMS``
     - RO
     - 0x00001040
     - ``TABLES`` 7:0 (64), ``QUEUES`` 15:8 (16), ``IL_BIT`` 21:16 (the
       interleave parameter, 0 by default)
   * - 0x000C
     - ``STATUS``
     - RO
     - 0x00000001
     - ``IDLE`` 0 (no command fetched or in flight in any queue),
       ``ERR_PENDING`` 1 (the error log holds a record), ``RESIZE_PENDING`` 2
       (a ``RESIZE_REQ`` bit is set)
   * - 0x0010
     - ``MOVE_LOG_BASE_LO``
     - RW
     - 0
     - byte address bits 31:10 in 31:10. Bits 9:0 read zero
   * - 0x0014
     - ``MOVE_LOG_BASE_HI``
     - RW
     - 0
     - byte address bits 47:32 in 15:0
   * - 0x0018
     - ``EVENT_ROUTE``
     - RW
     - 0
     - ``ERR_QUEUE`` 3:0, ``ERR_EN`` 7, ``RESIZE_QUEUE`` 11:8,
       ``RESIZE_EN`` 15
   * - 0x0020
     - ``ECC_INJECT``
     - WO
     - 0
     - ``SINGLE`` 0 flips one bit, ``DOUBLE`` 1 flips two bits, of the next
       line written into the bucket buffer
   * - 0x0024
     - ``ECC_CORR_COUNT``
     - WC
     - 0
     - corrected single-bit errors
   * - 0x0028
     - ``ECC_UNCORR_COUNT``
     - WC
     - 0
     - uncorrectable errors
   * - 0x0030
     - ``ERRLOG_COUNT``
     - RO
     - 0
     - records in the error log, 0 to 32, in 5:0
   * - 0x0034
     - ``ERRLOG_OVERFLOW``
     - WC
     - 0
     - records dropped because the log was full
   * - 0x0038
     - ``ERRLOG_INFO_LO``
     - RO
     - 0
     - oldest record: information bits 31:0
   * - 0x003C
     - ``ERRLOG_INFO_HI``
     - RO
     - 0
     - oldest record: information bits 47:32 in 15:0, ``CODE`` 23:16,
       ``UNIT`` 27:24, ``VALID`` 31 (the log is not empty)
   * - 0x0040
     - ``ERRLOG_POP``
     - WO
     - 0
     - any write removes the oldest record. No effect on an empty log
   * - 0x0050
     - ``RESIZE_REQ_LO``
     - W1C
     - 0
     - resize request of tables 31 to 0
   * - 0x0054
     - ``RESIZE_REQ_HI``
     - W1C
     - 0
     - resize request of tables 63 to 32
   * - 0x0058
     - ``TABLE_READY_LO``
     - RO
     - 0
     - ``TABLE_STATUS.READY`` of tables 31 to 0
   * - 0x005C
     - ``TABLE_READY_HI``
     - RO
     - 0
     - ``TABLE_STATUS.READY`` of tables 63 to 32

A write to ``MOVE_LOG_BASE_LO`` or ``MOVE_LOG_BASE_HI`` gets SLVERR, and changes
nothing, while any table is enabled, runs an enable (``TABLE_STATUS.REPAIR``
set) or has commands in flight (``TABLE_STATUS.INFLIGHT`` not zero). A path of
a disabled table can still be running on its log line, or clearing it, until
the table's in-flight count reaches zero.

Error log registers
~~~~~~~~~~~~~~~~~~~

You read the oldest record from ``ERRLOG_INFO_LO`` and ``ERRLOG_INFO_HI``,
which have no side effects, and then write ``ERRLOG_POP`` to remove it. Both
registers read zero while the log is empty.

Table registers
~~~~~~~~~~~~~~~

The descriptor of table ``t`` is at ``0x1000 + 0x20 t``. All its registers
reset to zero, and each write to one of them gets SLVERR while the table is
enabled, its enable runs or its in-flight count is not zero (`Descriptor`_).

.. list-table::
   :header-rows: 1
   :widths: 10 22 10 58

   * - Offset
     - Name
     - Type
     - Fields
   * - +0x00
     - ``BASE_LO``
     - RW
     - bucket 0 byte address bits 31:6 in 31:6. Bits 5:0 read zero
   * - +0x04
     - ``BASE_HI``
     - RW
     - bucket 0 byte address bits 47:32 in 15:0
   * - +0x08
     - ``STASH_LO``
     - RW
     - stash byte address bits 31:9 in 31:9. Bits 8:0 read zero
   * - +0x0C
     - ``STASH_HI``
     - RW
     - stash byte address bits 47:32 in 15:0
   * - +0x10
     - ``CFG``
     - RW
     - ``LOG2_BUCKETS`` 4:0, ``MODE`` 7, ``KICK_LIMIT`` 11:8,
       ``RETRY_LIMIT`` 14:12, ``BUDGET`` 24:16
   * - +0x14
     - ``SEED1``
     - RW
     - seed of ``h1``
   * - +0x18
     - ``SEED2``
     - RW
     - seed of ``h2``

The control and status of table ``t`` are at ``0x1800 + 0x10 t``.

.. list-table::
   :header-rows: 1
   :widths: 10 22 12 56

   * - Offset
     - Name
     - Type
     - Fields
   * - +0x0
     - ``TABLE_CTRL``
     - RW, W1S
     - ``ENABLE`` 0 (RW), ``FLUSH`` 1 (W1S), ``INVALIDATE`` 2 (W1S)
   * - +0x4
     - ``TABLE_STATUS``
     - RO
     - ``READY`` 0, ``REPAIR`` 1 (enable-time repair and stash directory
       rebuild running), ``MAINT`` 2 (flush or invalidate running),
       ``STASH_ERROR`` 3 (the last enable failed on a stash line read),
       ``INFLIGHT`` 23:16 (commands in flight, 0 to 128)

Both reset to zero. A ``TABLE_CTRL`` write gets SLVERR, and none of its bits
take effect, when it sets ``ENABLE`` on a disabled table that cannot be
enabled (`Enable and disable`_), clears ``ENABLE`` while ``REPAIR`` is set, or
sets ``FLUSH`` or ``INVALIDATE`` while a flush or invalidate of the table
runs.

Queue registers
~~~~~~~~~~~~~~~

The registers of queue ``q`` are at ``0x2000 + 0x40 q``. All except
``Q_STATUS`` reset to zero.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Offset
     - Name
     - Type
     - Fields
   * - +0x00
     - ``SQ_BASE_LO``
     - RW
     - SQ byte address bits 31:9 in 31:9. Bits 8:0 read zero
   * - +0x04
     - ``SQ_BASE_HI``
     - RW
     - SQ byte address bits 47:32 in 15:0
   * - +0x08
     - ``CQ_BASE_LO``
     - RW
     - CQ byte address bits 31:6 in 31:6. Bits 5:0 read zero
   * - +0x0C
     - ``CQ_BASE_HI``
     - RW
     - CQ byte address bits 47:32 in 15:0
   * - +0x10
     - ``Q_SIZE``
     - RW
     - ``SQ_LOG2`` 4:0 and ``CQ_LOG2`` 12:8, each 2 to 16
   * - +0x14
     - ``Q_CTRL``
     - RW
     - ``ENABLE`` 0
   * - +0x18
     - ``Q_COAL``
     - RW
     - ``COAL_COUNT`` 7:0 (entries, 0 turns the count off), ``COAL_TIMER``
       31:16 (cycles, 0 turns the timer off)
   * - +0x1C
     - ``Q_STATUS``
     - RO
     - ``STOPPED`` 0, ``FETCH_ERR`` 1, ``CQ_ERR`` 2, ``IDLE`` 3, ``PHASE`` 4
       (phase of the next CQ entry), ``INFLIGHT`` 15:8 (commands that
       ``SQ_HEAD`` has passed and that have not yet completed)
   * - +0x20
     - ``SQ_TAIL``
     - RW
     - SQ tail index in 15:0, the SQ doorbell
   * - +0x24
     - ``CQ_HEAD``
     - RW
     - CQ head index in 15:0, the CQ doorbell
   * - +0x28
     - ``SQ_HEAD``
     - RO
     - SQ head index in 15:0
   * - +0x2C
     - ``CQ_TAIL``
     - RO
     - CQ tail index in 15:0

``Q_STATUS`` reads 0x00000018 (``IDLE`` and ``PHASE`` set) after reset. The
SLVERR cases of these registers are given in `Rings and doorbells`_ and
`Queue enable, disable and errors`_.

Statistics registers
~~~~~~~~~~~~~~~~~~~~

The statistics of table ``t`` are at ``0x4000 + 0x40 t``. Every counter is WC
and resets to zero. The four operation counters count each completed command
of their opcode on the table, whatever its status, except
``INVALID_COMMAND`` and ``TABLE_DISABLED``. The other counters count the
events named below. When a write and a count meet in the same cycle, which one
takes effect first is free. A read is answered within 420 cycles of its
acceptance, and so is a write.

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - Offset
     - Name
     - Counts
   * - +0x00
     - ``LOOKUPS``
     - completed lookups
   * - +0x04
     - ``INSERTS``
     - completed inserts
   * - +0x08
     - ``UPSERTS``
     - completed upserts
   * - +0x0C
     - ``DELETES``
     - completed deletes
   * - +0x10 + 4n
     - ``KICKS_n``
     - operations that completed with ``INSERTED`` after ``n``
       displacements, for ``n`` from 0 to 8 (+0x10 to +0x30)
   * - +0x34
     - ``RETRIES``
     - retries of every kind (`Retries`_)
   * - +0x38
     - ``STASH_INSERTS``
     - operations that completed with ``INSERTED_STASH``
   * - +0x3C
     - ``FALSE_POS``
     - tag matches whose record held a different key (pointer tables)

Buffer geometry and progress bounds
-----------------------------------

The figures of this section are those of sch_top, which builds sch_fau with
the defaults of its parameters (Microarchitecture, section Parameters of
sch_fau). The serialization point keeps a bucket buffer of 256 lines,
organized as 32 sets of 8 ways. A line's set is bits 4:0 of its line address, and a way is
numbered ``8 * set + way``. Lines with the same bits 4:0 therefore compete for
8 ways. A line is held in its way while a request waits for it, while a write
of it is outstanding, and while a move step or a two-line read holds it. The
serialization point tracks up to 128 lines with waiting requests, and 16 of
these are kept for host single-line requests, so host loads, stores and
atomics make progress when engine requests hold every other entry.

A request waiting for a way in a set whose 8 ways are all held gets one: the
block picks a line of that set and drains it. New requests to a draining line
wait before they reach the serialization point until the line has no waiting
request and no outstanding write. A waiting host or far-atomic request stalls
its channel. A waiting engine request holds up only the later engine requests
that share one of its lines. The way is then given to the waiting request.

The bounds below hold when the memory controllers answer every request after
a fixed latency of ``L`` cycles without errors, the block's response channels
are never held, and at most 16 requests wait for any one line. Each is
measured from the cycle the request is accepted at its port to the cycle its
last response beat is transferred.

A request can also wait for an earlier request that must arrive before it
and is still waiting, either an earlier request of its channel or an older
engine request on one of its lines. While an older two-line request waits
for conflict-table entries, every younger request waits for it too, so that
the entries in use can only drain. A request's bound is then its own row
plus the bounds of the requests it waits for. For example, a ``READ2`` that the far-atomic channel
accepts right behind a ``CAS64`` to a line of a fully held set is bounded by
1,744 + 992 cycles at ``L`` = 120.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Request
     - Bound
     - At ``L`` = 120
   * - a two-line request (``READ2``, or an engine pair read or move step)
       under any mix of single-line traffic
     - 4L + 512 cycles
     - 992 cycles
   * - a request for a line whose set has all 8 ways held by busy lines
     - 6L + 1024 cycles
     - 1,744 cycles
   * - a host single-line request while engine requests hold every
       conflict-table entry open to them
     - 2L + 256 cycles
     - 496 cycles
   * - a host single-line request accepted while older two-line requests
       wait for conflict-table entries, at most 12 of them (eight engine
       requests and four ``READ2``)
     - 2L + 256 + 12 (4L + 512) cycles
     - 12,400 cycles

The drain of a region claim (`Lines the block owns`_) is bounded under the
same conditions. The write that started the claim is answered at most
L + 544 cycles (664 cycles at ``L`` = 120) after the last response of the
host transactions and far-atomic requests it waits for has been transferred,
or after the claim started if there are none. The bound does
not depend on how many lines of the region the buffer holds. Every change of
such a line has been written to card memory before its request was answered,
so the drain writes none of them again, and it visits every set of each
region of the claim, one at a time, whether a line of the region is there or
not. A write of another line that is in flight when the drain starts is
waited for within the same bound.

The constant terms belong to the buffer of 256 lines. A unit built with
fewer buffer lines (its ``LINES`` parameter) has the constants scaled by
``LINES``, plus 64 cycles of its own pipeline, which do not shrink with the
buffer: 2L + ``LINES`` + 64, 4L + 2 ``LINES`` + 64 and 6L + 4 ``LINES`` + 64
cycles, and L + 2 ``LINES`` + 32 for the drain of a claim. At 8 lines, a
partial host store behind a fill takes 2L plus about 40 cycles, over
2L + ``LINES``.

These bounds are checked in simulation by the block's bound checkers, which
run in every unit and top-level test, and are not proved. The proofs, made
at reduced sizes, cover only parts of the path (Formal proofs, section
Progress of sch_fau). The wait of an answer at the far-atomic, host and
engine ports after the datapath has produced it is proved (18 and 8 cycles
at those sizes for the far-atomic and engine ports, the host wait below for
every ``AxLEN``). The scheduler's wait from the cycle a request owns
its lines to its issue, 13 cycles with neighbours that answer after fixed
waits, is checked only for the first 18 cycles after reset, with at most two
requests at a time. The allocation stage and the datapath have no formal
bound.

A host response channel carries one transaction at a time, all beats of a
read in a row, so a host transaction also waits for the beats that its
channel sends first for other transactions. Once the datapath has answered
it and every earlier transaction of its ID and direction has been answered,
it is answered within 2 + B cycles in which its channel is not held. B
counts ``ARLEN`` + 1 beats for each read and one response for each write that
goes first. At most one transaction of each other host slot goes first (31
at full size), and it may have been accepted after the waiting one. A load
can therefore wait up to 2 + 31 x 256 = 7,938 cycles behind reads of a bad
shape. B adds to the host bounds of the table above, which count no such
beats.

Performance targets
-------------------

Targets, all at one 400 MHz clock with ``IL_BIT`` 0 (the default) and the
memory model at 120 cycles of latency:

- Lookups: at least 150 M/s sustained on an inline table of 2^20 buckets at
  90% load, with uniform keys from all 16 queues. That is 19.2 GB/s of the
  51.2 available and about 45 lookups in flight.
- Inserts: at least 40 M/s, averaged over filling that table from empty to
  90%, with kick limit 8 and budget 256.
- Load factor: the same table filled to 93% load with fewer than one insert in
  1,000 sent to the stash.
- Hot line: CAS64 on one resident line at one every four cycles, with host and
  engine requests served in arrival order.
