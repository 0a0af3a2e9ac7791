Schooner-CHE interface specification
====================================

Ports
-----

All ports are synchronous to ``clk`` (400 MHz). ``rst_n`` is the active-low
asynchronous reset.

Host AXI4 slave
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
   * - ``s_axi_awid``, ``s_axi_bid``, ``s_axi_arid``, ``s_axi_rid``
     - in, out, in, out
     - 8
   * - ``s_axi_awaddr``, ``s_axi_araddr``
     - in
     - 48
   * - ``s_axi_awlen``, ``s_axi_arlen``
     - in
     - 8
   * - ``s_axi_awsize``, ``s_axi_arsize``
     - in
     - 3
   * - ``s_axi_awburst``, ``s_axi_arburst``
     - in
     - 2
   * - ``s_axi_awvalid`` / ``s_axi_awready``, ``s_axi_wvalid`` /
       ``s_axi_wready``, ``s_axi_bvalid`` / ``s_axi_bready``,
       ``s_axi_arvalid`` / ``s_axi_arready``, ``s_axi_rvalid`` /
       ``s_axi_rready``
     -
     - 1
   * - ``s_axi_wdata``, ``s_axi_rdata``
     - in, out
     - 512
   * - ``s_axi_wstrb``
     - in
     - 64
   * - ``s_axi_wlast``, ``s_axi_rlast``
     - in, out
     - 1
   * - ``s_axi_bresp``, ``s_axi_rresp``
     - out
     - 2
   * - ``s_axi_ruser``
     - out
     - 1, poison

Far-atomic channel
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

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
     - byte addresses; ``addr1`` is the second line of ``READ2``
   * - ``far_req_cmp``
     - in
     - 128
     - compare value of ``CAS64`` (bits 63:0) and ``CAS128``
   * - ``far_req_swp``
     - in
     - 128
     - swap value of ``CAS64``, ``CAS128`` and ``SWAP64``, addend of
       ``FAA64``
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
     - last beat (``READ2`` has two beats)
   * - ``far_rsp_data``
     - out
     - 512
     - old value in the low bits, or a line of ``READ2``

Memory AXI4 masters
~~~~~~~~~~~~~~~~~~~

Two masters, ``m0_axi_*`` and ``m1_axi_*``, each with the AXI4 signals
``awid``, ``awaddr``, ``awlen``, ``awsize``, ``awburst``, ``awvalid``,
``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``,
``bresp``, ``bvalid``, ``bready``, ``arid``, ``araddr``, ``arlen``, ``arsize``,
``arburst``, ``arvalid``, ``arready``, ``rid``, ``rdata``, ``rresp``,
``rlast``, ``ruser`` (1 bit, poison), ``rvalid`` and ``rready``. IDs are 8
bits, addresses 48 bits, data 512 bits. Every transaction is one aligned
64-byte beat (``len`` 0, ``size`` 6, ``burst`` INCR).

Register slave and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AXI4-Lite slave ``s_axil_*`` has a 16-bit byte address and 32-bit data.
``irq`` is 16 level outputs, one per queue.
