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

Each term is checked on its own in every simulation. Every tracker entry
counts the cycles of the terms it lives through and asserts the figures of
the tables below (``slh_tracker_entry_terms``), and admission to release is
asserted in the tracker chains. The figures follow the snoop and CompAck
contracts programmed in ``SNOOP_TIMEOUT`` and ``COMPACK_TIMEOUT``. A term is
not checked for a transaction that saw its contract broken (a late snoop, a
late CompAck or a DRAM error). The tests also compare whole latencies with
the bounds, and the results are in the last section.

Terms
-----

.. list-table::
   :header-rows: 1
   :widths: 12 58 30

   * - Term
     - Meaning
     - Value (cycles)
   * - ``W(r)``
     - Longest wait from eligibility to the first cycle of the next slot
       that ``r`` owns, wrapping around the frame. A transaction that
       becomes eligible one cycle after its slot started waits for the next
       one.
     - 8 times the gap in slots, minus 1. 63 for a cluster under the reset
       table.
   * - ``A``
     - Admission (the slot's first cycle) to release. The scheduler
       registers its choice, the region lookup takes one registered cycle
       and the tracker's line compare one more.
     - 3
   * - ``S``
     - Service, from release to the cycle the last response beat leaves
       the home. The snoop round and the DRAM read run in parallel, so only
       the longer of the two counts.
     - 3 + max(32, 46) + 2 = 51
   * - ``H``
     - Time one cluster or IO predecessor holds the line, from its release
       to the release of the next transaction on the line. It ends when the
       last response beat has left, CompAck is in and the SLC write is done.
     - S + 8 + 4 = 63
   * - ``P(r)``
     - Number of other clusters and AXI ports that can reach the line,
       counted from the host mask of its region.
     - 3 for a cluster in a region of the four clusters
   * - ``Hm``
     - One maintenance line operation ahead, when the engine is in the host
       mask. Lookup and snoop round, then the dirty line is written into the
       SLC. SLC-only operations release the line once it is in the write
       queue. A clean to physical storage writes its dirty line into the
       SLC and into the write queue in the same cycles, so the copy adds
       nothing.
     - 3 + 32 + 5 = 40, or 0 if the engine cannot reach the region
   * - ``B``
     - One back-invalidation ahead, from its release to the release of the
       transaction behind it. A snoop round to the present clusters, then
       the dirty data is written into the SLC or the write queue.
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
     - 8 + 4
     - The CompAck contract, counted from the last response beat on the
       pins, which is one cycle after it leaves the home. The port registers
       CompAck, the entry finishes with the line in the next cycle, and the
       next entry on the line is released in the first cycle without the
       claim. A late CompAck is cut off by its timer. The SLC fill of a read
       runs in the same cycles.
   * - SLC write of snooped dirty data
     - 5
     - The line reaches the SLC bank or the memory write queue

Waits after admission
---------------------

Every wait that a transaction can meet after admission is either one of
the terms or part of one. The table lists each wait, where it is counted
and how far the RTL is from its figure. A wait marked open is not yet
inside the figures in the worst case, so the bound is not yet proven for
the traffic that causes it. The figures in the last column are worst cases
of the arbiters as built (round-robin over every entry), not measurements.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Wait
     - Counted in
     - Derivation and status
   * - Hand-over on a chain
     - ``H``, ``B``
     - The next entry is released in the first cycle after a claim ends,
       so a hand-over adds no cycle beyond the hold terms.
   * - Port buffer read of write data
     - ``S``
     - One shared read port, round-robin over 16 entries. 1 cycle alone,
       up to 16 when every entry asks in the same cycle. Open.
   * - Lookup arbitration
     - ``S`` (lookup)
     - The pipeline takes one request per cycle, round-robin over 16
       entries. A release alone enters in the next cycle. When many entries
       are released in the same cycle, as after a back-invalidation that
       several chains wait for, the last one waits up to 15 cycles. Open.
   * - Snoop round issue slot
     - ``S`` (snoop round)
     - One round per cycle, round-robin over 32 own and back-invalidation
       rounds. Up to 31 cycles when every entry opens both rounds in the
       same cycle. Open.
   * - SLC bank
     - ``S`` (SLC read), ``H`` (SLC fill)
     - One access per cycle, round-robin over 16 entries, and a victim read
       stalls while the victim buffer is full. Open.
   * - Victim in the SLC victim buffer
     - ``S`` (DRAM read)
     - A read of a line that is on its way from the SLC to the write queue
       waits until the line is in the queue and is then answered from it.
       The two read stages and the four buffer slots move one line per
       cycle while the queue has room, so the wait is at most 6 cycles,
       plus the return path below. This fits in the 46 cycles of the DRAM
       read. The queue drains one line per 4 cycles, as fast as the slot
       budget of two line writes per 8 cycles fills it, and no write waits
       for a read, so it has room unless writes arrive in a burst of more
       than about 21 lines beyond the 11 that wait for their B at the
       budget.
   * - Write queued for the line
     - Nothing
     - The write queue holds whole lines only. A partial IO write merges
       its bytes into the line in its tracker entry first, and a clean to
       physical storage with nothing dirty queues a persist token, which is
       no write. So a read of a queued line is answered from the queue and
       never waits for a DRAM write response.
   * - Write queue ahead of a clean to physical storage
     - ``Wp``, for its own requester
     - The clean completes in the cycle after every write queued ahead of
       it has its B. The queue holds at most 32 lines, no write waits for a
       read, AW runs at most one line ahead of the W burst in progress, and
       W takes 4 cycles per line, so the last B comes within 4 x 32 + 40
       cycles. Completions leave one per cycle, and at most 11 other cleans
       (one per other entry that can hold a cluster or engine transaction)
       can complete ahead. ``Wp`` = 128 + 40 + 1 + 11 = 180 cycles. Nobody
       else waits for it, because the line is handed on once the copy or
       token is queued.
   * - DRAM read address issue
     - ``S`` (DRAM read)
     - The memory port offers one AR at a time. Time-critical reads go
       first, round-robin among themselves, then the others. DRAM takes an
       AR within one cycle of ARVALID (its acceptance rule), and every
       entry has at most one read, so an AR occupies the channel for at
       most 2 cycles. A time-critical read waits at most 2 cycles for each
       other time-critical entry and 1 cycle for an AR already offered,
       2U - 1 cycles with U time-critical entries in all. A best-effort
       read can also be passed by reads that arrive while it waits, one
       per entry admitted meanwhile, which is one per 8-cycle slot. Its
       wait W satisfies W <= 2 (16 + W / 8), so it is at most 43 cycles.
   * - Return path from the write queue
     - ``S`` (DRAM read)
     - The queue returns a whole line to the tracker in one cycle on a path
       of its own, so DRAM read data is never held back. Reads waiting for
       that path go lowest entry first, one per cycle, so a read waits at
       most 15 cycles when every other entry hits the queue at once. A read
       answered from the queue therefore has its line within 1 + 15 + 6
       cycles of its lookup answer, inside the 46 of the DRAM read.
   * - Response and data channel of the requester
     - ``S`` (response)
     - One response and one line at a time per port, round-robin over the
       entries of the requester. A cluster can hold five entries (two of
       its own and the pool), so a line can wait for four others, 16
       cycles. Open.

With the figures above the reset case of a cluster comes to 383 cycles,
one under the target, so any open wait that reaches its worst case can
break the target. The directed worst case reaches ``S`` = 49 and ``H`` = 61,
which leaves 8 cycles for those waits in that case.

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
     - 63
     - 3
     - 3 x 63
     - 40
     - 37
     - 51
     - 383
   * - AXI port 0 to 2, shareable region of the four clusters, the port and
       the engine
     - 63
     - 3
     - 4 x 63
     - 40
     - 37
     - 51
     - 446
   * - AXI port 3, same region
     - 127
     - 3
     - 4 x 63
     - 40
     - 37
     - 51
     - 510
   * - AXI port 0 to 2, private region of the port and the engine
     - 63
     - 3
     - 0
     - 40
     - 0
     - 51
     - 157
   * - Maintenance engine, region of the four clusters and the engine
     - 255
     - 3
     - 4 x 63
     - 0
     - 37
     - 40
     - 587

The requirement for the first case is at most 384 cycles, which leaves 1
cycle of margin for the open waits above. The table leaves out ``Wp``. It
holds only while nobody issues clean to physical storage to the region,
because a read that meets the write such an operation queues waits up to
``Wp`` = 104 cycles more (design review LT-3). For the engine the service term is its own line operation
(``Hm`` = 40) and no other maintenance operation can be ahead of it. A clean
to physical storage, from a cluster or from the engine, adds ``Wp`` to the
bound of its own requester.

``Hm`` is the longest that one engine line operation holds its line. A
by-address operation runs the lookup (3), at most one snoop round to the
present clusters (32), and writes any dirty snoop data into the SLC or the
write queue (5). An SLC clean reads the SLC line instead of snooping and
finishes with the line once the copy is in the write queue. We expect that
to fit in the same 40 cycles, but it has not been measured on its own. Clean to physical storage also finishes with its line
at the write queue. Its own completion, and so the engine's latency for it,
further waits for the DRAM write response behind every write queued ahead
of it on the single write ID. That wait depends on the write queue's
occupancy and is not part of the 587-cycle figure. One-line commands of
clean to PoC and of clean and invalidate are measured against 587 by ``make
test`` (``test_maint_latency``), from the start write to the completion
interrupt, under cluster traffic. The other operations are not measured
against it yet.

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
cycles, so across the swap ``W`` is 8 x (32 - 24 + 7) - 1 = 119 instead of
63, and the bound for the first case above becomes 439.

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
4. Add ``Wp`` if any requester that reaches those regions issues clean to
   physical storage, or if an AXI port can write one of them partially.

Before setting ``SWAP``, software raises each ``BOUND[r]`` to its value
across the swap. After ``STATUS.swap_pending`` clears, it keeps that value
until every transaction that became eligible before the swap has
completed, which takes no longer than the bound across the swap itself.
Two frames are enough for every case above. It then writes the new table's
value.

AXI bursts
----------

An AXI port sends each burst to the tracker as pieces, one per run of beats
in one line, and every bound above is the bound of one piece. The monitors
count pieces too, so ``MAX_LATENCY`` and ``OVER_COUNT`` of an AXI port are
per piece. A burst of ``N`` pieces is bounded by chaining its pieces. The
next piece is eligible at most 46 cycles (the retire allowance in
`Measuring at the pins`_) after the last response beat of the one before,
because that is when the port's reserved entry is free again. With the
other direction of the port idle, the last response beat of the burst comes
at most

.. code-block:: text

   T(N) = N * L(r) + (N - 1) * 46

cycles after its first piece became eligible. While the port also has
pieces of the other direction to offer, it alternates, so up to ``N - 1``
pieces of that direction can come between ours and the bound is
``T(2N - 1)``. For a read, the R beats of the last piece follow at one per
cycle when the master keeps ``io_r_ready_i`` high.

For example, AXI port 0 in a private region has ``L`` = 157. A 256-beat
INCR read of 16-byte beats is 64 pieces, so its last line reaches the port
at most 64 x 157 + 63 x 46 = 12,946 cycles after its first piece became
eligible, and its four R beats follow at one per cycle.

Measuring at the pins
---------------------

The monitors measure from eligibility to the cycle the last response beat
leaves the home, as the interface specification defines (Measured latency).
A testbench can bound each transaction from the pins, with the cycle
offsets of the interface specification (Measured latency). The start is
never before the request is complete at the port plus 3 cycles for a
cluster request, 2 after the last write-back data beat, 3 after an AXI AR
handshake and 2 after the last W beat of an AXI write piece. The end is the last response beat on the
pins.
For a stricter start the latency tests also take the latest of these
cycles:

* the last response beat of every earlier transaction of the same
  requester
* for a cluster, 46 cycles after the last response beat of its second most
  recent earlier transaction, and for an AXI port, 46 cycles after that of
  its most recent one, because an entry can stay busy that long after its
  response (waiting for CompAck, a back-invalidation or a DRAM read whose
  data a snoop already supplied)

The testbench keeps ``io_r_ready_i`` and ``io_b_ready_i`` high and grants
the clusters enough response and data credits. A transaction measured this
way has a latency of at most ``L(r)``, because the start is never before its
eligibility. The 46-cycle retire allowance is a design figure like the terms
above.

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
   * - ``test_latency_worst_case``
     - cluster 0, the directed worst case
     - 266
     - 383
   * - ``test_latency_worst_case_axi``
     - AXI port 0, the directed worst case
     - 321
     - 446
   * - ``test_latency_random`` and its two seeds
     - clusters 0 to 3
     - 100
     - 383
   * - ``test_latency_random`` and its two seeds
     - AXI ports 0 to 2, port 3
     - 118, 178
     - 635, 699
   * - ``test_mixed_random`` and its two seeds
     - clusters 0 to 3
     - 149
     - 739
   * - ``test_dr11_table_swap``
     - clusters across the swap
     - 99
     - 439 for cluster 0, 383 for the others
   * - ``test_pool_random`` and its first seed
     - pool AXI ports 0 to 6
     - 122
     - 662
   * - ``test_pool_random`` and its first seed
     - pool AXI port 7
     - 161
     - 726
   * - ``test_maint_latency``
     - maintenance engine, one-line commands other than clean to physical
       storage, from the start write to the done interrupt
     - 285
     - 587

The pool bounds follow the same formula with no back-invalidation term,
seven other ports that can reach a line (``P`` = 7), and a slot wait of 63
cycles, or 127 for port 7, whose fourth slot goes to maintenance in the pool
reset table. The second seed of ``test_pool_random`` is a listed known
issue, because its ``TermS`` check fails.

The term checks give the largest terms seen. In ``test_latency_worst_case``
(snoops answered in the contract's last cycle, DRAM reads at exactly 40
cycles, CompAck at exactly 8) a ReadUnique reaches ``S`` = 49 and ``H`` =
61, against 51 and 63. In ``test_pool_random_seed2``, where the AXI ports
saturate, an AXI read of the pool build reaches ``S`` = 53, over its
figure of 51. That run waits for shared resources as in the open rows
above, and the test fails on the ``TermS`` assertion.
