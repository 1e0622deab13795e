AXI manager (pv_mem)
====================

pv_mem is the only AXI4 manager of the block. It takes burst requests from
four read clients and two write clients, issues them on one 128-bit AXI4 port
and returns the data and responses to the client that asked. Reads are granted
earliest deadline first and are tracked until their last beat, so that a read
that misses its slot or fails can be reported against the first macroblock
that needs it.

The unit is split into ``pv_mem`` (reset and quiet period, fixed burst
attributes), ``pv_mem_rd`` (read arbitration, burst tracking and error
reports), ``pv_mem_wr`` (write arbitration, W ordering and responses) and
``pv_mem_stage``, a two-entry register stage used on every request and AXI
output path.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``QUIET_CYCLES``
     - 512
     - cycles after reset release in which no request is issued and every
       response is dropped

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``i_slot_num``, ``i_slot_start``
     - in
     - ``slot_num_t``, 1
     - slot number and the one-cycle slot start strobe from pv_slot
   * - ``i_rd_req``, ``o_rd_ready``
     - in, out
     - ``pv_rd_req_t``, 1 per read client
     - read request with length, deadline and ``mb_idx``
   * - ``o_rd_beat``
     - out
     - ``pv_rd_beat_t`` per read client
     - read data
   * - ``o_rd_err``
     - out
     - ``pv_rd_err_t``
     - late or failed read
   * - ``i_wr_req``, ``o_wr_ready``
     - in, out
     - ``pv_wr_req_t``, 1 per write client
     - write request with length
   * - ``i_wr_beat``, ``o_wr_beat_ready``
     - in, out
     - ``pv_wr_beat_t``, 1 per write client
     - write data
   * - ``o_wr_rsp``
     - out
     - ``pv_wr_rsp_t`` per write client
     - write response
   * - ``o_axi_*``, ``i_axi_*``
     - out, in
     - AXI4
     - manager port, 4-bit ID, 32-bit address, 128-bit data

Clients
-------

.. list-table::
   :header-rows: 1

   * - Client
     - Direction
     - AXI ID
   * - ``RD_LUMA``
     - read
     - ARID 0
   * - ``RD_CHROMA``
     - read
     - ARID 1
   * - ``RD_SRC``
     - read
     - ARID 2
   * - ``RD_MAP``
     - read
     - ARID 3
   * - ``WR_REC``
     - write
     - AWID 0
   * - ``WR_BS``
     - write
     - AWID 1

Every burst is INCR with AxSIZE 4 (16 bytes), AxLOCK 0, AxCACHE 0011 and
AxPROT 000. Addresses must be 16-byte aligned, and a burst of ``len + 1`` beats
must not cross a 4 KB boundary. The clients guarantee both, and pv_mem asserts
them.

Reads
-----

Each read client has its own two-entry request stage. ``o_rd_ready`` is high
whenever that stage has room, so you can present a request every cycle and it
is taken in any cycle with ``valid`` and ``ready``. ``o_rd_ready`` never
depends on the request in the same cycle.

At most one request per cycle is granted from the heads of the four stages. The
head with the smallest ``deadline - i_slot_num``, taken as a signed 16-bit
difference, wins. Equal differences go to the lower client number (luma, then
chroma, then source, then the QP map), so a map read loses a tie with a source read. The signed difference keeps the order correct across the
wrap of the slot number. A grant also needs a free tracking entry and room in
the AR stage. With ARREADY high, one read is issued every cycle, and ARVALID
rises two cycles after the request is taken on an idle port.

pv_mem holds 16 tracking entries (``MAX_READS_IN_FLIGHT``). An entry is taken at
the grant and released by the last beat of its burst, so no more than 16 reads
are ever issued and unfinished. Each entry keeps the client, the deadline, the
``mb_idx`` and the first error response seen.

``o_axi_rready`` is high in every cycle outside reset. R beats are matched by
RID to the oldest unfinished burst of that client and appear on
``o_rd_beat[client]`` one cycle after the R handshake, in request order per
client. Beats of different clients can interleave. ``err`` is set on each beat
whose RRESP is SLVERR or DECERR. A beat whose RID has no unfinished burst is
dropped.

Deadlines and read errors
-------------------------

A read must land before its deadline slot starts. It is late when its last
beat has not been accepted on R by the cycle in which ``i_slot_start`` is high
and ``deadline - i_slot_num`` is zero or negative. In that cycle
``i_slot_num`` must already hold the number of the slot that starts. A read
that is granted when its deadline slot has already started is late from the
grant. A late read is reported once with kind ``ERR_LATE``. Its beats are still
delivered when they arrive, and the client discards them.

A read whose beats returned SLVERR or DECERR is reported once, on its last beat,
with the kind of the first failing beat. A read can therefore be reported twice,
once as late and once as failed.

``o_rd_err`` is a one-cycle pulse carrying the kind, the client and the
``mb_idx`` of the read.

.. list-table::
   :header-rows: 1

   * - Event
     - ``o_rd_err`` pulse
   * - read late at a slot start
     - 4 cycles after ``i_slot_start``
   * - read late at its grant
     - 4 cycles after the grant
   * - read failed
     - 2 cycles after its last R beat

Only one report fits a cycle. When several reports fall in the same cycle
(late reads found at one slot start, or a late read and a failed one), the
report with the smallest ``mb_idx`` is kept and the others are dropped. pv_slot
acts on the first failing macroblock only, and every macroblock after it is
discarded anyway, so nothing is lost.

Writes
------

A write request is granted when the AW stage has room, fewer than four granted
bursts are still waiting to send their data, and the client has fewer than 16
bursts without a response. When both clients ask in the same cycle the grant
alternates between them, starting with ``WR_REC`` after reset. ``o_wr_ready``
is combinational from both clients' ``valid``.

Each accepted AW is queued with its client and length. W beats are then taken
from that client with ``o_wr_beat_ready``, one burst at a time in AW order and
never interleaved, and no beat is sent before its AW has been accepted. WLAST
is generated from the burst length, and the client's ``last`` must agree with
it. Up to 16 write bursts per client can await their B response.

``o_axi_bready`` is high in every cycle outside reset. A B response is
returned on ``o_wr_rsp[BID]`` one cycle after the handshake, in request order
per client, with ``err`` set for SLVERR and DECERR.

Reset and quiet period
----------------------

While ``i_rst_n`` is low, every valid and ready that pv_mem drives is low,
including the client-side ``o_rd_ready``, ``o_wr_ready`` and
``o_wr_beat_ready``. Every request, tracking entry and queued write is lost.

Count the first cycle with ``i_rst_n`` high as cycle 0. RREADY and BREADY rise
in cycle 1. In cycles 0 to ``QUIET_CYCLES - 1`` ARVALID, AWVALID and every
client ready stay low, and every R beat and B response that arrives is
accepted and dropped. In cycle ``QUIET_CYCLES`` the client readies rise, and a
request presented in that cycle is taken.

A response left over from before the reset must arrive inside the quiet period,
otherwise it can match a new burst of the same ID. Set ``QUIET_CYCLES`` above
the longest time, counted from reset release, that your interconnect can take
to return the last beat owed to the block. With 16 reads owed, 300 cycles of
read latency and 40% of the bus taken by other masters, the testbench measured
up to 719 cycles, so it runs with ``QUIET_CYCLES`` = 1,024. The default of 512
only covers an interconnect that drains faster.

A write burst cut by reset leaves the interconnect waiting for W beats. Reset
the block together with its interconnect port.

Assertions
----------

Each module ends with concurrent assertions, run in Verilator. The same
properties are repeated as immediate assertions over registered history under
``FORMAL`` for SymbiYosys, which accepts only that form.

.. list-table::
   :header-rows: 1

   * - Property
     - Module
   * - AR, AW and W held with stable payload until accepted
     - ``pv_mem_rd``, ``pv_mem_wr``
   * - no more than 16 reads between AR handshake and last R beat
     - ``pv_mem_rd``
   * - no AR, AW or write request crosses 4 KB or is misaligned
     - ``pv_mem_rd``, ``pv_mem_wr``
   * - every R beat outside the quiet period belongs to an issued burst of its
       ID, and RLAST falls on the burst's last beat
     - ``pv_mem_rd``
   * - W beats only for bursts whose AW was accepted, client ``last`` on the
       burst's last beat, W order queue never overflows
     - ``pv_mem_wr``
   * - every B response outside the quiet period belongs to an issued burst of
       its ID
     - ``pv_mem_wr``
   * - no grant, valid, client ready or delivery in the quiet period
     - ``pv_mem``, ``pv_mem_rd``

Verification
------------

The unit testbench in ``dv/unit/mem`` runs with ``make test-mem``. It contains
an AXI4 memory model with a sparse byte memory, random read latency per burst,
40% of cycles in which AR, R, AW, W and B are all withheld as if other masters
held the bus, a further 10% random stall on every channel, and SLVERR and DECERR
decided per beat by address range. The model checks the burst attributes, the
4 KB rule and that no W beat comes before its AW. Four reader models and two
writer models check every read beat against the memory model, the order per
client, every error report with its timing and every write response. Written
bytes are compared with the memory model at the end. The margin of a read is
the number of cycles from the delivery of its last beat to the start of its
deadline slot. The map client reads like pv_slot does, in bursts of 1 to 8 beats
from 128-byte aligned rows, due with the source or, as at priming,
``PRIME_SLOTS`` slots ahead.

.. list-table:: Results over seeds 1 to 8 (``make test-mem`` runs seed 1)
   :header-rows: 1

   * - Check
     - Result
   * - grant order of all four clients with credits exhausted, deadlines
       across the slot number wrap and with ties, map against source
     - order as specified
   * - AR rate, idle bus, zero latency
     - 240 reads in 240 cycles
   * - load per slot with two references (14 luma bursts of 16 beats, 14
       chroma and 3 source bursts of 8 beats, one map burst of 1 to 8 beats,
       4 reconstruction bursts of 24 beats in total, one bitstream burst of 1
       to 16 beats), 800-cycle slots, deadline two slots after the request
     - no read late. Worst margin 554 to 727 cycles at 0 to 300 cycles of
       latency, 528 to 556 cycles at 300 cycles
   * - reads in flight
     - at most 16, and 16 with a map read among them for 2,840 to 3,421
       cycles of the load phases
   * - four reads late at one slot start
     - one report, with the smallest ``mb_idx``
   * - late read that later fails, read late at its grant
     - both reports as specified
   * - map read late that later fails with SLVERR, map read with DECERR, map
       read late at its grant
     - four reports, each with client 3
   * - reset with 16 reads in flight at 300 cycles of latency
     - stale responses dropped, last one 649 to 717 cycles after release
   * - luma read, map read and write presented from reset release
     - all three taken in cycle ``QUIET_CYCLES``

The ``FORMAL`` assertions and the harness checks of ``dv/formal/fv_mem.sv``
are proved with four read clients by the ``mem_credit``, ``mem_route_rd``,
``mem_route_wr`` and ``mem_route`` jobs of ``make formal``
(``dv/formal/README.rst``). With four read clients, ``make synth UNIT=pv_mem``
gives 14,527 cells, 2,178 flops and +961 ps of setup slack at the slow corner,
on the path from ``i_slot_num`` through the deadline ranking to
``entry_deadline_r``. The layout in ``syn/README.rst`` is of the unit with
three read clients.
