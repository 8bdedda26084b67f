Latency bound
=============

Every transaction that Slope-HN admits has a worst-case latency that can be
computed from the schedule table and the region table. We count from the
cycle the transaction becomes eligible to the cycle its last response beat
leaves the home. A transaction is eligible when it is the oldest request of
its port, it is complete (write data buffered, response room reserved) and
one of its requester's reserved tracker entries is free. For requester ``r``
the bound is

.. code-block:: text

   L(r) = W(r) + A + P(r) * H + Hm + B + S

The bound follows from three properties of the design. A slot owner that is
eligible at slot start is always admitted. After admission nothing waits on
the requester or on a structural resource that another transaction can hold
for long. The same-line chain ahead of a transaction holds at most one
transaction from each other requester, at most one maintenance line
operation and at most one back-invalidation.

The terms below are design targets that the RTL must meet. The terms
themselves have not been measured one by one. The tests measure whole
latencies at the pins against the resulting bounds, and the results are in
the last section.

Terms
-----

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Term
     - Meaning
     - Value (cycles)
   * - ``W(r)``
     - Longest gap between the starts of two consecutive slots that ``r``
       owns, wrapping around the frame. A transaction that becomes eligible
       just after its slot started waits for the next one.
     - 8 times the gap in slots. 64 for a cluster under the reset table.
   * - ``A``
     - Admission to release. The region lookup takes one registered cycle
       and the tracker's line compare takes one more.
     - 2
   * - ``S``
     - Service, from release to the last response beat. The snoop round and
       the DRAM read run in parallel, so only the longer of the two counts.
     - 3 + max(32, 46) + 2 = 51
   * - ``H``
     - Time one cluster or IO predecessor holds the line after its release.
       It ends when the last response beat has left, CompAck is in and the
       SLC write is done.
     - S + 8 + 2 = 61
   * - ``P(r)``
     - Number of other clusters and AXI ports that can reach the line,
       counted from the host mask of its region.
     - 3 for a cluster in a region of the four clusters
   * - ``Hm``
     - One maintenance line operation ahead, when the engine is in the host
       mask. Lookup and snoop round, then the dirty line is written into the
       SLC. SLC-only operations release the line once it is in the write
       queue.
     - 3 + 32 + 5 = 40, or 0 if the engine cannot reach the region
   * - ``B``
     - One back-invalidation ahead. A snoop round to the present clusters,
       then the dirty data is written into the SLC or the write queue.
     - 32 + 5 = 37, or 0 in a private region

The components of ``S``, ``H``, ``Hm`` and ``B`` are the following.

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Component
     - Cycles
     - Derivation
   * - Lookup pipeline
     - 3
     - Filter and SLC tag read, registered SRAM output, compare and write of
       the new state
   * - Snoop round
     - 32
     - The 24-cycle snoop contract, two cycles through the cluster port in
       each direction, and the four data beats reaching the tracker
   * - DRAM read
     - 46
     - The 40-cycle DRAM limit, plus issuing the AR after lookup and bringing
       the last beat into the tracker
   * - Response
     - 2
     - Tracker to the port's response channel
   * - CompAck
     - 8
     - The CompAck contract. A late CompAck is cut off by its timer.
   * - SLC fill
     - 2
     - Writing the line into the SLC data bank after the response
   * - SLC write of snooped dirty data
     - 5
     - The line reaches the SLC bank or the memory write queue

Short waits for shared resources must fit inside these figures. Examples
are the lookup pipeline when several entries are released in the same
cycle, a busy SLC bank, and a line that is still leaving the SLC data array
as a victim.

The snoop round and CompAck terms hold only while the clusters keep their
contracts. A cluster that breaks one costs every other requester at most its
timeout, because the timer finishes the round or releases the line. The DRAM
term holds only while DRAM keeps its 40-cycle limit.

Why each term appears once
--------------------------

A transaction waits at most ``W(r)`` for its slot, because its owner is
always admitted when eligible at slot start and eligibility for an owned
slot looks only at reserved tracker entries. Pool entries, which
best-effort traffic can exhaust, never decide it.

Each requester keeps at most one transaction per line in flight, and a
transaction that arrives later joins the chain behind ours. So at most
``P(r)`` cluster or IO predecessors, each holding the line for at most
``H``, and at most one maintenance operation (``Hm``) can be ahead of us.

The filter never chooses as its victim a line that has a waiting
transaction, so at most one back-invalidation can be placed ahead of us.
Such a victim always exists. A line with a waiting transaction holds at
least two tracker entries, so eight such lines in one set would need 17
entries and there are 16. The back-invalidation that our own transaction
starts runs beside it and does not delay our response.

Clean to physical storage releases its line once the line is in the memory
write queue. Only its own requester waits for the DRAM write response, so
it never adds write-queue time to anyone else's bound.

Bounds under the reset table
----------------------------

The reset table gives cluster ``c`` slots 2c, 2c+8, 2c+16 and 2c+24. AXI
ports 0 to 2 get four evenly spaced slots, but AXI port 3 loses slot 31 to
the maintenance engine, so its longest gap is 16 slots. The engine owns only
slot 31.

.. list-table::
   :header-rows: 1
   :widths: 40 8 8 8 8 8 8 12

   * - Case
     - W
     - A
     - P x H
     - Hm
     - B
     - S
     - Bound
   * - Cluster, time-critical region of the four clusters and the engine
     - 64
     - 2
     - 3 x 61
     - 40
     - 37
     - 51
     - 377
   * - AXI port 0 to 2, shareable region of the four clusters, the port and
       the engine
     - 64
     - 2
     - 4 x 61
     - 40
     - 37
     - 51
     - 438
   * - AXI port 3, same region
     - 128
     - 2
     - 4 x 61
     - 40
     - 37
     - 51
     - 502
   * - AXI port 0 to 2, private region of the port and the engine
     - 64
     - 2
     - 0
     - 40
     - 0
     - 51
     - 157
   * - Maintenance engine, region of the four clusters and the engine
     - 256
     - 2
     - 4 x 61
     - 0
     - 37
     - 40
     - 579

The requirement for the first case is at most 384 cycles, which leaves 7
cycles of margin. For the engine the service term is its own line operation
(``Hm`` = 40) and no other maintenance operation can be ahead of it. Clean
to physical storage issued by the engine also waits for the writes queued
ahead of it on the single DRAM write ID. That term is not derived yet and
will be added with the maintenance engine.

Across a table swap
-------------------

A swap takes effect at a frame boundary, so a transaction that becomes
eligible in the last frame of the old table can wait from one of its old
slots to its first slot in the new table. While a swap is pending, the slot
wait is the largest of three gaps: the longest gap in the old table, the
longest gap in the new table, and the gap from the last old slot of ``r`` to
its first new slot.

For example, cluster 0 owns slots 0, 8, 16 and 24 in the reset table, and
software swaps to a table that gives it slots 7, 15, 23 and 31. A request
that becomes eligible one cycle after slot 24 started (cycle 193 of the last
old frame) finds no more cluster 0 slots in that frame, and its first new
slot is slot 7 of the next frame, at cycle 256 + 56 = 312. It waits 119
cycles, so across the swap ``W`` is 8 x (32 - 24 + 7) = 120 instead of 64,
and the bound for the first case above becomes 433.

A requester that owns no slot in the new table has no bound under it. Its
transactions are admitted only in reclaimed slots.

Programming the bound registers
-------------------------------

The monitors keep, for every requester, the largest latency seen
(``MAX_LATENCY``), a bound (``BOUND``) and the number of transactions over
it (``OVER_COUNT``). The register map and the exact definition of the
measured latency are in the interface specification (Register map,
Measured latency).

Software computes ``BOUND[r]`` from the formula for every requester that
owns slots.

1. Take ``W(r)`` from the active table.
2. Over the regions that ``r`` can reach, take the largest count of other
   clusters and AXI ports in a host mask as ``P(r)``.
3. Add ``Hm`` if the engine is in one of those host masks, and ``B`` if one
   of those regions is shareable.

Before setting ``SWAP``, software raises each ``BOUND[r]`` to its value
across the swap. After ``STATUS.swap_pending`` clears, it keeps that value
until every transaction that became eligible before the swap has
completed, which takes no longer than the bound across the swap itself.
Two frames are enough for every case above. It then writes the new table's
value.

Measuring at the pins
---------------------

Eligibility is not visible at the pins. Until the monitors exist, the
latency test measures at the ports and starts the count at the latest of
these cycles:

* the cycle the request is complete at the port, plus ``E`` = 2 cycles for
  the port to decode and queue it (for a write, the later of the request
  and its last data beat, and for an AXI read, the AR handshake)
* the last response beat of every earlier transaction of the same
  requester
* for a cluster, 46 cycles after the last response beat of its second most
  recent earlier transaction, and for an AXI port, 46 cycles after that of
  its most recent one, because an entry can stay busy that long after its
  response (waiting for CompAck, a back-invalidation or a DRAM read whose
  data a snoop already supplied)

The count ends at the last response beat at the pins. The testbench keeps
``io_r_ready_i`` and ``io_b_ready_i`` high and grants the clusters enough
response and data credits. A transaction measured this way has a latency of
at most ``L(r)``, because the start is never before its eligibility. ``E``
and the 46-cycle retire allowance are design targets like the terms above.

Measured results
----------------

Every figure below was measured by ``make test`` with the seed of the test's
list line, at the pins as described above. Random traffic seldom lines up
the worst case, so these maxima show that the bounds hold in the runs and
catch large regressions. They do not replace the derivation.

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Test
     - Requester
     - Maximum (cycles)
     - Bound (cycles)
   * - ``test_latency_random``
     - clusters 0, 1, 2, 3
     - 77, 92, 95, 90
     - 377
   * - ``test_dr11_table_swap``
     - cluster 0 across the swap
     - 105
     - 433
   * - ``test_pool_random``
     - pool AXI ports 0 to 6
     - 123
     - 544
   * - ``test_pool_random``
     - pool AXI port 7
     - 181
     - 608

The pool bounds follow the same formula with no back-invalidation term and
no maintenance term (the engine is in no host mask in that test), seven
other ports that can reach a line (``P`` = 7), and a slot wait of 64 cycles,
or 128 for port 7, whose fourth slot goes to maintenance in the pool reset
table.

One term has been timed alone. For a read that misses the SLC with nothing
else in flight, the tracker issues the DRAM read 4 cycles after lookup and
sends the last beat 6 cycles after the last DRAM beat, which at the 40-cycle
DRAM limit gives 50 cycles from lookup, against ``S`` = 51. The tracker
sends read data once the whole line is in, which costs about 3 cycles over
forwarding beat by beat.

