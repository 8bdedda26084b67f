Slope-HN interface
==================

Slope-HN is the coherent home node and memory-side cache for four CPU
clusters and four IO-coherent AXI4 masters. It keeps a snoop filter, a
system-level cache (SLC) at the point of coherence and a TDMA admission
schedule, and it reaches DRAM through one AXI4 master. Here we specify what
can be seen at its pins and in its registers. The latency bound is derived
in `Latency bound <latency.rst>`_, and `Architecture <architecture.rst>`_
describes how the block works inside.

Everything runs on one clock, ``clk_i`` (about 64 MHz). Cache lines are 64
bytes, physical addresses are 40 bits and every data path is 128 bits, so a
line is four beats. Beat ``b`` of a line carries bytes ``16b`` to ``16b+15``.
A line address (``line``) is address bits 39 to 6.

Builds and parameters
---------------------

There are two top levels built from the same units. ``slh_hn_top`` is the
coherent home node. ``slh_pool_top`` has eight AXI4 slave ports and no
cluster ports, snoop filter or snoop engine, and it pools memory between
non-coherent masters.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Parameter
     - Full size
     - Layout size
     - Notes
   * - ``SlcKib``
     - 128
     - 32
     - SLC capacity in KiB, 8 ways, 64-byte lines, two banks
   * - ``FilterEntries``
     - 4096
     - 1024
     - Snoop filter entries, 8 ways. ``slh_hn_top`` only.

The SLC has ``SlcKib * 1024 / 512`` sets (256 or 64) and the filter has
``FilterEntries / 8`` sets (512 or 128). A line's set in either array is its
line address modulo the number of sets of that array. No other value of
either parameter is supported.

Requesters
----------

Every source of transactions has a fixed requester number. The number is
used in the schedule table, in the region host masks and in the monitors.

.. list-table::
   :header-rows: 1

   * - Requester
     - ``slh_hn_top``
     - ``slh_pool_top``
   * - 0 to 3
     - Cluster ports 0 to 3
     - AXI ports 0 to 3
   * - 4 to 7
     - AXI ports 0 to 3
     - AXI ports 4 to 7
   * - 8
     - Maintenance engine
     - Maintenance engine

Top-level ports of ``slh_hn_top``
---------------------------------

Array ports are indexed by cluster number or AXI port number. The payload
types are packed structs whose layouts follow in `Payload layouts`_. Every
input is sampled on the rising edge of ``clk_i``.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 55

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Active-low asynchronous reset of the block and of every interface
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

Cluster ports
~~~~~~~~~~~~~

Each cluster port has six channels. A channel is a valid bit and a payload.
None of them has a ready. The receiver of a credited channel returns credits
as single-cycle pulses, and a channel without credit is always accepted.

.. list-table::
   :header-rows: 1
   :widths: 28 6 16 50

   * - Port
     - Dir
     - Type, per cluster
     - Description
   * - ``cluster_req_valid_i``
     - in
     - 1 bit
     - Request valid (credited)
   * - ``cluster_req_i``
     - in
     - ``cluster_req_t``
     - Request
   * - ``cluster_req_credit_o``
     - out
     - 1 bit
     - One pulse returns one request credit
   * - ``cluster_rsp_valid_i``
     - in
     - 1 bit
     - Snoop response or CompAck valid (no credit)
   * - ``cluster_rsp_i``
     - in
     - ``cluster_rsp_t``
     - Snoop response or CompAck
   * - ``cluster_dat_valid_i``
     - in
     - 1 bit
     - Data beat valid (write-back data credited per line, snoop data
       without credit)
   * - ``cluster_dat_i``
     - in
     - ``cluster_dat_t``
     - Data beat
   * - ``cluster_dat_credit_o``
     - out
     - 1 bit
     - One pulse returns one write-back line credit
   * - ``home_snp_valid_o``
     - out
     - 1 bit
     - Snoop valid (no credit, the cluster takes every snoop)
   * - ``home_snp_o``
     - out
     - ``home_snp_t``
     - Snoop
   * - ``home_rsp_valid_o``
     - out
     - 1 bit
     - Dataless response valid (credited by the cluster)
   * - ``home_rsp_o``
     - out
     - ``home_rsp_t``
     - Dataless response
   * - ``home_rsp_credit_i``
     - in
     - 1 bit
     - One pulse grants one response credit
   * - ``home_dat_valid_o``
     - out
     - 1 bit
     - Read data beat valid (credited by the cluster per line)
   * - ``home_dat_o``
     - out
     - ``home_dat_t``
     - Read data beat
   * - ``home_dat_credit_i``
     - in
     - 1 bit
     - One pulse grants room for one four-beat line

AXI4 slave ports
~~~~~~~~~~~~~~~~

``slh_hn_top`` has four AXI4 slave ports (``NumHnIoPorts``). Each signal is
an array indexed by port, with the AXI handshake on every channel.

.. list-table::
   :header-rows: 1
   :widths: 28 6 16 50

   * - Port
     - Dir
     - Type, per port
     - Description
   * - ``io_aw_valid_i``, ``io_aw_ready_o``, ``io_aw_i``
     - in, out, in
     - ``axi_ax_t``
     - Write address
   * - ``io_w_valid_i``, ``io_w_ready_o``, ``io_w_i``
     - in, out, in
     - ``axi_w_t``
     - Write data
   * - ``io_b_valid_o``, ``io_b_ready_i``, ``io_b_o``
     - out, in, out
     - ``axi_b_t``
     - Write response
   * - ``io_ar_valid_i``, ``io_ar_ready_o``, ``io_ar_i``
     - in, out, in
     - ``axi_ax_t``
     - Read address
   * - ``io_r_valid_o``, ``io_r_ready_i``, ``io_r_o``
     - out, in, out
     - ``axi_r_t``
     - Read data

DRAM master
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 14 16 30

   * - Port
     - Dir
     - Type
     - Description
   * - ``dram_aw_valid_o``, ``dram_aw_ready_i``, ``dram_aw_o``
     - out, in, out
     - ``dram_ax_t``
     - Write address
   * - ``dram_w_valid_o``, ``dram_w_ready_i``, ``dram_w_o``
     - out, in, out
     - ``axi_w_t``
     - Write data
   * - ``dram_b_valid_i``, ``dram_b_ready_o``, ``dram_b_i``
     - in, out, in
     - ``dram_b_t``
     - Write response
   * - ``dram_ar_valid_o``, ``dram_ar_ready_i``, ``dram_ar_o``
     - out, in, out
     - ``dram_ax_t``
     - Read address
   * - ``dram_r_valid_i``, ``dram_r_ready_o``, ``dram_r_i``
     - in, out, in
     - ``dram_r_t``
     - Read data

APB4 slave
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 50

   * - Port
     - Dir
     - Width
     - Description
   * - ``apb_psel_i``
     - in
     - 1
     - Select
   * - ``apb_penable_i``
     - in
     - 1
     - Access phase
   * - ``apb_pwrite_i``
     - in
     - 1
     - Write
   * - ``apb_paddr_i``
     - in
     - 16
     - Byte address
   * - ``apb_pwdata_i``
     - in
     - 32
     - Write data
   * - ``apb_pstrb_i``
     - in
     - 4
     - Write byte strobes
   * - ``apb_pprot_i``
     - in
     - 3
     - Ignored
   * - ``apb_prdata_o``
     - out
     - 32
     - Read data
   * - ``apb_pready_o``
     - out
     - 1
     - Always 1, no wait states
   * - ``apb_pslverr_o``
     - out
     - 1
     - Error for an unmapped address

Top-level ports of ``slh_pool_top``
-----------------------------------

``slh_pool_top`` has ``clk_i``, ``rst_ni``, ``irq_o``, the DRAM master and
the APB slave as above. It has no cluster ports, and its ``io_*``
arrays have eight entries (``NumPoolIoPorts``), where AXI port ``p`` is
requester ``p``. Its only size parameter is ``SlcKib``. The snoopable
attribute is ignored in the pool build and every access behaves as a
non-snoopable one.

Payload layouts
---------------

Packed structs put their first field in the most significant bits. Line
addresses (``line``) are 34 bits, transaction tags (``txn_id``) 6 bits and
snoop identifiers 5 bits.

.. list-table:: ``cluster_req_t`` (44 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Encoding
   * - 43:40
     - ``opcode``
     - ``req_opcode_e``
   * - 39:34
     - ``txn_id``
     - Cluster's tag, unique among its transactions in flight
   * - 33:0
     - ``line``
     - Line address

.. list-table:: ``cluster_rsp_t`` (12 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Encoding
   * - 11
     - ``kind``
     - 0 snoop response, 1 CompAck
   * - 10:5
     - ``id``
     - Snoop identifier in bits 4:0 (bit 5 is 0), or the ``txn_id`` that
       CompAck acknowledges
   * - 4:2
     - ``state``
     - Cluster state after the snoop (``cache_state_e``), 0 for CompAck
   * - 1
     - ``data``
     - 1 when the response comes with four data beats
   * - 0
     - ``pass_dirty``
     - 1 when the data is dirty and responsibility for it passes to the home

.. list-table:: ``cluster_dat_t`` (137 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Encoding
   * - 136
     - ``kind``
     - 0 write-back data, 1 snoop data
   * - 135:130
     - ``id``
     - ``txn_id`` of the write-back, or the snoop identifier in bits 4:0
   * - 129:128
     - ``beat``
     - Beat number, 0 to 3
   * - 127:0
     - ``data``
     - Beat data

.. list-table:: ``home_snp_t`` (41 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Encoding
   * - 40:39
     - ``opcode``
     - ``snp_opcode_e``
   * - 38:34
     - ``id``
     - Snoop identifier, echoed by the cluster
   * - 33:0
     - ``line``
     - Line address

.. list-table:: ``home_rsp_t`` (11 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Encoding
   * - 10:5
     - ``txn_id``
     - Tag of the request being answered
   * - 4:2
     - ``state``
     - Granted state (``cache_state_e``)
   * - 1:0
     - ``err``
     - ``resp_err_e``

.. list-table:: ``home_dat_t`` (141 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Encoding
   * - 140:135
     - ``txn_id``
     - Tag of the request being answered
   * - 134:132
     - ``state``
     - Granted state, the same on all four beats
   * - 131:130
     - ``err``
     - ``resp_err_e``, always ``ErrOkay`` (errors use ``home_rsp``)
   * - 129:128
     - ``beat``
     - Beat number, 0 to 3
   * - 127:0
     - ``data``
     - Beat data

.. list-table:: ``axi_ax_t`` (72 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Use
   * - 71:66
     - ``id``
     - AxID
   * - 65:26
     - ``addr``
     - AxADDR
   * - 25:18
     - ``len``
     - AxLEN
   * - 17:15
     - ``size``
     - AxSIZE
   * - 14:13
     - ``burst``
     - 0 FIXED, 1 INCR, 2 WRAP
   * - 12
     - ``lock``
     - Ignored, exclusive accesses are plain accesses answered with OKAY
   * - 11:8
     - ``cache``
     - AxCACHE, bit 1 (modifiable) is part of the snoopable attribute
   * - 7:5
     - ``prot``
     - Ignored
   * - 4:1
     - ``qos``
     - Ignored
   * - 0
     - ``user``
     - AxUSER, bit 0 is the snoop bit

.. list-table:: ``axi_w_t`` (145 bits), also used by the DRAM master
   :header-rows: 1

   * - Bits
     - Field
     - Use
   * - 144:17
     - ``data``
     - WDATA
   * - 16:1
     - ``strb``
     - WSTRB
   * - 0
     - ``last``
     - WLAST

.. list-table:: ``axi_b_t`` (8 bits) and ``axi_r_t`` (137 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Use
   * - B 7:2, R 136:131
     - ``id``
     - BID, RID
   * - R 130:3
     - ``data``
     - RDATA
   * - B 1:0, R 2:1
     - ``resp``
     - 0 OKAY, 2 SLVERR, 3 DECERR
   * - R 0
     - ``last``
     - RLAST

.. list-table:: ``dram_ax_t`` (64 bits), ``dram_b_t`` (6 bits) and ``dram_r_t`` (135 bits)
   :header-rows: 1

   * - Bits
     - Field
     - Use
   * - AX 63:60, B 5:2, R 134:131
     - ``id``
     - AxID, BID, RID (4 bits)
   * - AX 59:20
     - ``addr``
     - Line-aligned address
   * - AX 19:12
     - ``len``
     - Always 3 (four beats)
   * - AX 11:9
     - ``size``
     - Always 4 (16 bytes)
   * - AX 8:7
     - ``burst``
     - Always 1 (INCR)
   * - AX 6:3, AX 2:0
     - ``cache``, ``prot``
     - Always 0b0011 and 0b000
   * - R 130:3
     - ``data``
     - RDATA
   * - B 1:0, R 2:1
     - ``resp``
     - OKAY, or SLVERR or DECERR for an error
   * - R 0
     - ``last``
     - RLAST

Encodings
---------

.. list-table:: ``cache_state_e``
   :header-rows: 1

   * - Value
     - State
     - Meaning
   * - 0
     - ``StateI``
     - Invalid
   * - 1
     - ``StateSC``
     - Shared clean
   * - 2
     - ``StateUC``
     - Unique clean
   * - 3
     - ``StateSD``
     - Shared dirty (owner of the dirty data)
   * - 4
     - ``StateUD``
     - Unique dirty
   * - 5
     - ``StateUCE``
     - Unique clean empty, ownership without data for a full-line write

.. list-table:: ``req_opcode_e``
   :header-rows: 1

   * - Value
     - Request
     - Value
     - Request
   * - 0
     - ``ReqReadShared``
     - 6
     - ``ReqEvict``
   * - 1
     - ``ReqReadUnique``
     - 7
     - ``ReqCleanShared``
   * - 2
     - ``ReqCleanUnique``
     - 8
     - ``ReqCleanInvalid``
   * - 3
     - ``ReqMakeUnique``
     - 9
     - ``ReqMakeInvalid``
   * - 4
     - ``ReqWriteBackFull``
     - 10
     - ``ReqCleanOuter`` (clean to outer cache)
   * - 5
     - ``ReqWriteCleanFull``
     - 11
     - ``ReqCleanPhysical`` (clean to physical storage)

Opcodes 12 to 15 are illegal. Snoop opcodes (``snp_opcode_e``) are 0
``SnpShared``, 1 ``SnpUnique`` and 2 ``SnpCleanInvalid``.

.. list-table:: ``resp_err_e``
   :header-rows: 1

   * - Value
     - Name
     - Cause
     - AXI response
   * - 0
     - ``ErrOkay``
     - No error
     - OKAY
   * - 1
     - ``ErrData``
     - DRAM read error, or a DRAM write error of a clean to physical
       storage
     - SLVERR
   * - 2
     - ``ErrNonData``
     - Requester not in the region's host mask, snoop timeout, illegal
       opcode, or (AXI only) a burst that crosses a line
     - SLVERR
   * - 3
     - ``ErrDecode``
     - Address in no enabled region, whatever the opcode
     - DECERR

Reset and initialization
------------------------

``rst_ni`` resets the whole block, and the block has one clock domain, so
there is no partial reset. It is also the reset of every interface. The
clusters, the AXI masters and the DRAM controller must be reset with it,
because a burst or a credit that survives on one side only would be taken as
part of the next one. Assertion may be asynchronous. Release must be
synchronous to ``clk_i``, as AXI requires of its interface reset, because a
peer may act in the first cycle after it. Cycles after a reset are counted
from cycle 0, the first cycle with ``rst_ni`` high.

The register block and the credit logic of the cluster ports leave reset in
cycle 0, so an APB transfer whose setup phase is in cycle 0 completes
normally and a credit pulse from a cluster in that cycle counts. The rest of
the block leaves reset in cycle 2 through a two-stage synchronizer. Nothing
is lost by the delay, because no port offers a credit or a ready before the
initialization walk below is done.

A reset discards every transaction in flight, the SLC contents (dirty lines
included), the snoop filter, all credits and the schedule, region and
control registers. DRAM keeps the writes it had completed. After a reset in
mid-traffic the testbench must treat every line that had a write in flight,
or was dirty in a cluster or in the SLC, as unknown.

From cycle 2 the block walks the filter and SLC tag arrays to clear them,
one set per cycle, with both arrays walked in parallel.

.. list-table::
   :header-rows: 1

   * - Build
     - Filter sets
     - SLC sets
     - Walk (cycles)
   * - hn, full size
     - 512
     - 256
     - 512
   * - hn, layout size
     - 128
     - 64
     - 128
   * - pool, 128 KiB
     - none
     - 256
     - 256
   * - pool, 32 KiB
     - none
     - 64
     - 64

``STATUS.init_done`` is set no later than cycle ``W + 8``, where ``W`` is
the walk in the table (cycle 520 in the full-size hn build). Until it is
set, no ``cluster_req_credit_o`` or ``cluster_dat_credit_o`` pulse is given,
every ``io_*_ready_o`` is low, and no valid output is asserted. The first
credit pulses and readies come in the cycle ``init_done`` is set or later.
After initialization each cluster port returns four request credits and two
write-back line credits.

The slot counter starts slot 0 in cycle 2 and runs during the walk.
Software can read the current slot and the frame parity in ``STATUS``.

Cluster protocol
----------------

Credits
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 18 18 38

   * - Channel
     - Credit from
     - Initial credits
     - Notes
   * - Request (cluster to home)
     - Home
     - 0, then 4 pulses after init
     - One credit per request. The credit comes back when the request
       leaves the admission queue.
   * - Write-back data (cluster to home)
     - Home
     - 0, then 2 pulses after init
     - One credit per line. The credit comes back when the line buffer is
       freed.
   * - Snoop data (cluster to home)
     - None
     - none
     - Always accepted
   * - Response (cluster to home)
     - None
     - none
     - Snoop responses and CompAck, always accepted
   * - Snoop (home to cluster)
     - None
     - none
     - The cluster must take a snoop in any cycle
   * - Response (home to cluster)
     - Cluster
     - 0, the cluster grants up to 15
     - One credit per dataless response
   * - Data (home to cluster)
     - Cluster
     - 0, the cluster grants up to 15
     - One credit per four-beat line

Every credit pulse is worth one, and the cluster may grant credits at any
time after reset. The home holds a request until it has the response room
the request may need, so a cluster that grants no home credits only delays
its own requests. The home reserves one response credit and one data credit
for ReadShared, ReadUnique, CleanUnique and MakeUnique, and one response
credit for every other request. The unused part is released when the
transaction completes.

Requests and write-back data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request takes one request credit. WriteBackFull and WriteCleanFull also take
one write-back line credit, and their four data beats (``kind`` 0, ``id`` =
``txn_id``) follow the request, or start in the same cycle. The beats of a
transfer are sent in order 0 to 3. Idle cycles between them are allowed, but
no other transfer on the data channel, snoop data included, is placed between
the first and the last beat of a transfer.

A cluster keeps at most one transaction per line in flight. A transaction is
in flight from its request until its response, and for requests that take
CompAck until the CompAck is sent. After a WriteBackFull or WriteCleanFull
the cluster issues no new request to that line until the write-back's
response has arrived.

Responses and CompAck
~~~~~~~~~~~~~~~~~~~~~

A successful ReadShared or ReadUnique, and a CleanUnique that is turned into
a ReadUnique (see below), is answered with four ``home_dat`` beats carrying
the granted state. Every other request, and every read that ends with an
error, is answered with one ``home_rsp``. An error response carries state I
and no data, and it grants nothing. The cluster then keeps the state it
held before the request, so a CleanUnique requester that held SD still
holds SD and may try again. On success the cluster takes the state in the
response as its new state. A response that grants nothing (WriteBackFull,
Evict, a superseded write-back and the clean operations) carries state I,
and the cluster keeps the state given in `Request classes`_. The home sends
the four beats of a line in order and does not interleave two lines on one
port, but it may leave idle cycles between beats.

A WriteCleanFull response can only lower the cluster's state. The cluster
keeps the lower of the state it holds when the response arrives and the
granted state, in the order I, SC, UC. This is needed because the response
and the snoops travel on different channels. The next transaction on the
line can send its snoop in the cycles right after the response has left, and
a cluster whose response path is slower than its snoop path takes that snoop
first. For example, cluster 2 holds L as UD and sends WriteCleanFull, which
leaves it in UC. The home writes the line into the SLC and answers UC. Cluster
0's ReadUnique of L, which waited behind the write-clean, then sends SnpUnique
to cluster 2. Cluster 2 takes the snoop before the response and, with its
write-clean still in flight, answers "I, no data". Cluster 0 gets the written
line from the SLC as UC. When the response arrives, cluster 2 stays in I,
because taking UC would make a second unique copy that the filter does not
record. With SnpShared in place of SnpUnique, cluster 2 stays in SC.

The cluster sends CompAck (``kind`` 1, ``id`` = ``txn_id``) for every
response to ReadShared, ReadUnique, CleanUnique and MakeUnique, error or
not, at most 2 cycles (``COMPACK_TIMEOUT``) after the last response beat.
If the last beat is on the pins in cycle ``b``, CompAck must be on the pins
by ``b + 2``. That is what a cluster with registered inputs and outputs
needs: it takes the beat into its input register at the end of ``b`` and
drives CompAck from its output register in ``b + 2``. CompAck says only
that the response has arrived. A cluster that installs the line more slowly
must still take every snoop in order behind its own grant, which it has to
do anyway because snoops can come in any cycle. CompAck shares the
response channel with snoop responses, so a cluster must leave it a slot,
for example by sending CompAck ahead of any snoop response that still has
time in its own contract. The home sends that cluster
no snoop for the line before the CompAck arrives. A CompAck that is late is
logged, raises ``IRQ_STATUS[1]``, and the line is released as if it had
come, in the same cycle an in-time CompAck on the contract's last cycle
would have released it. A late CompAck is then dropped. Software may raise
``COMPACK_TIMEOUT`` for a slower cluster, and the latency bounds then grow
by the same number of cycles per line hold.

Snoops and snoop responses
~~~~~~~~~~~~~~~~~~~~~~~~~~

A snoop carries a 5-bit identifier, which is the tracker entry in bits 4:1
and 1 in bit 0 for a back-invalidation. The snoops of one round are on their
``home_snp`` channels in the same cycle. A cluster can see up to 32 snoops
outstanding and must accept a snoop in every cycle. It answers each snoop
with one response (``kind`` 0, ``id`` = snoop identifier) and, when ``data``
is 1, four snoop data beats (``kind`` 1, same identifier). The data beats may
come before, with or after the response.

.. list-table:: Snoop responses by cluster state
   :header-rows: 1

   * - State before
     - SnpShared
     - SnpUnique
     - SnpCleanInvalid
   * - UD
     - SD, data
     - I, data, dirty
     - I, data, dirty
   * - SD
     - SD, data
     - I, data, dirty
     - I, data, dirty
   * - UC
     - SC, data
     - I, data
     - I, no data
   * - SC
     - SC, no data
     - I, no data
     - I, no data
   * - UCE
     - I, no data
     - I, no data
     - I, no data
   * - I
     - I, no data
     - I, no data
     - I, no data

"Dirty" means ``pass_dirty`` = 1. Data sent without it is clean, and the
owner keeps responsibility for dirty data after SnpShared.

While a WriteBackFull or WriteCleanFull of a line is in flight, the cluster
answers every snoop of that line without data, whatever its state, and
moves to the state in the table. Its port supplies the data instead (see
`Write-back crossing`_). For the same reason the cluster does not store to
a line while its WriteCleanFull is in flight, because the port would hand
out the older buffered data.

The snoop contract is 24 cycles (``SNOOP_TIMEOUT``). If the snoop is on
``home_snp_valid_o`` in cycle ``t``, the response and its last data beat must
be on the cluster's channels no later than cycle ``t + 24``, measured at the
pins. When a snoop crosses a write-back, the write-back's last data beat
must also arrive by then.

The home's timer is defined at the pins and counts the port's fixed stages
(one input register, and three cycles for the beats that the port replays
after a converted crossing answer). The round is checked in cycle
``t + SNOOP_TIMEOUT + 5``, and a cluster counts as in time when the table
below holds. Otherwise the round times out (see `Snoop timeout`_).

.. list-table::
   :header-rows: 1

   * - Answer
     - In time when
   * - Response, with or without its own data
     - The response and its last data beat are on the pins by
       ``t + SNOOP_TIMEOUT + 3``.
   * - Response without data that crosses a write-back
     - The response is on the pins by ``t + SNOOP_TIMEOUT`` and beat ``k``
       of the write-back by ``t + SNOOP_TIMEOUT + k - 1``.

For example, with the reset contract a plain answer on the pins in cycle
``t + 27`` is still accepted, and one in ``t + 28`` times out. A crossing
answered in ``t + 24`` is in time, and one answered in ``t + 25`` times out.
This holds whatever else the cluster is doing. The port replays each
write-back buffer on a path of its own toward the engine, beside the path of
the cluster's own snoop data, so a crossing answered in ``t + 24`` is still
in time when the cluster's own snoop data is on the data channel in that
cycle, or when the port is replaying another crossing of the same cluster. For the same reason a replay never holds back the cluster's own snoop
data.

Write-back crossing
~~~~~~~~~~~~~~~~~~~

The cluster port checks every snoop response without data against the
write-backs (WriteBackFull and WriteCleanFull) of that cluster that it still
holds, counting one whose data beats are still arriving. A write-back stays
checkable until the tracker reads its line, or until an invalidating
crossing that is in time has taken it. The cluster must send the
write-back request no later than the snoop response that answers a snoop of
the line without data.

.. list-table::
   :header-rows: 1

   * - Snoop answered without data
     - Port holds a write-back of the line
     - Outcome
   * - SnpUnique or SnpCleanInvalid
     - yes, still waiting for admission
     - The port sends the response on at once with data and ``pass_dirty``
       = 1 and replays the buffered beats behind it, each beat from the
       cycle after it is buffered. The write-back is superseded. It later completes
       with a normal response, writes nothing and changes no filter state.
   * - SnpUnique or SnpCleanInvalid
     - yes, admitted
     - The port sends the line as dirty data in the same way. The
       write-back is not superseded. It keeps its place on the line's
       chain and completes with a normal response, but its own data is
       stale from then on and is never written over the line.
   * - SnpShared
     - yes
     - The port sends a copy of the line as clean data. The write-back stays
       live and later writes the SLC.
   * - any
     - no
     - The response passes unchanged.

For example, cluster 0 holds L as UD with value v1 and sends WriteBackFull.
Before it is admitted, cluster 1's ReadUnique of L sends SnpUnique to cluster
0, which answers "I, no data". Cluster 0's port turns this into "I, data,
dirty" with v1, so cluster 1 receives v1 as UD. The write-back then
completes without writing v1 over anything cluster 1 has done since.

The port decides in the cycle after the answer reaches the pins. A
write-back that has left the admission queue by then counts as admitted,
which a cluster sees as the request credit for it arriving no later than
two cycles after the answer. An admitted write-back is never superseded,
because with lookups run ahead its lookup may already have allocated an
SLC way for the line. It must not write its own data either. Transactions
admitted between the snooping one and the write-back come before it on the
chain, and one of them can write a newer value. For example, cluster 1
gets v1 as UD and stores v2, cluster 3's CleanInvalid (admitted before the
write-back) writes v2 into the SLC, and the write-back of v1 comes next. A
write of v1 there would lose v2. The home therefore writes nothing from
such a buffer. In the built design the lookup of a chain entry runs only
when the line is handed to it, after the crossing, so the write-back
allocates nothing either. A design that runs lookups ahead must fill such a
way with the newest line that the chain passes on.

A write-back is superseded only by an answer that is in time. If the
crossing cluster is late, the write-back stays live, whether its late
answer arrived before or after the timeout. The replayed data is dropped
with the late answer, and the write-back later writes the line into the SLC
and clears the cluster from the filter as usual. In the example above, if
cluster 0 answers in ``t + 25``, cluster 1 gets ``ErrNonData`` and v1
reaches the SLC through the write-back, so the next reader of L gets v1.

Request classes
~~~~~~~~~~~~~~~

The filter holds, per line, a presence bit per cluster and an optional owner
(the one cluster that may hold it UD, SD, UC or UCE). Only the owner answers
a snoop with data. "Others" means every present cluster except the
requester. The filter column gives the state written at lookup. The granted
state is decided at lookup from the filter, so it does not depend on the
snoop answers except where the table says so.

.. list-table::
   :header-rows: 1
   :widths: 15 17 18 20 30

   * - Request
     - Snoops sent
     - Data source
     - Requester gets
     - Filter after
   * - ReadShared
     - SnpShared to the owner
     - Owner, else SLC, else DRAM. An SLC miss fills a way, dirty or
       clean as given below the table.
     - UC if no other cluster is present, else SC
     - Requester added. Owner kept, or the requester when it gets UC.
   * - ReadUnique
     - SnpUnique to others
     - Owner, else SLC, else DRAM. An SLC miss fills a way, dirty or
       clean as given below the table.
     - UD if dirty data was passed, else UC
     - Requester only, as owner
   * - CleanUnique, requester present
     - SnpCleanInvalid to others
     - None. Dirty snoop data is written into the SLC.
     - UD if the filter records it as owner, else UC. Dataless.
     - Requester only, as owner
   * - CleanUnique, requester not present
     - As ReadUnique
     - As ReadUnique
     - As ReadUnique, with four data beats
     - As ReadUnique
   * - MakeUnique
     - SnpCleanInvalid to others
     - None. Dirty snoop data is written into the SLC.
     - UCE, dataless
     - Requester only, as owner
   * - WriteBackFull
     - None
     - Port buffer into the SLC
     - I
     - Requester removed. Owner cleared only if it is the requester.
   * - WriteCleanFull, requester present
     - None
     - Port buffer into the SLC
     - UC if no other cluster is present, else SC
     - Unchanged
   * - WriteCleanFull, requester not present
     - None
     - Port buffer into the SLC
     - I
     - Unchanged
   * - Evict
     - None
     - None
     - I
     - Requester removed. Owner cleared only if it is the requester.
   * - Superseded write-back
     - None
     - None
     - Unchanged
     - Unchanged
   * - CleanShared, clean to outer cache
     - SnpCleanInvalid to the owner if it is not the requester
     - Dirty snoop data into the SLC
     - Unchanged
     - Owner cleared, and removed unless it is the requester
   * - Clean to physical storage
     - SnpCleanInvalid to the owner if it is not the requester
     - Dirty snoop data into the SLC, then the SLC line to DRAM
     - Unchanged
     - Owner cleared, and removed unless it is the requester
   * - CleanInvalid
     - SnpCleanInvalid to others
     - Dirty snoop data into the SLC
     - Unchanged (I)
     - Entry invalidated
   * - MakeInvalid
     - SnpCleanInvalid to others
     - Dirty snoop data dropped
     - Unchanged (I)
     - Entry invalidated
   * - Illegal opcode
     - None
     - None
     - ``ErrNonData``
     - Unchanged

A read that misses the SLC fills a way with the line it returns, when it
can allocate one (see `Regions`_). The way is dirty when the read's round
snooped the line's owner, or when the read took the line passed on by the
transaction ahead of it on the chain (see `Where requests meet`_), because
DRAM may lack either line. Otherwise the line is the newest one queued
toward DRAM, or DRAM's own copy, and the way is clean. A dirty way is
written to DRAM when it is evicted or cleaned, even when its line equals
DRAM's copy.

A cluster issues each request only from the states below.

* ReadShared, CleanInvalid and MakeInvalid from I
* ReadUnique, MakeUnique, CleanShared, clean to outer cache and clean to
  physical storage from I or SC
* CleanUnique from SC or SD
* WriteBackFull and WriteCleanFull from UD or SD
* Evict from UC, SC or UCE

A requester is "present" when its filter presence bit is set.
A CleanUnique whose requester lost its copy (to another cluster's
invalidation or to a back-invalidation) is therefore answered with data.
The filter keeps a cluster as owner after it answers SnpShared, so a
cluster that went from UC to SC that way and then sends CleanUnique is
granted UD. It must then treat the line as dirty, which costs one extra
write-back and nothing else.

A unique grant (UC, UD or UCE) is sent only after every snoop of the
transaction has been answered. A grant of SC can be sent as soon as its data
source is known. CleanShared and clean to outer cache complete when the SLC
write is done. Clean to physical storage also writes the dirty line to
DRAM and marks the SLC way clean, and its response waits for the DRAM write
response. When the line is dirty in a cluster and in the SLC, the cluster
data goes into the SLC and exactly one DRAM write of it follows. When
nothing is dirty, an older write of the line can still be waiting in the
memory write queue (an SLC victim, for example), so the response waits for
a persist token instead, as `Clean to physical storage`_ describes.

Private regions
~~~~~~~~~~~~~~~

In a private region (``REGION_CTRL.shareable`` = 0) the filter is neither
read nor written and no snoop is sent. ReadShared and ReadUnique get UC with
data from the SLC or DRAM, CleanUnique gets UD (the home cannot tell SD from
SC there), MakeUnique gets UCE, WriteCleanFull gets UC, and write-backs
write the SLC. Software must not let two clusters share lines in
a private region, because nothing keeps their copies coherent.

Snoop timeout
~~~~~~~~~~~~~

When a cluster misses the snoop contract, the home logs the cluster, line
and snoop identifier, sets ``IRQ_STATUS[0]`` and finishes the round without
that cluster.

* The requester gets an error (``ErrNonData``, no data, no unique grant).
  An AXI requester gets SLVERR, and an AXI write that times out writes
  nothing.
* Dirty data that did arrive in time is written into the SLC way that the
  transaction's lookup took, and that way is marked dirty. Without such a
  way, and for a clean to physical storage, it goes to DRAM through the
  write queue and any SLC copy of the line is dropped. A later transaction
  on the line sees it either way.
* The filter is rewritten. Presence keeps every cluster the round did not
  snoop (the requester included, with the presence it had before the
  request), the late clusters and the clusters that kept a copy. The old
  owner stays owner if it was not snooped, was late or kept a copy, and
  otherwise the line has no owner. The late cluster's own requests of the
  line in flight are therefore answered as if it had kept its copy, so its
  CleanUnique, for example, is granted without data. A cluster that answers
  late must treat the line as lost.
* The pair (cluster, snoop identifier) is quarantined until the late
  response and its data beats, if any, have arrived. They end the
  quarantine and are dropped. A later round that would use a quarantined
  pair toward that cluster finishes at once as timed out, and the cluster
  does not see that snoop. This still holds for a round whose snoop would
  be on the pins up to three cycles after the late response and its last
  data beat. Such a round counts the cluster as late, so it is logged and
  sets ``IRQ_STATUS[0]`` like any other timeout, and its requester gets the
  error above.
* A write-back of the late cluster that the round's snoop crossed is not
  superseded. It completes normally and writes its line, so a dirty line
  is never lost with a dropped answer (see `Write-back crossing`_).

A back-invalidation that times out is logged as a lost line. Its filter
entry is freed all the same, and a copy that the late cluster keeps is no
longer tracked or snooped. It passes its line to the request behind it only
when that is dirty data that came in time, and otherwise that request reads
the SLC or DRAM, also when it had taken a line from an earlier transaction.
A clean to physical storage that times out writes only dirty data that came
in time, and a dirty SLC line that it found stays dirty in the SLC.

A round that times out ends no later than a round answered in time on the
contract's last cycle, so the late cluster never makes a round longer. What
a late answer does cost is work after the round, in the transaction that
saw it, which is usually another requester's. That work (one write of the
in-time line, one lookup that rewrites the filter and drops or marks the
SLC way, and at most one back-invalidation) stays within what `Latency
bound <latency.rst>`_ counts for every transaction, and the transaction
puts at most two lines into the write queue. So the other requesters keep
their bounds while one cluster breaks the snoop contract, except for a
rewrite that must repeat its lookup (see the Broken contracts part of the
latency bound). A missing CompAck costs nothing beyond the CompAck contract
(see `Responses and CompAck`_).

Back-invalidation
~~~~~~~~~~~~~~~~~

When a cluster read must allocate a filter entry in a full set, the filter
evicts a line that has no transaction waiting on it and sends
SnpCleanInvalid to every cluster present for it. A transaction waits on its
line while it is queued behind another one on that line and has not been
looked up. The back-invalidation runs after the transactions on the line
that have been looked up. If the round of one of them times out, its filter
rewrite can come after the back-invalidation and leave the late cluster
present. Dirty data from the
back-invalidation is written into the SLC if the line is there, else to
DRAM. The requester's own response does not wait for the back-invalidation.
A back-invalidation uses snoop identifier bit 0 = 1 and the same contract
as any snoop.

If the victim line is in the SLC when the filter evicts it, its SLC way is
pinned from that lookup until the back-invalidation ends. No fill takes the
way in that time, the requester's own fill included. A fill therefore never
drops the victim line before its dirty data comes back, and that data costs
no DRAM write.

AXI4 IO ports
-------------

Each AXI port takes every burst that AXI4 allows: INCR of 1 to 256 beats,
WRAP of 2, 4, 8 or 16 beats and FIXED of 1 to 16 beats, with any AxSIZE from
1 to 16 bytes and any start address. Beat addresses and the byte lanes of
narrow and unaligned beats follow AXI4. The port cuts a burst into pieces.
A piece is a run of consecutive beats whose addresses lie in one 64-byte
line, as long as the burst allows, and each piece is one transaction in the
tracker.

.. list-table:: Examples of pieces
   :header-rows: 1
   :widths: 40 60

   * - Burst
     - Pieces, in beat order
   * - INCR, 4 beats of 16 bytes at 0x1000
     - One piece, line 0x1000
   * - INCR, 4 beats of 16 bytes at 0x1030
     - Line 0x1000 (beat 0), line 0x1040 (beats 1 to 3)
   * - INCR, 256 beats of 16 bytes at 0x3000
     - 64 pieces, lines 0x3000 to 0x3FC0, four beats each
   * - INCR, 256 beats of 1 byte at 0x5020
     - Lines 0x5000 (32 beats), 0x5040, 0x5080, 0x50C0 (64 beats each) and
       0x5100 (32 beats)
   * - WRAP, 4 beats of 8 bytes at 0x2018
     - One piece, line 0x2000. The burst wraps inside the line.
   * - WRAP, 8 beats of 16 bytes at 0x2050
     - Line 0x2040 (beats 0 to 2), line 0x2000 (beats 3 to 6), line 0x2040
       again (beat 7)
   * - FIXED, any length
     - One piece

Outstanding bursts
~~~~~~~~~~~~~~~~~~

A port holds up to 16 bursts, reads and writes together. A burst is
outstanding from its AW or AR handshake to its B handshake or the handshake
of its last R beat, whatever the number of its pieces. While 16 are
outstanding the port holds ``io_aw_ready_o`` and ``io_ar_ready_o`` low. The
place of a burst that ends can be taken from the cycle after its B or last
R handshake, never in the same cycle.

Write data
~~~~~~~~~~

W beats belong to the accepted AWs in AW order. The port raises
``io_w_ready_o`` for a burst only after its AW handshake, so W beats that
arrive before their AW wait on the channel. The port counts the beats of a
burst from AxLEN, and WLAST must agree with it. A master may spread the
beats of a burst over any number of cycles.

The beats of a piece are merged into one 64-byte line with their strobes,
in beat order, so a later beat overrides an earlier one on the same byte.
Strobes on byte lanes outside the bytes that AXI4 assigns to a beat are
ignored. A piece is complete, and is offered for admission, when its last
beat is in. The port has four write line buffers, and a beat that starts a
new piece needs a free one, so ``io_w_ready_o`` can be low while four
complete pieces wait for admission or for the tracker to read them.

A write piece is full-line when its merged strobes cover all 64 bytes of
its line, and partial otherwise. A partial piece merges its strobed bytes
into the current line. A piece with no strobe set is a partial write that
changes no byte. For example, a FIXED write of four 16-byte beats to 0x4000
with strobes 0x000F, 0x00F0, 0x0F00 and 0x00FF writes bytes 0 to 11, and
bytes 0 to 7 take the data of the fourth beat.

Read data
~~~~~~~~~

Every R beat carries the whole 16-byte chunk of its line that holds the
beat's address, taken from the line as its piece read it. The lanes that
the beat does not address carry the other bytes of that chunk. The port
sends the beats of one piece back to back, apart from R backpressure, and
interleaves beats of different bursts only between pieces. When several
bursts have a piece ready for R, they take turns round-robin, one piece
each.

The port has four read line buffers, and a read piece is offered for
admission only with one of them reserved. A buffer is free again after the
last R beat of its piece. In the hn build a port can hold four tracker
entries (its own and the pool of three), so every entry can carry a read.
In the pool build a port can hold eight (its own and the pool of seven),
but at most four of its read pieces are in the tracker at once, and the
other entries can only carry its writes. The port itself keeps no entry
back. How many it holds at once depends on how long each entry stays busy,
because it gets at most one piece admitted per slot of 8 cycles. With
every piece done in about 55 cycles it holds seven, and it reaches eight
only when its pieces also wait in a same-line chain behind another
port. We keep four because the bounds
count only the port's own entry and a long burst cannot hold the buffers
against other bursts (see below). Four more buffers in each of the eight
pool ports would add 2 KiB of registers for throughput that only
reclaimed slots could use.

Admission and order
~~~~~~~~~~~~~~~~~~~

The port offers one piece at a time to admission, in the order in which
the pieces became ready. A piece is ready in these cycles:

* the first piece of a read burst two cycles after its AR handshake, or,
  when an older read of the same ID still has pieces to offer, in the
  cycle after that read offered its last piece
* every later piece of a read burst in the cycle after the piece before it
  was offered
* a write piece in the cycle after its last W beat was accepted, or in the
  cycle after the piece before it in its burst was offered, whichever is
  later

Offered means taken into the port's offer register, which is when the
piece starts to wait for admission. Write pieces are always offered in W
order, which is AW order. When a read piece and a write piece become ready
in the same cycle, the read goes first. The order of read pieces that
become ready in the same cycle is free.

The oldest ready piece keeps its turn until it can be offered. It waits
while the port already has a piece of the same line in the tracker (from
that piece's offer to its response), while no read buffer is free for a
read, and while the offer register is full. Nothing behind it is offered
in the meantime, so the order never depends on the lines.

A burst thus goes to the back after each of its pieces, so between two
pieces of one burst every other burst of the port offers at most one
piece. A long burst therefore streams through admission while the other
bursts keep moving, whatever their IDs. For example, with a 64-piece INCR
read of ID 1 outstanding and a one-line read of ID 2 arriving, the
one-line read is offered after at most one more piece of the long read.
Bursts of one ID never interleave in the offer, because a younger read
waits for the older one and writes go in W order. Two bursts of one piece
each are offered in the order of the cycles above, and the pieces of other
bursts can come between them but never change that order.

A transaction is snoopable when ``AxUSER[0]`` and ``AxCACHE[1]`` are both
set and its region is shareable. In the pool build nothing is snoopable.
Each piece takes the attribute of its burst and the region of its own line.

.. list-table::
   :header-rows: 1
   :widths: 22 26 22 30

   * - Piece
     - Snoops sent
     - Data
     - Filter after
   * - Snoopable read
     - SnpShared to the owner
     - Owner, else SLC, else DRAM. An SLC miss fills a way as in
       `Request classes`_.
     - Unchanged
   * - Snoopable full-line write
     - SnpCleanInvalid to all present clusters
     - New line into the SLC, dirty snoop data dropped, no read of the line
     - Entry invalidated
   * - Snoopable partial write
     - SnpCleanInvalid to all present clusters
     - Strobed bytes merged into the current line (from the owner, else SLC,
       else DRAM), written into the SLC
     - Entry invalidated
   * - Non-snoopable read or write
     - None
     - The line passed on by the transaction ahead, else SLC, else DRAM.
       A read that misses the SLC fills a way as in `Request classes`_.
     - Not read or written

Non-snoopable accesses do not see dirty data in cluster caches and do not
invalidate cluster copies, so software must clean or invalidate those lines
itself.

Responses keep AXI order within an ID. The R beats of the bursts of one ID
come in AR order and their B responses in AW order. Different IDs may
complete in any order, and reads and writes are not ordered against each
other. Two reads of different IDs that are outstanding at the same time
are not ordered even on one line. The older one can see an older version
of the line and still complete after the younger one. A read is ordered
after an earlier read of the port only when both have the same ID or its
AR handshake comes after the last R beat of the earlier one. A write piece is answered once its line is in the SLC or in the
memory write queue, so a later DRAM write error is reported through
``IRQ_STATUS[2]`` and the log, not on B. AxLOCK, AxPROT and AxQOS are
ignored, so an exclusive access is done as a normal one and answered OKAY.

Responses and errors
~~~~~~~~~~~~~~~~~~~~

Every piece gets its own response from the tracker, and a burst completes
every beat whatever its pieces get. Each R beat carries the response of its
own piece. Every error beat carries zero data, whatever the cause. A write
burst gets one B after the responses of all its pieces. Its response is
DECERR if any piece got DECERR, else SLVERR if any piece got SLVERR, else
OKAY. A piece with an error changes nothing, and the other pieces of the
burst still take effect. For example, a 20-line INCR read whose seventh
line gets a DRAM read error returns SLVERR on the beats of that line only.

Regions have 4 KiB granules and a legal burst stays in one 4 KiB page, so
every piece of a burst meets the same region unless software changes the
region table while the burst is in flight. Each piece takes the region as
it is at its own admission. A write burst whose region is disabled part way
therefore changes the lines of the pieces admitted before, and it is
answered DECERR even if an earlier piece got SLVERR from DRAM.

.. list-table:: Error responses
   :header-rows: 1

   * - Cause
     - Response
   * - Piece in no enabled region
     - DECERR on that piece
   * - Requester not in the host mask of the piece's region
     - SLVERR on that piece
   * - DRAM read error for the piece
     - SLVERR on that piece
   * - Snoop timeout in the piece's round
     - SLVERR on that piece
   * - Burst that breaks the AXI4 rules
     - SLVERR on the whole burst

A burst breaks the AXI4 rules when any of these holds:

* AxSIZE is larger than 16 bytes (5, 6 or 7).
* AxBURST is 3.
* A WRAP has a length other than 2, 4, 8 or 16 beats, or a start address
  that is not aligned to AxSIZE.
* A FIXED has more than 16 beats.
* An INCR crosses a 4 KiB boundary, which means that its start address with
  the low AxSIZE bits cleared, plus ``(AxLEN + 1) << AxSIZE``, lies past the
  next 4 KiB boundary.

Such a burst is not split and nothing of it is admitted. A read returns
``AxLEN + 1`` beats, each SLVERR with zero data. A write takes all its W
beats, drops them and gets one SLVERR B. The burst still counts as
outstanding and keeps AXI order within its ID.

For example, take a 256-beat INCR write of ID 5 and, behind it on ID 5, an
INCR that crosses 4 KiB. The port takes the refused burst's beats right
after the last beat of the long write, while the long write still has
pieces in the tracker, and holds its SLVERR until the long write's B has
been sent. In the same way a refused read sends its beats only after the
last R beat of an older read of its ID, and reads of other IDs can
complete before both.

An error write piece changes nothing in memory. A partial piece whose
DRAM read fails is such a piece: its line keeps its old contents in the
SLC and in DRAM, and it answers SLVERR.

Partial writes
~~~~~~~~~~~~~~

A partial write piece is merged into the current line inside its tracker
entry, and the whole line is then written into the SLC or, when the piece
gets no SLC way, into the memory write queue. The current line comes from
the owning cluster's dirty snoop data, else from the SLC, else from memory.
A memory read returns the newest line that is queued toward DRAM or in the
victim path, as every read does, and DRAM's copy only when there is none.
So a partial piece that misses the SLC always reads its line from memory,
whether or not it allocates a way. For example, a non-snoopable 4-byte
write to 0x4008 in a region whose SLC way mask is empty reads line 0x4000
from DRAM, replaces bytes 8 to 11 and queues the 64-byte line. If that DRAM
read fails, nothing is written and the piece answers SLVERR. A snoopable
piece has still sent its snoops, so clean cluster copies are invalidated
and the filter entry is removed, and no data is lost because those copies
were clean. A dirty copy would have been the current line, and then the
DRAM read does not matter.

Latency of bursts
~~~~~~~~~~~~~~~~~

Latency is stated per piece and per burst. The latency monitors count each
piece as one transaction of the port, from its eligibility to its last
response beat leaving the home, which is its tracker response or the fourth
read data beat into the port. `Latency bound <latency.rst>`_ (AXI bursts)
gives the bound of one piece and of a burst of N pieces, and the figures that
bound a burst from the pins.

DRAM master
-----------

Every DRAM burst is one line: INCR, four beats of 16 bytes, line aligned,
with every write strobe set. Reads use the tracker entry as ARID, so up to
16 reads can be outstanding with different IDs. Writes use two IDs. The
DRAM write of a clean to physical storage uses AWID 1, the persist write
ID, and every other write uses AWID 0. The controller may complete writes
of different IDs in any order, and applies the writes of one ID in order.
The home never first asserts AWVALID for a line on one write ID while a
write of that line on the other ID is in flight, so DRAM applies the writes
of every line in the order the home queued them. W beats follow the order of
the AW handshakes, as AXI4 requires.

The controller may order reads and writes of one line as it likes, because
the home never first asserts ARVALID for a line while a write of that line
is in flight. A write of a line can be issued while a read of that line is
in flight. That read belongs to a transaction that has already handed the
line on, and the home drops its data. The home keeps ``dram_r_ready_o``
and ``dram_b_ready_o`` high from cycle 3 after a reset (see `Reset and
initialization`_).

The controller must keep these rules, and the testbench DRAM checks them:

* ARREADY is asserted within one cycle of ARVALID while fewer than 16 reads
  are outstanding.
* AWREADY is asserted within one cycle of AWVALID while fewer than 16
  writes are outstanding.
* WREADY stays high while a write burst is open, that is from its AW
  handshake to its last W beat.
* Every read completes (last R beat) within 40 cycles of the first cycle of
  its ARVALID.
* Every write response arrives within 40 cycles of the first cycle of its
  AWVALID.

For these rules a read is outstanding from its AR handshake to its last R
beat, and a write from its AW handshake to its B. For the order rule above a
read is in flight from the first cycle of its ARVALID to the cycle of its
last R handshake, and a write from the first cycle of its AWVALID to the
cycle of its B handshake, both ends included. If the controller is slower,
every result is still correct, but the latency bounds no longer hold and
the write queue can fill (see `Memory write queue`_).

Memory write queue
~~~~~~~~~~~~~~~~~~

Every line on its way to DRAM passes one write queue of 64 whole lines:
SLC victims, dirty back-invalidation data that misses the SLC, the copy of
a clean to physical storage, and IO and cluster writes that find no SLC
way. A write never leaves a partial line in the queue, because a partial IO
write is merged into the whole line first (see `Partial writes`_). The
queue sends its other lines on AWID 0 in queue order, and a line leaves the queue
at its B. It takes a line from the tracker and one from the SLC victim
buffer in the same cycle, the tracker's line first in queue order. AW runs
at most one line ahead of the W burst in progress, so while lines wait
their W bursts follow each other without a gap, and a write's B can come
within the 40 cycles of the rule above.

The copy of a clean to physical storage (a persist write) does not wait
for the queue. It is sent on AWID 1 as soon as no older write of its line
is in flight, ahead of the lines waiting on AWID 0. Per line the queue keeps
these rules, which a verifier can check at the pins:

* An older write of the line that has not been sent when the persist write
  arrives is dropped and never reaches DRAM, because the persist write
  carries newer data. A write counts as sent from the cycle it is taken
  into the queue's W buffer, at most two lines ahead of W and before its
  AW, so a write whose AW is seen can still have been sent.
* An older write of the line that has been sent is waited for. The persist
  write's AW is asserted only after that write's B.
* A later write of the line waits for the persist write's B and then goes
  out on AWID 0 in queue order, without holding up the lines behind it.
* Two persist writes of one line both reach DRAM, in queue order, on AWID 1.

A persist token (see `Clean to physical storage`_) that finds an unsent
write of its line makes the youngest such write a persist write in the same
way, and the older unsent writes of the line are dropped.

The tracker's writes reach the queue through one port that grants
time-critical work first. Work of a back-invalidation is time critical in
every entry. After 8 such grants in a row with other work waiting, the
next grant goes to the other work. This never reorders the writes of one
line, because an entry hands its line on only once its write is in the
queue, so two writes of one line are never at the port together.

The queue is sized so that it never refuses a line while DRAM keeps the
rules above and the snoop contract holds. We count from the last cycle in
which no queued line waited for its AW:

* An admitted transaction puts at most two lines into the queue: one SLC
  victim or one line of its own (a write that gets no SLC way, dirty snoop
  data without an SLC target, an SLC clean's dirty line or the copy of a
  clean to physical storage), and one dirty back-invalidated line that
  misses the SLC. A retried lookup has written nothing. A persist token
  takes no room.
* At that cycle the 16 tracker entries owe at most 32 lines, and at most 4
  more sit in the victim read stages and buffer.
* At most one transaction is admitted per 8-cycle slot, so two lines per
  slot follow, plus two for the slot in progress.
* While lines wait, one leaves W every 4 cycles, which matches the budget
  of two lines per slot, so at most 39 lines wait for their AW.
* The AW of a line can start only after the W burst two lines ahead of it
  has ended, so the AWs of at most 11 lines started within the last 40
  cycles. Every older line has had its B.

So the queue holds at most 50 lines. For example, with every tracker entry
holding a transaction that owes a victim and a back-invalidated line, and
all of them releasing their lines within a few cycles, 36 lines arrive
behind 11 that wait for their B, and the slots that follow bring lines no
faster than W drains them. The 11 writes in flight also stay below the
controller's limit of 16.

A slot whose line has had its B is also kept while a read still waits to be
returned from it (see `Reads of queued lines`_). Such reads are returned
first, and the tail reaches that slot only after at least 14 more lines
have entered, so the size does not count kept slots. This part rests on
simulation, where the queue's room checks run in every test, and is not
proven.

When a snoop times out, the transaction writes its dirty data to memory
and may allocate a filter entry again, so it can put up to four lines into
the queue. A slower controller also drains the queue more slowly. In both
cases a full queue stalls the SLC victim path and the tracker's writes,
results stay correct, and the latency bounds do not hold.

A queued write never waits for a read. A read that finds its line queued is
never sent to DRAM, and a line that enters the queue also answers every
read of it whose AR has not been offered yet. So an AR already on the
channel, or a read already at DRAM, is the only read of a line that a write
of it can meet, and that read has lost its line to a later transaction.

Reads of queued lines
~~~~~~~~~~~~~~~~~~~~~

Reads are issued on AR in the order the tracker's lookups ask for them,
except that time-critical reads (those of transactions in a time-critical
region) go before the others. Within each class the read of the transaction
admitted first goes first, and a best-effort read gets its turn after at
most 8 time-critical reads in a row.

A read of a line that has a write queued, or on its way from the SLC to the
queue (in the SLC victim read stages or the victim buffer), is answered
with the newest of those lines and never goes to DRAM. It never waits for a
DRAM write response. A line still in the victim path is answered as soon as
it reaches the queue, which takes at most the victim buffer's four lines
plus the read stages. The queue returns a line to the tracker whole, in one
cycle, on a path of its own, so DRAM read data is never held back by it.
When several reads are ready in the same cycle, those that already waited
go first, one line per cycle. Among them the reads whose line has already
had its B go first, because the queue keeps such a line's slot until the
read is served and the tail cannot pass it. Within that group and among the
rest, the order is the one of AR issue above: time-critical reads first,
the read of the transaction admitted first within a class, and a
best-effort read after at most 8 time-critical reads in a row. The reads
that wait for a line still in the victim path are checked again in the
same order, in cycles without a new read.

Clean to physical storage
~~~~~~~~~~~~~~~~~~~~~~~~~

A clean to physical storage that has a dirty line to copy (from a snoop or
from the SLC) queues that line as a persist write, and completes in the
cycle after the B of that write. When the snoop brings the dirty line, the
same data is written into the SLC way and into the write queue in the same
cycles, so the line is never read back from the SLC.

With nothing dirty, the home queues a persist token instead. A token takes
no room in the write queue and sends nothing to DRAM. It completes in the
cycle after the B of the youngest write of its line that was queued before
it (which the token first makes a persist write if it has not been sent),
or in the next cycle if no write of its line is queued. Every earlier write
of its own line is queued by then: a transaction hands its line on only
once its write is queued, and a token waits at the queue input while an
SLC victim of its line is still in the victim read stages or the victim
buffer. A clean never waits for writes of other lines. Completions leave
in the order the port took them, at most one per cycle.

The clean answers an error when a DRAM write of its line fails before it
completes. For a copied line that is the copy's own B. For a token it is
the B of any write of the same line that it waits behind. The requester
then gets ``ErrData`` with state I, and the maintenance engine logs cause
1. Only the clean itself waits for its token or its copy. The line is
handed on to the next transaction once the copy or the token is queued.

DRAM errors
~~~~~~~~~~~

A DRAM read error (SLVERR or DECERR on any beat of the burst) gives the
requester ``ErrData`` or SLVERR, leaves no copy in the SLC and changes no
line. The filter keeps the entry that the read's lookup wrote. The error is
logged in the DRAM read log and sets ``IRQ_STATUS[3]``, also when the read
was the line read of a partial write. A DRAM write error is logged with its
line and its response and sets ``IRQ_STATUS[2]``. The line is not written
again. Reads of it return the SLC's copy while the SLC holds the line, and
what DRAM returns after that.

Admission and regions
---------------------

Schedule
~~~~~~~~

The schedule has 32 slots of 8 cycles, so a frame is 256 cycles. Each slot
of the active table names one requester, or 15 for idle. A value that names
no requester of the build is treated as idle. At the first cycle of a slot,
the slot owner is admitted if it is eligible. Otherwise the slot is
reclaimed and a round-robin arbiter admits one eligible requester: the
first eligible one after the requester admitted in the last reclaimed slot,
in requester order. An owner admitted in its own slot does not move that
turn. At most one transaction is admitted per slot.

Only the oldest pending request of a requester (its head) can be admitted.
A requester is eligible when its head is complete (write data is in the port
and the response room is reserved), the head's region lookup is done (see
`Regions`_) and it has a free tracker entry that the head may take. Tracker
entries are partitioned as below.

.. list-table:: Tracker entries
   :header-rows: 1

   * - Build
     - Reserved
     - Shared pool
   * - hn
     - Cluster ``c``: entries 2c and 2c+1. AXI port ``p``: entry 8+p.
       Maintenance: entry 12.
     - 13 to 15
   * - pool
     - AXI port ``p``: entry p. Maintenance: entry 8.
     - 9 to 15

Which entries a head may take depends on its class and on the slot.

.. list-table:: Entries a head may take
   :header-rows: 1

   * - Class of the head
     - Owned slot
     - Reclaimed slot
   * - Best-effort
     - Own reserved entries
     - Own reserved entries, then the pool
   * - Time-critical
     - Own reserved entries, within the cluster's limit
     - Own reserved entries, within the cluster's limit

A time-critical head never takes a pool entry. For a cluster, the limit is
the cluster's field of ``TC_ENTRIES`` (1 or 2, reset 1). A time-critical
head of cluster ``c`` may take a reserved entry only while fewer than
``TC_ENTRIES`` of the cluster's two reserved entries hold time-critical
transactions. An entry holds a time-critical transaction from the
admission of that transaction until it retires. With the limit at 1, the
other reserved entry stays open to best-effort heads. AXI ports and the
maintenance engine have one reserved entry each, so no limit applies to
them, and their time-critical pieces and line operations run one at a time. The admitted transaction takes the lowest-numbered free entry it may
take, reserved entries before the pool.

For example, cluster 1 has a time-critical ReadShared in entry 2 and
``TC_ENTRIES`` holds 1 for it. Its next head is a time-critical ReadUnique.
Entry 3 is free, but the head is not eligible, in its own slots or in
reclaimed ones, until entry 2 retires. Had the head been best-effort, it
would have been eligible for entry 3 in cluster 1's next slot, and for entry
3 or a free pool entry in a reclaimed slot.

A write to ``TC_ENTRIES`` whose access phase is in cycle ``w`` applies to
admissions in cycle ``w + 1`` or later. Lowering a limit does not affect
transactions already admitted. A cluster that holds more time-critical
transactions than its new limit admits no further time-critical head until
enough of them retire.

The owner of a slot takes part in the round robin when its own slot is
reclaimed. So a best-effort head whose reserved entries are all busy can be
admitted into a pool entry in a slot its requester owns, and that slot
counts in both ``IDLE_SLOTS`` and ``RECLAIMED_SLOTS``.

An entry is busy from admission until its transaction retires. It retires
after its last response beat, its CompAck (or CompAck timeout), its
back-invalidation, the return of any DRAM read it issued, and for clean to
physical storage the DRAM write response.

.. list-table:: Reset schedule tables
   :header-rows: 1

   * - Build
     - Slot owners
   * - hn
     - Cluster ``c`` owns slots 2c, 2c+8, 2c+16 and 2c+24. AXI port ``p``
       (requester 4+p) owns slots 2p+1, 2p+9, 2p+17 and 2p+25, except that
       slot 31 belongs to the maintenance engine.
   * - pool
     - Slot ``s`` belongs to AXI port ``s mod 8``, except that slot 31
       belongs to the maintenance engine.

Software writes the shadow table and sets ``SWAP``. The active table is
replaced at the next frame boundary (the first cycle of slot 0), and the
admission decided in that cycle already uses the new table. A ``SWAP``
write whose access phase is in the last cycle of a frame still swaps at the
boundary that follows it. The swap copies the shadow table as it is in that
cycle, so a ``SHADOW_SLOT`` write made while the swap is pending is part of
it, and the shadow table keeps its contents after the swap. Transactions
admitted before are not affected.

Regions
~~~~~~~

A region matches an address when it is enabled and ``base <= addr[39:12] <=
limit``. The lowest-numbered match wins. An address in no region is
answered with ``ErrDecode`` (DECERR). A requester outside the winning
region's host mask is answered with ``ErrNonData`` (SLVERR). Both have no
side effect. All regions are disabled after reset, so every access fails
until software programs a region.

The region of a head is looked up before admission. In every cycle the head
of each requester is compared against the region table, and the result is
registered. A head that appears in cycle ``h`` is therefore eligible in cycle
``h + 1`` at the earliest. A transaction admitted in cycle ``s`` keeps the
result registered at the end of cycle ``s - 1``, which was computed from the
table as it stood in that cycle. So an APB write whose access phase is in
cycle ``w`` applies to every transaction admitted in cycle ``w + 2`` or later,
and a transaction admitted in ``w + 1`` or earlier keeps the old attributes
for its whole life. A head that waits while the table changes is looked up
again in every cycle, and its class and eligibility follow the table.

A head is time-critical when it hits a region whose time-critical bit is
set and its requester is in that region's host mask. Every other head is
best-effort, including those answered with an error.

The time-critical attribute puts a region's transactions in the
time-critical class, which the tracker serves first at the port buffers,
the lookup, the snoop round issue, the SLC data port, the port into the
memory write queue, the DRAM read address and the requester's own response
and data channels. Among requests of one class that wait at the same time,
the transaction admitted first goes first. A best-effort request gets a
turn after at most 8 time-critical grants in a row, and a data line that
has started finishes its four beats first.
The latency bound depends on it
(`Latency bound <latency.rst>`_, Arbitration after admission). Before it
makes a best-effort region time critical, software waits until every
transaction admitted under the old attributes has completed, as that
section describes.

The way mask limits the SLC ways a fill of that region may use. A way mask
of 0 is legal, and such a region never allocates in the SLC. Best-effort
regions (time critical = 0) also may not fill the ways in ``LOCKED_WAYS``.
When no allowed way is free of pending work, the access does not allocate.
A read then returns without filling, and a write goes to DRAM. A way pinned
for a back-invalidation counts as pending work. For example, a cluster read
whose region allows SLC way 0 only, and whose filter victim sits in way 0,
does not allocate, and the victim line stays in way 0.

Changing a region
~~~~~~~~~~~~~~~~~

A region is written in several registers, and transactions admitted under
its old attributes can still be live for a while. ``REGION_BUSY`` bit ``r``
reads 1 while any tracker entry holds a transaction whose lookup hit region
``r``, whether it was answered with an error or not. The bit is set in the
cycle after the admission and clears at most two cycles after the last such
transaction retires. To change the base, limit or attributes of region
``r``, software:

1. writes ``REGION_CTRL[r]`` with the enable bit 0,
2. reads ``REGION_BUSY`` until bit ``r`` is 0,
3. writes the new base, limit and attributes,
4. writes ``REGION_CTRL[r]`` with the enable bit 1.

After step 2 no transaction admitted under the old attributes is live, so a
transaction admitted under the new class never waits on a line behind one
admitted under the old class. Heads that reach admission between steps 1
and 4 are answered as the table then stands (``ErrDecode``, unless another
enabled region matches). The earliest read of step 2 has its access phase
two cycles after the write of step 1, which is in time for the last
transaction admitted under the old attributes.

Each piece of an AXI burst is a transaction of its own. For example, a
16-line read burst into region 2 that is still running when software
disables region 2 answers its remaining pieces with ``ErrDecode``, and
``REGION_BUSY`` bit 2 can read 0 between two of its pieces. The procedure
covers the pieces that were admitted, not the whole burst.

Maintenance engine
------------------

The maintenance engine is requester 8. Software gives it one command at a
time through the registers at 0xC00, and the engine turns the command into
line operations. Each line operation is an ordinary transaction of requester
8. It is admitted in the engine's slots (slot 31 of both reset tables) or in
reclaimed slots, runs in the engine's reserved tracker entry (or a pool
entry, when it is best-effort), is checked against the region table and is
serialized with every other transaction on its line. The engine keeps
several line operations in flight, never two on one line, and issues them
in walk order.

Line operations in a time-critical region run one at a time in entry 12.
Their snoops all carry that entry's identifier, so after a late snoop
answer the next ones that snoop the late cluster time out at once until the
answer arrives (see `Snoop timeout`_).

Operations
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 30 22 40

   * - ``op``
     - Operation
     - Lines
     - Line operation
   * - 0
     - Clean to the point of coherence
     - ``START`` to ``END``
     - As CleanShared
   * - 1
     - Clean to physical storage
     - ``START`` to ``END``
     - As clean to physical storage
   * - 2
     - Clean and invalidate
     - ``START`` to ``END``
     - As CleanInvalid
   * - 3
     - Invalidate
     - ``START`` to ``END``
     - As MakeInvalid
   * - 4
     - SLC clean by region
     - Dirty SLC lines in the region's range
     - SLC clean
   * - 5
     - SLC clean and invalidate by region
     - Valid SLC lines in the region's range
     - SLC clean and invalidate
   * - 6
     - SLC clean by partition
     - Dirty SLC lines in the ways of ``way_mask``
     - SLC clean
   * - 7
     - SLC clean and invalidate by partition
     - Valid SLC lines in the ways of ``way_mask``
     - SLC clean and invalidate

Operations 0 to 3 are by address. They run one line operation for every
line from ``START`` to ``END`` inclusive, in ascending order, whether the
line is cached anywhere or not. If ``END`` is below ``START`` the command
has no line and ends at once.

Operations 4 to 7 walk the SLC tags. The engine reads every SLC set once,
from set 0 upwards, in cycles the lookup pipeline leaves free, and queues
the matching lines of each set in way order. It reads one set at a time,
and the next set at the earliest three cycles later and only once the
matching lines of the set before have been handed out, so a walk of the 256
sets of the full-size SLC takes at least 768 cycles. A region walk matches
a line whose address lies in ``[REGION_BASE, REGION_LIMIT]`` of region
``MAINT_OP.region``, with base and limit as they were when the command
started, whether the region is enabled or not. A partition walk matches a
line held in one of the ways set in ``MAINT_OP.way_mask``, whatever its
address and whether the way is locked or not. A zero way mask matches
nothing.

Every line operation, the SLC ones included, is an admitted transaction and
is checked against the region table like any other. A line that a walk
found in a region that excludes requester 8, or in no enabled region, fails
as in `Errors`_ and is left as it is, dirty or not.

A by-address line operation of requester 8 snoops and writes the filter
exactly as the cluster request of the same class in `Request classes`_,
where requester 8 is never present and never owner. The SLC line
operations never snoop and never read or write the filter. Every line
operation acts on the state of its line at its own lookup, so a line that
has changed since it was queued is treated as it is then. The table gives
the effect of each operation on a line in a shareable region.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Line before
     - Clean to PoC (0)
     - Clean to physical storage (1)
     - Clean and invalidate (2)
     - Invalidate (3)
   * - Clean, or absent
     - No change
     - No change. The response waits for the DRAM writes of the line
       queued before it (see `Clean to physical storage`_).
     - Every cluster copy invalidated
     - Every cluster copy invalidated
   * - Dirty in a cluster (owner in UD or SD)
     - The owner is sent SnpCleanInvalid and its data is written into the
       SLC, dirty. Other sharers keep SC.
     - As clean to PoC, then the SLC line is written to DRAM and left
       clean
     - Every cluster copy invalidated, the dirty data written into the
       SLC, dirty
     - Every cluster copy invalidated, the dirty data dropped. The SLC or
       DRAM copy remains the value of the line.
   * - Dirty in the SLC only
     - No change
     - The SLC line is written to DRAM and left clean
     - No change in the SLC
     - No change in the SLC
   * - Dirty in a cluster and in the SLC
     - Cluster data merged into the SLC line, which stays dirty
     - Cluster data merged into the SLC, then exactly one DRAM write of
       the merged line
     - Cluster data merged into the SLC line, every cluster copy
       invalidated
     - Cluster data dropped, every cluster copy invalidated, the dirty SLC
       line stays
   * - Shared by several clusters
     - The owner (UC, SD or none) is sent SnpCleanInvalid, other sharers
       keep SC
     - As clean to PoC, then as the row of its SLC state
     - Every cluster copy invalidated
     - Every cluster copy invalidated

Any owner, clean or dirty, loses its copy to clean to PoC, because the
request class sends it SnpCleanInvalid. Dirty cluster data that goes to the
SLC allocates a way under the region's way mask and class like any write,
and goes to the memory write queue when no way can be allocated. In a
private region, and in the pool build, the filter is not used, so
operations 0, 2 and 3 change nothing and operation 1 only writes a dirty
SLC line to DRAM. Operation 1 still waits there for the DRAM writes of
its line queued before it, as the request class does.

.. list-table:: SLC line operations
   :header-rows: 1
   :widths: 24 38 38

   * - Line at its lookup
     - SLC clean
     - SLC clean and invalidate
   * - Dirty in the SLC
     - Copied to the memory write queue, way left clean
     - Copied to the memory write queue, way invalidated
   * - Clean in the SLC
     - No change
     - Way invalidated
   * - No longer in the SLC
     - No change
     - No change

An SLC line operation finishes with its line, and completes, once its copy
is in the memory write queue. It does not wait for the DRAM write
response, and a DRAM write error of that copy is reported only as any other
DRAM write error (``IRQ_STATUS[2]`` and the log). Cluster copies are not
touched, because the SLC is not inclusive. A cluster that holds the line
dirty keeps it dirty, and its later write-back fills the SLC again.

Lines that change while a command runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A walk sees each set as it is in the cycle it reads it. A line filled into
a set before the walk reads that set is queued, and a line filled after is
not. A queued line that is evicted before its line operation runs is
written to DRAM by the eviction, and its line operation then finds it
absent. A line that is written after its own line operation is dirty again
when the command ends. So a command only guarantees the state of lines that
no other requester writes while it runs. For example, after an SLC clean
and invalidate of region 2 with no other traffic to region 2, every read of
region 2 misses the SLC.

Registers
~~~~~~~~~

The registers are at offsets 0xC00 to 0xC28. The command registers
(``MAINT_OP`` to ``MAINT_END_HI``) can be written at any time. A start
copies them, so a write while a command runs only prepares the next
command.

.. list-table::
   :header-rows: 1
   :widths: 10 20 9 61

   * - Offset
     - Name
     - Access
     - Fields, all reset to 0
   * - 0xC00
     - ``MAINT_OP``
     - RW
     - [2:0] ``op``, [11:8] ``region``, [23:16] ``way_mask``
   * - 0xC04
     - ``MAINT_START_LO``
     - RW
     - [31:6] address bits 31:6 of the first line
   * - 0xC08
     - ``MAINT_START_HI``
     - RW
     - [7:0] address bits 39:32 of the first line
   * - 0xC0C
     - ``MAINT_END_LO``
     - RW
     - [31:6] address bits 31:6 of the last line
   * - 0xC10
     - ``MAINT_END_HI``
     - RW
     - [7:0] address bits 39:32 of the last line
   * - 0xC14
     - ``MAINT_CMD``
     - WO
     - [0] ``start``, [1] ``abort``. Reads as 0.
   * - 0xC18
     - ``MAINT_STATUS``
     - RO
     - [0] ``busy``, [1] ``done``, [2] ``aborted``, [3] ``refused``,
       [4] ``error``
   * - 0xC1C
     - ``MAINT_LINES``
     - RO
     - [31:0] line operations completed in the current or last command
   * - 0xC20
     - ``MAINT_ERRORS``
     - RO
     - [31:0] line operations that failed in the current or last command
   * - 0xC24
     - ``MAINT_ERROR_LO``
     - RO
     - [31:6] address bits 31:6 of the first failing line, [1:0] its cause
   * - 0xC28
     - ``MAINT_ERROR_HI``
     - RO
     - [7:0] address bits 39:32 of the first failing line

A write of ``MAINT_CMD`` with byte 0 enabled acts in the clock edge of its
APB access. While the engine is idle, ``start`` = 1 starts a command and
``abort`` is ignored. While a command runs, ``start`` = 1 is refused and
sets ``refused``, and ``abort`` = 1 aborts the command. A refused start is
never queued. An accepted start sets ``busy``, clears ``done``,
``aborted``, ``refused``, ``error``, ``MAINT_LINES``, ``MAINT_ERRORS`` and
the error log, and copies the command registers. A start before
``STATUS.init_done`` is accepted, and its first line operation waits for
initialization.

A command ends when it has no line left to issue and every line operation
it issued has completed. Its end clears ``busy``, sets ``done`` and sets
``IRQ_STATUS[5]``, all in the second clock edge after the last line
operation completes. The engine offers the first line of a by-address
command to admission two cycles after the start write, and each further
line as soon as the one before is admitted. ``MAINT_LINES`` counts every completed line operation,
failed ones included, so at the end of a command that was not aborted it is
the number of lines of the command. Both counters stop at 0xFFFFFFFF.

Abort
~~~~~

An abort sets ``aborted`` and stops the command from issuing further line
operations. The line operation that is already offered to admission, if
any, is still admitted, and every admitted one runs to completion. The
command then ends as above, so ``busy`` stays set until the last of them
completes. The lines it completed are exactly the first
``MAINT_LINES`` lines of its walk order, and the rest are untouched. For
operations 0 to 3 these are the lines from ``START`` to ``START +
64 * (MAINT_LINES - 1)``. Nothing is left half done, because a line
operation is never stopped once admitted.

Errors
~~~~~~

A line operation fails when its line is in no enabled region (cause 3),
when its region's host mask excludes requester 8 or one of its snoops
times out (cause 2), or, for clean to physical storage, when DRAM answers
its own write or an older queued write of its line with an error (cause 1). The cause is the ``resp_err_e`` value.
A line operation that fails in admission has no effect on its line. A
failure is counted in ``MAINT_ERRORS``, the first one of a command is
logged in ``MAINT_ERROR_LO`` and ``MAINT_ERROR_HI``, ``error`` is set, and
``IRQ_STATUS[6]`` is set in the cycle the failing line operation completes.
The command goes on with its next line.

Mode changes and reset
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event while a command runs
     - Outcome
   * - Schedule table swap
     - The command goes on. Its later line operations are admitted in the
       engine's slots of the new table, or in reclaimed slots. With no slot
       of its own and no idle slot, the command waits.
   * - Region table write
     - Every line operation is checked against the region table at its own
       admission, so later line operations see the new regions. A region
       walk keeps the base and limit it copied at its start.
   * - ``LOCKED_WAYS`` write
     - Later fills of dirty cluster data follow the new value. A partition
       walk keeps its own way mask.
   * - Reset
     - The command is lost, and every maintenance register returns to 0
       with no interrupt. Lines completed before the reset keep whatever
       DRAM had acknowledged, as in `Reset and initialization`_.

Register map
------------

Registers are 32 bits at word-aligned byte addresses, and writes honour
``apb_pstrb_i``. Writes to RO registers are ignored without error. Every
address that no register table lists gives PSLVERR, for example an address
that is not word aligned, offsets 0x14 to 0x1C within each region block and
0x80C + 0x10r. Unused bits read as zero.

.. list-table::
   :header-rows: 1
   :widths: 16 22 9 53

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x534C4801
   * - 0x004
     - ``BUILD``
     - RO
     - [0] build (0 hn, 1 pool), [15:8] SLC size in KiB / 4 (32 or 8),
       [31:16] filter entries / 64 (64 or 16, 0 in the pool build)
   * - 0x008
     - ``STATUS``
     - RO
     - [0] init done, [1] swap pending, [12:8] current slot, [16] frame
       parity (0 in the first frame after reset, toggles at every frame
       boundary)
   * - 0x00C
     - ``SWAP``
     - W1S
     - [0] write 1 to swap the tables at the next frame boundary, reads 1
       while pending
   * - 0x010
     - ``LOCKED_WAYS``
     - RW
     - [7:0] SLC ways locked against best-effort fills, reset 0
   * - 0x014
     - ``SNOOP_TIMEOUT``
     - RW
     - [7:0] snoop contract in cycles, reset 24
   * - 0x018
     - ``COMPACK_TIMEOUT``
     - RW
     - [7:0] CompAck contract in cycles, reset 2
   * - 0x01C
     - ``IRQ_STATUS``
     - W1C
     - [0] snoop timeout, [1] CompAck timeout, [2] DRAM write error, [3] DRAM
       read error, [4] bound violation, [5] maintenance done, [6] maintenance
       error
   * - 0x020
     - ``IRQ_ENABLE``
     - RW
     - Same bits as ``IRQ_STATUS``, reset 0
   * - 0x030
     - ``TC_ENTRIES``
     - RW
     - [2c+1:2c] how many of cluster ``c``'s reserved entries may hold
       time-critical transactions at once, 1 or 2, reset 1 (0x55). A write
       of 0 or 3 leaves that field unchanged. The pool build keeps the
       register the same way, but it has no effect there.
   * - 0x034
     - ``REGION_BUSY``
     - RO
     - [15:0] bit ``r`` is 1 while a transaction admitted under region
       ``r`` is live (see `Changing a region`_)
   * - 0x100 + 4s
     - ``SHADOW_SLOT[s]``, s = 0 to 31
     - RW
     - [3:0] owner (requester 0 to 8, 15 idle), reset to the reset table
   * - 0x200 + 4s
     - ``ACTIVE_SLOT[s]``
     - RO
     - [3:0] owner, reset to the reset table
   * - 0x400 + 0x20r
     - ``REGION_CTRL[r]``, r = 0 to 15
     - RW
     - [0] enable, [1] shareable, [2] time critical, [15:8] SLC way mask,
       [24:16] host mask (bit = requester), reset 0
   * - 0x404 + 0x20r
     - ``REGION_BASE_LO[r]``
     - RW
     - [31:12] base address bits 31:12
   * - 0x408 + 0x20r
     - ``REGION_BASE_HI[r]``
     - RW
     - [7:0] base address bits 39:32
   * - 0x40C + 0x20r
     - ``REGION_LIMIT_LO[r]``
     - RW
     - [31:12] limit address bits 31:12, the last 4 KiB granule of the region
   * - 0x410 + 0x20r
     - ``REGION_LIMIT_HI[r]``
     - RW
     - [7:0] limit address bits 39:32
   * - 0x800 + 0x10r
     - ``MAX_LATENCY[r]``, r = 0 to 8
     - WC
     - [15:0] largest measured latency of requester ``r`` in cycles, reset 0
   * - 0x804 + 0x10r
     - ``BOUND[r]``
     - RW
     - [15:0] latency bound of requester ``r`` in cycles, 0 disables the
       check, reset 0
   * - 0x808 + 0x10r
     - ``OVER_COUNT[r]``
     - WC
     - [15:0] transactions of requester ``r`` over ``BOUND[r]``, saturates at
       0xFFFF, reset 0
   * - 0x8A0
     - ``FILTER_HITS``
     - WC
     - [31:0] lookups that found their line in the snoop filter
   * - 0x8A4
     - ``SNOOPS_SENT``
     - WC
     - [31:0] snoops sent on the cluster snoop channels
   * - 0x8A8
     - ``BACK_INVALS``
     - WC
     - [31:0] back-invalidations started
   * - 0x8AC
     - ``RECLAIMED_SLOTS``
     - WC
     - [31:0] slots given to another requester because the owner was not
       eligible
   * - 0x8B0
     - ``IDLE_SLOTS``
     - WC
     - [31:0] slots whose owner was not eligible at slot start
   * - 0xA00
     - ``SNOOP_LOG``
     - RO, W1C
     - [0] valid (write 1 to clear the log), [1] overflow, [7:4] late
       clusters, [12:8] snoop identifier
   * - 0xA04
     - ``SNOOP_LOG_LINE_LO``
     - RO
     - [31:6] line address bits 31:6
   * - 0xA08
     - ``SNOOP_LOG_LINE_HI``
     - RO
     - [7:0] line address bits 39:32
   * - 0xA10
     - ``COMPACK_LOG``
     - RO, W1C
     - [0] valid (write 1 to clear the log), [1] overflow, [7:4] cluster
       number (0 to 3, unlike the mask of ``SNOOP_LOG``), [13:8]
       transaction tag
   * - 0xA14, 0xA18
     - ``COMPACK_LOG_LINE_LO``, ``_HI``
     - RO
     - As ``SNOOP_LOG_LINE_LO`` and ``_HI``
   * - 0xA20
     - ``DRAM_READ_LOG``
     - RO, W1C
     - [0] valid (write 1 to clear the log), [1] overflow, [5:4] RRESP
   * - 0xA24, 0xA28
     - ``DRAM_READ_LOG_LINE_LO``, ``_HI``
     - RO
     - As ``SNOOP_LOG_LINE_LO`` and ``_HI``
   * - 0xA30
     - ``DRAM_WRITE_LOG``
     - RO, W1C
     - [0] valid (write 1 to clear the log), [1] overflow, [5:4] BRESP
   * - 0xA34, 0xA38
     - ``DRAM_WRITE_LOG_LINE_LO``, ``_HI``
     - RO
     - As ``SNOOP_LOG_LINE_LO`` and ``_HI``
   * - 0xC00 to 0xC28
     - Maintenance
     - RW, WO, RO
     - Command, status, counters and error log, listed in `Maintenance
       engine`_

``IRQ_STATUS`` bits are set by their events whatever ``IRQ_ENABLE`` holds,
and an event in the same cycle as a clearing write wins.

WC means that a write clears the whole register to zero, whatever its data
and strobes. In the pool build ``FILTER_HITS``, ``SNOOPS_SENT``,
``BACK_INVALS`` and ``SNOOP_LOG`` stay zero, because there is no filter or
snoop engine.

Measured latency
~~~~~~~~~~~~~~~~

The monitors measure every admitted transaction, error responses included,
and every piece of an AXI burst on its own. The measured latency is
``d - e`` cycles. Cycle ``e`` is the first cycle in which the transaction
was eligible for the slot it was admitted in, so for a reclaimed slot it is
the first cycle it was eligible for a reclaimed slot. Cycle ``d`` is the
cycle in which the home hands its last response beat to the requester's
port. For a maintenance line operation it is the cycle the home reports the
operation done to the engine.

At the cluster pins both ends can be seen.

* The last ``home_dat`` beat or the ``home_rsp`` of the transaction is on
  the pins in cycle ``d + 1``.
* A request that is on the pins in cycle ``t``, while its port holds no
  older request, the cluster has granted the response and data credits it
  needs, and one of the cluster's reserved tracker entries is free and open
  to the request's class, is eligible in cycle ``e = t + 4``. A
  WriteBackFull or WriteCleanFull whose last data beat is on the pins in
  cycle ``t_d`` is eligible in cycle ``max(t + 4, t_d + 3)`` under the same
  conditions.

For example, a ReadShared on the pins in cycle 100 of an idle home, whose
last data beat is on the pins in cycle 180, is measured as 180 - 1 - 104 =
75 cycles. Under other conditions ``e`` is later than ``t + 4``, so ``d - 1 -
(t + 4)`` is an upper limit of the measured latency.

At an AXI port every piece of a burst is measured on its own. The pins place
the start of the first piece of a burst and the end of every piece.

* The first piece of a read burst whose AR handshake is in cycle ``t`` is
  eligible in cycle ``t + 4``. A write piece whose last W beat is accepted
  in cycle ``t`` is eligible in cycle ``t + 3``. Both hold when the port has
  no other piece waiting or on offer, the port's reserved tracker entry is
  free and, for a read, one of its read line buffers is free. Otherwise
  eligibility is later.
* A piece that is not the first of its burst is offered only after the
  piece before it has been admitted, which the pins do not show. It is
  eligible at least two cycles after the piece before it became eligible,
  and a write piece also no earlier than three cycles after its own last W
  beat.
* With ``io_r_ready_i`` high and nothing else waiting for the R channel, the
  last R beat of a read piece of ``n`` beats is on the pins in cycle
  ``d + 2 + n``, which is ``d + 6`` for a piece of four beats. With
  ``io_b_ready_i`` high and no other B to send, the B of a write burst is on
  the pins in cycle ``d + 2``, where ``d`` is that of the piece answered
  last. Otherwise they are later.

From these a verifier can bound every piece of a burst. A read piece of
``n`` beats whose own last R beat is on the pins in cycle ``r`` is measured
at most ``r - 2 - n - (t + 4)`` cycles, with ``t`` the AR handshake of its
burst. A write piece whose last W beat is in cycle ``t_w`` is measured at
most ``b - 2 - (t_w + 3)`` cycles, with ``b`` the cycle of the burst's B.
Both are exact for a burst of one piece under the conditions above.

For example, a read of one line in four 16-byte beats, whose AR handshake
is in cycle 100 on an idle port and whose last R beat is on the pins in
cycle 152, is measured as 152 - 6 - 104 = 42 cycles. A write of one line
whose last W beat is in cycle 200 and whose B is in cycle 215 is measured
as 215 - 2 - 203 = 10 cycles. A 12-beat INCR read of 16-byte beats at
0x1000 is three pieces of four beats. If its AR handshake is in cycle 100
and the last R beats of its pieces are in cycles 150, 155 and 160, the
pieces are measured at most 40, 45 and 50 cycles, so the burst raises
``MAX_LATENCY`` to no more than 50.

The latency count saturates at 65535, so a transaction that takes longer
is measured as 65535 cycles.

Monitors
~~~~~~~~

When a transaction of requester ``r`` completes with a measured latency
``L``, ``MAX_LATENCY[r]`` becomes ``L`` if ``L`` is larger. If ``BOUND[r]``
is not zero and ``L > BOUND[r]``, ``OVER_COUNT[r]`` counts one and
``IRQ_STATUS[4]`` is set. ``L`` is the saturated latency, so a transaction
of 65,636 cycles sets ``MAX_LATENCY[r]`` to 65535 and counts against any
nonzero bound below that, and a ``BOUND[r]`` of 65535 is never exceeded.
The event counters count as follows.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Counter
     - Counts one for
   * - ``FILTER_HITS``
     - every lookup of a transaction that reads the filter (a shareable
       region and a cluster request or a snoopable AXI access) and finds a
       valid entry for its line, whatever the presence bits. An entry whose
       last present cluster is removed is invalidated.
   * - ``SNOOPS_SENT``
     - every snoop on a ``home_snp`` channel, so a snoop multicast to three
       clusters counts three, back-invalidations included
   * - ``BACK_INVALS``
     - every back-invalidation, whatever the number of clusters it snoops
   * - ``RECLAIMED_SLOTS``
     - every slot in which a requester other than an eligible owner was
       admitted
   * - ``IDLE_SLOTS``
     - every slot whose owner was not eligible at slot start, whether it was
       reclaimed or stayed empty, the slots of the initialization walk
       included

Counters saturate at their largest value and stay there until they are
cleared. A read returns the value the register held at the start of the
access cycle, never a partly updated one. The monitors fold a completion or
an event into the registers two cycles after it happens, so a transaction
with ``d`` in cycle 500 (its last beat on the cluster pins in cycle 501) is
seen by a read whose access phase is in cycle 502 or later. A write clears
the register as if it had been zero at the start of the access cycle, and
whatever is folded in that cycle is kept. For example, a transaction with
``d`` one cycle before the access phase of a write to ``MAX_LATENCY[r]``
leaves its latency there after the write, and one with ``d`` two cycles
before does not. ``BOUND[r]`` is compared with transactions whose ``d``
falls after the access phase of the write.

Logs
~~~~

Each log keeps the first event after it was cleared. While ``valid`` is 1 a
new event does not change the log and sets ``overflow``. Writing 1 to bit 0
of the log's first register clears ``valid`` and ``overflow``. An event in
the same cycle as that write is logged, with ``overflow`` at 0. The line
registers keep their values until the next event is logged.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Log
     - Event
   * - ``SNOOP_LOG``
     - A snoop round finishes with at least one cluster late, the same
       event that sets ``IRQ_STATUS[0]``. ``late clusters`` has a bit per
       late cluster. A cluster whose (cluster, identifier) pair is still
       quarantined when the round opens counts as late, so a round that
       finishes at once for that reason is logged the same way. Identifier
       bit 0 = 1 marks a back-invalidation, whose line is then lost.
       Rounds time out in the same cycle only when ``SNOOP_TIMEOUT`` is
       lowered while they are open. They are separate events and reach the
       log and ``IRQ_STATUS[0]`` one per cycle in turn, so the one logged
       need not be the lowest identifier, and each later one sets
       ``overflow``.
   * - ``COMPACK_LOG``
     - A CompAck timeout, the event of ``IRQ_STATUS[1]``, with the cluster,
       the transaction tag of the response and its line. Timeouts of
       several transactions in one cycle are one event, and the log keeps
       the one in the lowest-numbered tracker entry.
   * - ``DRAM_READ_LOG``
     - A DRAM read burst with SLVERR or DECERR on any beat, the event of
       ``IRQ_STATUS[3]``. It counts once per burst, at its last beat, and
       the log keeps the response of the first error beat.
   * - ``DRAM_WRITE_LOG``
     - A DRAM write answered with SLVERR or DECERR, the event of
       ``IRQ_STATUS[2]``.

Where requests meet
-------------------

The tracker is the point of serialization. Transactions to the same line
execute one after another in admission order, and each one sees the
complete effect of the one before. The table lists every place where two
requests can meet on one address or resource.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Two requesters, same line
     - Serialized in admission order. The second starts when the first has
       sent its last response beat and received its CompAck. It sees the
       line as the first left it. When the first read, wrote or snooped the
       whole line and kept it, or was passed one itself, it passes that line
       to the second, which then issues no DRAM read for the line. A first
       whose snoop round timed out passes only the whole line that it writes
       (dirty data that came in time), and nothing when it writes none.
       Otherwise the second reads the SLC or DRAM after every write of the
       first has been taken. Its own writes of the line land after those of
       the first. Snoop data of its own round, dirty or clean, wins over a
       passed line. When the DRAM read of the first failed and its round was
       in time, the second answers ``ErrData`` if it needs the data, without
       a DRAM read of its own.
   * - One cluster, same line
     - Not allowed. A cluster keeps one transaction per line in flight and
       waits for a write-back's response before a new request to the line.
   * - One AXI port, a piece to a line it already has in the tracker
     - The piece waits in the port until the earlier one has its response.
       Every later piece of the port waits behind it, in both directions.
   * - One WRAP burst, two pieces on one line
     - The second piece is admitted after the first has its response, so
       its beats override the first piece's beats on the same bytes.
   * - One AXI port, two bursts in the same direction on one line
     - Writes are executed in AW order. Reads of one ID are executed in AR
       order, and reads of different IDs in the order their pieces are
       offered, which can differ from AR order while one of them has
       several pieces.
   * - One AXI port, a read and a write to the same address in flight
     - Order free, as AXI has no order between its read and write channels.
   * - Two AXI ports, or an AXI port and a cluster, on one line
     - Serialized in admission order, piece by piece. The pieces of two
       bursts can alternate on a line they share, so the testbench must
       accept any order of pieces.
   * - Write burst with an error on some of its pieces
     - The other pieces take effect, and the B carries DECERR or SLVERR as
       in `Responses and errors`_.
   * - Snoop meets a buffered write-back of the line
     - As in `Write-back crossing`_. An invalidating snoop takes the data
       as dirty, and supersedes the write-back only while it waits for
       admission. SnpShared gets a clean copy and the write-back stays
       live.
   * - WriteCleanFull response and a snoop from the next transaction on
       the line
     - The cluster may take them in either order. It keeps the lower of
       its current state and the granted one, as in `Responses and
       CompAck`_.
   * - Superseded write-back reaches the tracker
     - Completes with a normal response, writes nothing, changes no filter
       state. In particular it does not clear the new owner.
   * - Evict after another cluster took ownership
     - Presence of the evicting cluster is removed, the new owner is kept.
   * - Back-invalidation and a transaction waiting on the victim line
     - Cannot happen, because a line with a waiting transaction is never
       chosen as the victim.
   * - Back-invalidation and a later request to the victim line
     - The request is serialized after the back-invalidation and sees the
       line invalidated in every cluster, with any dirty data in the SLC or
       DRAM.
   * - Back-invalidation of a sharer that has a CleanUnique queued
     - The CleanUnique finds its requester not present and is answered as
       a ReadUnique, with data.
   * - Invalidating snoop of a cluster that has a CleanUnique queued
     - Same as above. The cluster answers the snoop from its state and then
       receives data for its CleanUnique.
   * - Full-line IO write to a line held UD
     - The cluster is sent SnpCleanInvalid and its dirty data is dropped.
       The line ends with the IO data in the SLC and no cluster copy.
   * - Partial IO write to a line held UD
     - The strobed bytes are merged over the cluster's dirty data, and the
       result is written into the SLC.
   * - Snoopable IO read of a line held UD
     - The cluster moves to SD and the IO read returns its data.
   * - Read of a line with a DRAM write queued or in the victim buffer
     - The read returns the newest of those lines, from the queue, and
       never waits for a DRAM write response.
   * - Partial IO write and a DRAM read error on its line
     - Nothing is written, in the SLC or DRAM, and the piece answers
       SLVERR.
   * - Clean to physical storage of a line dirty in a cluster and the SLC
     - The cluster data is written into the SLC and the write queue in the
       same cycles, and exactly one DRAM write follows. The response comes
       after its write response.
   * - Clean to physical storage with nothing dirty, and an older write of
       the line that fails at DRAM
     - The clean waits for that write's B and answers an error.
   * - Request after a clean to physical storage on the same line
     - It proceeds once the copy or the persist token is queued, before
       the DRAM write response. A later read sees the latest data. A later
       DRAM write of the line waits for the persist write's B.
   * - Clean to physical storage with older writes of its line queued
     - Those not yet sent are dropped, and the persist write carries the
       line. One already sent is waited for before the persist write's AW.
       Writes of other lines are not waited for.
   * - Maintenance line operation and another request, same line
     - Serialized in admission order like any two requesters. The engine
       keeps at most one line operation per line in flight.
   * - Maintenance command written while one runs
     - The start is refused and ``MAINT_STATUS.refused`` is set. The running
       command is not affected.
   * - Table swap with transactions in flight
     - Admitted transactions are not affected. The new table applies from
       the next slot 0.
   * - Region or ``LOCKED_WAYS`` write with transactions in flight
     - Admitted transactions keep their attributes. Later lookups and
       fills use the new values. A region write applies from the
       admissions two cycles after its access phase.
   * - Region write while a head waits for admission
     - The head is looked up again in every cycle and takes the
       attributes of the cycle before its admission.
   * - Time-critical head of a cluster at its ``TC_ENTRIES`` limit
     - Not admitted, in owned or reclaimed slots, until one of its
       time-critical transactions retires. A best-effort head of another
       requester can win the reclaimed slot.
   * - Cluster late on a snoop, then a new request to that line
     - The late cluster stays present and owner. A new round that needs
       the quarantined (cluster, identifier) pair times out at once, so
       the new request also gets an error until the late response arrives.
   * - Non-snoopable access to a line cached in a cluster
     - No snoop. The access sees the SLC or DRAM copy, or the line that the
       transaction ahead of it on the chain passes on, which can be a
       cluster's data that the SLC does not hold yet. A read that takes
       such a line and fills an SLC way leaves the line there, dirty (see
       `Request classes`_). One that hits the SLC, or misses and gets no
       way, leaves the SLC and DRAM as they were, so a later non-snoopable
       read that takes no passed line can return the older copy.
   * - Two slots contended by the same requesters
     - One admission per slot. A slot owner that is eligible at slot start
       is always admitted.
