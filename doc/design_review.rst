Design review
=============

Before design work started, the plan was handed with the requirements to
reviewers who had no part in it. They worked concrete cases through it and
reported only faults they could show with a failing case. Every fault of
the first table is fixed in the design and in the interface specification.
The later tables have open rows, which the README lists as known issues.
The last column names the test that covers a row, and every test named
here is in the regression list run by ``make test``.

Findings on the plan
--------------------

.. list-table::
   :header-rows: 1
   :widths: 7 37 9 29 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Cluster A writes back L (UD, value v1) and answers a SnpShared that
       crosses it without data. The port attached v1 and cancelled the
       write-back, so the reader got a clean copy and v1 never reached the
       SLC.
     - high
     - Only SnpUnique and SnpCleanInvalid supersede a buffered write-back.
       SnpShared gets a copy and the write-back still writes the SLC.
     - ``test_dr01_snpshared_vs_writeback``
   * - DR-2
     - B's ReadUnique supersedes A's write-back of L and B becomes owner.
       A's stale write-back is admitted later and clears the owner, so a
       following ReadShared skips B and reads old data while B holds UD.
     - high
     - WriteBackFull and Evict clear the owner only when the requester is
       the owner. A superseded write-back changes no filter state.
     - ``test_dr02_superseded_writeback``
   * - DR-3
     - WriteCleanFull cleared the owner while the writer kept UC. Its later
       silent store to UD was never snooped, and another cluster read old
       SLC data as SC.
     - high
     - WriteCleanFull leaves the filter unchanged.
     - ``test_dr03_writeclean_keeps_owner``
   * - DR-4
     - Write-back lines used up the port's data credits, so a snooped
       cluster could not return its snoop data. The contract timer expired
       and the dirty line was lost.
     - high
     - Snoop data takes no credit. The home always accepts it, because every
       round has its destination reserved.
     - ``test_dr04_snoop_data_no_credit``
   * - DR-5
     - A CleanUnique hits L in SLC way w and still owes w the dirty data of
       its snoop. A fill in the same set picks w as victim, and the late
       data corrupts the new line or is lost.
     - high
     - A way is pinned from the lookup of every entry that will read or
       write it until that entry is done with the line, and a pinned way is
       never a victim.
     - ``test_dr05_pinned_way``
   * - DR-6
     - A CleanUnique whose requester has lost its copy becomes a ReadUnique
       at lookup and must return four data beats that had no room reserved.
     - medium
     - A CleanUnique reserves one response and one data credit before it
       can be admitted.
     - ``test_dr06_cleanunique_reserve``
   * - DR-7
     - E2 (ReadUnique of V) is released one cycle behind E1, whose
       allocation evicts V from the filter. The back-invalidation was placed
       behind E2, so E2 missed cluster 1's UD copy and was granted UC.
     - high
     - The back-invalidation goes behind the last entry on V that has passed
       lookup. An entry on V still in the lookup pipeline is sent back to
       wait behind it, and one still waiting for its lookup grant withdraws
       its request.
     - ``test_dr07_backinval_in_pipeline``,
       ``test_held_lookup_filter_victim``
   * - DR-8
     - A cluster misses the snoop contract. The requester got old DRAM data
       as UC while the late cluster still held UD. An answer that never came
       blocked its snoop identifier and tracker entry for good, and a
       missing CompAck held the line for ever.
     - high
     - A timed-out round gives an error with no data or unique grant, and
       the filter keeps the late cluster present and owner. Quarantine is
       per cluster and identifier, and a round that needs a quarantined
       pair times out at once. CompAck has a 2-cycle contract and a timer.
     - ``test_dr08_snoop_timeout``
   * - DR-9
     - A DRAM read error left the filled SLC way valid, so a later read hit
       the bad data with a normal response. A write error on a dirty victim
       lost the only copy without a trace.
     - high
     - A read error invalidates the filled way before the line is released.
       Cluster responses carry an error field. Write errors are logged with
       their address and raise the interrupt.
     - ``test_dr09_dram_errors``
   * - DR-10
     - The block is reset while a DRAM write burst is half sent. The
       controller, not reset, takes the next burst's beats as the rest of
       the old one and every later write is shifted. Cluster credits are
       counted twice the same way.
     - high
     - ``rst_ni`` resets every interface, and the DRAM controller, the AXI
       masters and the clusters must be reset with it.
     - ``test_dr10_reset_mid_traffic``
   * - DR-11
     - A swap from the reset table to one that gives cluster 0 slots 7, 15,
       23 and 31 makes a request wait 119 cycles for its first new slot,
       more than either table's 64.
     - medium
     - Across a swap the slot wait is the longest gap from an old slot to
       the first new slot, and software programs the bound registers from
       it.
     - ``test_dr11_table_swap``
   * - DR-12
     - The sum counted admission to release twice, and with the maintenance
       engine able to reach every region the default case came to 386 to
       388 cycles.
     - high
     - The sum is corrected. A maintenance line operation has its own hold
       time (Hm), and SLC-only operations release the line once it is in
       the write queue. The default case was 377 cycles, and is 383 since
       the exact terms of LT-1.
     - ``test_latency_random``
   * - DR-13
     - Clean to physical storage held its line through the DRAM write and
       its response, behind every write queued on the single write ID, so
       three such predecessors gave 403 to 410 cycles.
     - high
     - It releases the line once the line is in the write queue. Only its
       own requester waits for the write response.
     - ``test_rv4_persist_pending_write``
   * - DR-14
     - The line hold time depended on CompAck, which had no contract, so a
       slow CompAck stretched every chain and a missing one hung it.
     - high
     - CompAck must be on the pins within 2 cycles of the last response
       beat (``COMPACK_TIMEOUT``, reset 2). A timer enforces it, and the
       contract and the 3 cycles of the CompAck path are part of ``H``.
     - ``test_dr14_compack_timeout``, ``test_latency_random``
   * - DR-15
     - With "any way" as the last victim choice, one line could be
       back-invalidated again and again while its chain waited, meeting up
       to four back-invalidations (439 cycles).
     - medium
     - The victim is never a line with a waiting entry. Such a way always
       exists, since eight of them would need 17 entries. Each transaction
       meets at most one back-invalidation.
     - ``test_dr15_victim_not_waiting``
   * - DR-16
     - Pool entries decided eligibility for an owned slot. Backlogged AXI
       ports took the pool in reclaimed slots, and a cluster that was
       eligible at cycle 9 was no longer eligible at its own slot.
     - medium
     - Eligibility for an owned slot looks at reserved entries only. The
       pool serves reclaimed slots.
     - ``test_dr16_owned_slot_reserved``

Findings on the revised plan
----------------------------

A second pass over the revised plan found five more cases. The rules below
are part of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 7 30 9 34 20

   * - ID
     - Failing case
     - Severity
     - Rule adopted
     - Covered by
   * - RV-1
     - Cluster 0 holds X as UD. A SnpUnique for cluster 1's ReadUnique
       passes port 0 in the same cycle as cluster 0 sends WriteBackFull X,
       so the port buffer does not hold X yet. Cluster 0 answers without
       data, the port attaches nothing, and cluster 1 gets old SLC or DRAM
       data. The answer can also overtake the four write-back beats.
     - high
     - The port checks for a write-back of the line when the snoop answer
       arrives, not when the snoop passes. An answer without data to
       SnpUnique or SnpCleanInvalid that meets a write-back, even one whose
       beats are still arriving, waits for all four beats and then carries
       them as dirty data. The cluster sends the write-back request no later
       than that answer.
     - ``test_rv1_wire_crossing``
   * - RV-2
     - Cluster 0 holds X as SD with a CleanUnique waiting. Cluster 1's
       CleanShared invalidates cluster 0 but leaves its presence bit, so the
       CleanUnique is granted without data for a line cluster 0 no longer
       has. A requester that holds X as UC and sends CleanShared loses its
       owner record, and its later silent store is never snooped.
     - high
     - Clean operations are issued only from I or SC, and CleanInvalid and
       MakeInvalid only from I. The owner, if it is not the requester, is
       sent SnpCleanInvalid, and every invalidated cluster loses its
       presence bit.
     - ``test_rv2_clean_presence``
   * - RV-3
     - Cluster 1 holds X as UD with a value others have read. Cluster 0's
       MakeUnique invalidates cluster 1 and drops its dirty data, so until
       cluster 0 stores, a ReadShared from cluster 2 gets the older SLC or
       DRAM value (a CoRR violation). An unwritten UCE line evicted by
       cluster 0 loses the value the same way.
     - high
     - Dirty data returned to a MakeUnique is written into the SLC. A
       cluster that holds SD or UD never issues MakeUnique.
     - ``test_rv3_makeunique_dirty``
   * - RV-4
     - X is dirty in the SLC only. A fill evicts it, and its data waits in
       the memory write queue for the DRAM write response. A clean to
       physical storage of X finds no owner and an SLC miss, has nothing to
       write and answers at once, before DRAM holds the data.
     - medium
     - With nothing dirty to copy, clean to physical storage queues a
       persist token, which answers after the B of the youngest write of
       its line queued before it. That write answers after every older
       write of the line, which DRAM applies in order.
     - ``test_rv4_persist_queued_write``, ``test_rv4_persist_pending_write``
   * - RV-5
     - Cluster 1 holds X as SD and cluster 2 as SC. Cluster 0's ReadUnique
       gets cluster 1's dirty data in time but cluster 2 is late. The
       requester gets an error, the dirty data is dropped, and the filter
       names cluster 2 as owner. A CleanUnique from cluster 1 in the same
       situation leaves cluster 1 with its dirty line while the filter
       names cluster 2.
     - high
     - Dirty data received in time is written into the SLC or the write
       queue before the line is released. The filter keeps the late cluster
       present, and a requester that was owner stays owner.
     - ``test_rv5_timeout_keeps_dirty``

Findings of the latency term checks
-----------------------------------

The per-entry term checks (``slh_tracker_entry_terms``) compare every term
of the latency bound with its figure in every test. They found the cases
below. A row without a fix is open and listed as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 7 37 9 29 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LT-1
     - Four clusters ReadUnique one line in turn. Each snoop is answered in
       the contract's last cycle, DRAM answers at 40 cycles and CompAck
       comes 8 cycles after the last beat. A predecessor holds the line 62
       cycles from its release to the next release, over ``H`` = 61,
       because the next entry was released one cycle after the claim ended
       and ``H`` had no cycles for the CompAck path through the port.
     - medium
     - The next entry is released in the first cycle without the claim.
       ``H`` counts 4 cycles after the CompAck contract, so it is 63, and
       ``W`` and ``A`` are stated exactly (63 and 3). The reset case of a
       cluster is 383 cycles.
     - ``test_latency_worst_case``
   * - LT-2
     - Every AXI port saturated and every DRAM read at 40 cycles. A
       cluster ReadShared gets its DRAM data up to 55 cycles after its
       release, because its AR waits behind reads of lower entries and DRAM
       read data is held while the write queue serves reads, and takes
       ``S`` = 59 cycles, over its figure of 51. An AXI read of the pool
       build takes 53.
     - high
     - The memory port issues ARs round-robin instead of lowest entry
       first, which let reads of low entries hold back a high one without
       limit. The other waits after release are not yet inside the figures
       (Latency bound, Waits after admission).
     - ``test_latency_io``, ``test_pool_random_seed2``
   * - LT-3
     - A cluster cleans line L to physical storage with nothing dirty, so a
       write with no strobes is queued behind up to 15 other writes.
       Another cluster's read of L misses the SLC and waits in the memory
       port for that write's response, up to 104 cycles beyond ``S``.
     - high
     - None yet. The wait is its own term ``Wp``, which the reset case of
       a cluster cannot absorb.
     - ``test_latency_clean_physical``

Review of the changed latency plan
----------------------------------

The term checks led to a changed plan for the latency bound: the exact
terms above, round-robin DRAM read address issue, and proposals for the
memory port (a no-strobe write as a barrier, a merge of queued partial
writes over a DRAM read, a second write ID for clean to physical storage)
and for time-critical priority on the shared ports. A reviewer who had no
part in it worked cases through the plan without reading the RTL. The rows
below give the fixes as built in the revised plan of the next section.

.. list-table::
   :header-rows: 1
   :widths: 7 37 9 29 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV2-1
     - The engine cleans line L to physical storage while a cluster holds
       it UD. After the lookup, the snoop round and the SLC write (40), the
       SLC line must still be read back for the write queue, so ``Hm`` is
       at least 43 and the reset case of a cluster at least 386.
     - high
     - Fixed. The entry sends the snoop line to the SLC and to the write
       queue from its own buffer, with two grants taken in either order,
       and keeps the line until both are done. Nothing is read back.
     - ``test_trk_persist_sources``, and the ``Hm`` check in every test
   * - RV2-2
     - L is evicted from the SLC in cycle c, and a clean to physical
       storage of L looks up in c+1, finds nothing dirty and queues its
       write before the victim data reaches the queue, so it completes
       while DRAM holds old data.
     - high
     - Fixed. A persist token waits at the queue input while a victim of
       its line is in the read stages or the victim buffer, as writes do,
       so it counts the victim among the writes ahead of it.
     - ``test_mem_persist`` (``test_mem_persist_behind_victim``),
       ``memory_random``
   * - RV2-3
     - A barrier completes after an older write of its line got SLVERR, so
       the clean to physical storage is answered without error.
     - medium
     - Fixed. Each token keeps an error flag that a failed B of an older
       write of its line sets, and the clean answers ``ErrData``.
     - ``test_mem_persist`` (``test_mem_persist_write_error``),
       ``memory_ordering``, the memory port proof
   * - RV2-4
     - A barrier behind 15 queued writes waits 100 cycles, so a cluster
       that cleans to physical storage stays near 383 + 100, also with a
       second write ID, and AXI has no write interleaving across IDs.
     - high
     - The wait stays, as the term ``Wp`` of the clean's own bound, and no
       other transaction waits for it. A token takes no queue slot and
       issues nothing, and no read waits for a write any more. With the
       persist write ID the clean no longer waits behind the queue, and
       ``Wp`` is 150.
     - ``test_mem_persist`` (``test_mem_persist_behind_queue``),
       ``test_latency_clean_physical``, ``TermSWp`` in every test
   * - RV2-5
     - A merge read holds a partial write's AW for up to 40 cycles, and the
       in-order queue then backs up by about 10 lines under the slot
       budget and overflows its 16 lines.
     - high
     - Fixed without reordering. No write waits for a read: a line that
       enters the queue answers every read of it that has not offered its
       AR, and a read already at DRAM has lost its line, so its data is
       dropped. The queue holds 32 lines.
     - ``memory_ordering`` (``write_behind_read``), the memory port proof
   * - RV2-6
     - Two reads that need the single merge buffer in adjacent cycles. The
       second waits up to 46 cycles plus the merge, far over ``S``.
     - medium
     - Fixed. There is no merge buffer. A partial write merges in its
       tracker entry's own line buffer, and its line read goes through the
       same queue compare as any read.
     - ``test_mem_partial`` (``test_mem_partial_over_queue``),
       ``test_latency_io``
   * - RV2-7
     - A read checks a registered "AW offered" flag in the cycle the AW is
       first offered, so it issues its AR with a write of the line
       outstanding, or the AW is withdrawn.
     - medium
     - Fixed. AW has no read-side condition, so it is never withdrawn. A
       read's AR is decided once, from the compare that also serves it from
       the queue, and a line entering the queue takes over the reads of it
       that have not offered their AR.
     - ``test_mem_same_cycle``, the DRAM pin checker and
       ``NoArAfterQueuedWrite`` in every test, the memory port proof
   * - RV2-8
     - With a second write ID, a persist write of L on ID 1 and a later
       victim of L on ID 0 reach DRAM in the wrong order.
     - high
     - The persist write ID came back with the term ``Wp``. A later write
       of the line waits in the queue for the persist write's B and does
       not hold up the lines behind it.
     - ``LineOrderAcrossIds`` in every test, the DRAM pin checkers of
       both testbenches, ``memory_persist_id``
   * - RV2-9
     - A best-effort cluster read evicts a filter entry of a time-critical
       line, and its back-invalidation runs at best-effort priority, so
       ``B`` exceeds 37 under time-critical load.
     - high
     - Every step of a back-invalidation (its round, its SLC lookup and
       its SLC write) and every SLC victim read is urgent in any entry, and
       ``B`` counts those waits.
     - ``TermB`` in every test, ``test_latency_stress``
   * - RV2-10
     - Time-critical first on the write queue issues a newer write of a
       line before an older one, so DRAM keeps the older data.
     - high
     - The write queue stays in order, and the port into it has no
       classes.
     - ``memory_ordering``
   * - RV2-11
     - An AXI port in the host mask of a time-critical region runs there
       as time-critical, so a cluster contends with up to 15 entries.
     - medium
     - Urgent contenders are counted from the host masks of the
       time-critical regions, and every entry checks its terms with the
       counts of the region table in force.
     - term checks in every test, ``test_latency_random``
   * - RV2-12
     - The DRAM contract counts 40 cycles from each read's own ARVALID, so
       a controller that holds ARREADY low delays every read behind the
       one offered, whatever the arbiter.
     - high
     - The DRAM contract has an acceptance rule (interface specification,
       DRAM master), and the address issue wait is counted in ``S``
       (``War``), one offered best-effort address included.
     - The testbench DRAM keeps the rule and its pin checker runs in every
       test

The reviewer also estimated the bound with time-critical priority and
explicit arbitration terms at about 465 cycles in the reset case of a
cluster, and found cuts worth 50 to 76 cycles (forwarding read data beat
by beat, keeping a line's SLC way pinned for a waiting successor, and
releasing the successor at the last response beat). So the 384-cycle
target is not expected to hold with the shared ports as built, and the
plan needs structural changes before the RTL changes.

Review of the revised latency plan
----------------------------------

The revised plan makes every wait after admission a term with a count of
its contenders. The shared resources grant urgent (time-critical) requests
first, a back-invalidation is urgent in every entry, the write queue holds
whole lines and persist tokens so that no read waits for a write, and the
DRAM contract gains an acceptance rule. A reviewer who had no part in it
worked cases through it without reading the RTL.

.. list-table::
   :header-rows: 1
   :widths: 7 37 9 29 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV3-1
     - With the plan's own counts (12 urgent entries, 11 urgent
       back-invalidation rounds) the reset case of a cluster comes to 661
       cycles, or 669 with the waits of RV3-9, far over 384.
     - high
     - None that meets the target. The derived bound is larger still
       (1982, latency bound, Missed target), because the room in the write
       queue and in the victim buffer sits on the hold path. The target
       stays 384 and the gap is a known issue. Time-critical work is kept
       out of the pool entries (cut 1 of the review).
     - ``test_latency_worst_case`` (measured beside the bound), term checks
       in every test
   * - RV3-2
     - A best-effort read evicts a time-critical line from the filter, and
       the back-invalidation's write into the write queue, or an SLC victim
       read a time-critical read waits for, runs at best-effort priority.
     - high
     - Every step of a back-invalidation and every SLC victim read takes
       the class and age of the oldest transaction waiting for it when that
       is ahead of its own, and the victim reads that carry an older key
       count at the SLC port.
     - ``test_victim_buffer_full``, ``test_dr20_victim_read_urgent``,
       ``TermB`` in every test
   * - RV3-3
     - Urgent writes pass a best-effort write at the input of the in-order
       write queue, which then blocks the head behind them.
     - high
     - The port into the write queue has no classes. It is round-robin and
       takes turns with the victim buffer.
     - ``test_latency_write_queue``
   * - RV3-4
     - A partial write of a line whose merge read is still at DRAM holds
       the queue head for up to 37 cycles, and the queue overflows under
       the slot budget.
     - medium
     - No write waits for a read. A read still at DRAM has lost its line,
       so its data is dropped, and the queue holds 32 lines.
     - ``test_mem_same_cycle``, ``memory_ordering``
   * - RV3-5
     - A cluster transaction in a pool entry waits for four other lines on
       its response channel, not the 8 cycles of the plan.
     - medium
     - Response channels stay round-robin over every entry of the
       requester, and ``Wch`` counts four other lines (16 cycles) for
       every cluster entry.
     - ``TermS`` in every test
   * - RV3-6
     - A region rewritten from best-effort to time-critical while a
       best-effort transaction of it is live puts an unbounded predecessor
       ahead of a time-critical one.
     - medium
     - ``REGION_BUSY`` tells software when no transaction admitted under a
       region's old attributes is live, and the interface specification
       gives the procedure (disable, wait, rewrite, enable).
     - ``test_adm_regions``, ``test_tc_admission``
   * - RV3-7
     - Promoting a waiting best-effort request makes an AXI port outside
       every time-critical host mask an uncounted urgent contender.
     - medium
     - No promotion. A best-effort request gets the turn after 8 urgent
       grants in a row, and every urgent wait counts those turns. A bound
       from the urgent load does not hold at the lookup, where urgent work
       alone can fill the pipeline.
     - ``class_arb_unit``. No top-level test reaches the turn.
   * - RV3-8
     - The SLC write and the queue copy of a clean to physical storage
       have separate arbiters, so writing both "in the same cycles" either
       idles the bank or loses the pair again.
     - medium
     - Two independent grants from the entry's own buffer, and the line
       is held until both writes are done. ``Hm`` counts the longer path.
     - ``test_trk_persist_sources``, ``TermHm`` in every test
   * - RV3-9
     - A best-effort AR already offered cannot be withdrawn, the return
       path from the queue has no stated wait, and the two inputs of the
       queue have no stated order.
     - medium
     - The offered AR is counted in ``War``. A queued line returns whole
       in one cycle on its own path, lowest entry first (at most 15
       cycles). The queue inputs take turns.
     - ``test_mem_read_from_queue``, ``memory_random``
   * - RV3-10
     - A partial write merges over DRAM's older copy while a newer whole
       line of it waits in the victim buffer or the queue.
     - low
     - A partial write reads its line through the same compare as any
       read, so it merges over the newest queued or victim line.
     - ``test_mem_partial`` (``test_mem_partial_over_queue``)

Review of the write queue without room waits
--------------------------------------------

The next plan takes the room waits out of the hold paths. The write queue
is sized from the slot budget (two lines per admitted transaction, one
admission per slot, one line drained every 4 cycles) so that it never
refuses a line, the port into it and each requester's response and data
channels become urgent first, and the contenders are counted with
time-critical work only in reserved entries. A reviewer who had no part in
it read the RTL and tried to break it before the change was built.
RV4-9 to RV4-12 were cases that hold: one admission per slot, no other
transaction with three lines, the drain pace within the DRAM rules, and
per-line age order at an urgent-first port.

.. list-table::
   :header-rows: 1
   :widths: 7 37 9 29 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RV4-1
     - A best-effort entry with an open back-invalidation is urgent, so the
       lookup and the write-queue port still see 12 urgent entries and not
       the plan's 9.
     - high
     - The counts are per resource: 12 at the lookup and the write-queue
       port, 9 at the port buffer read and the DRAM read address, 16 at
       the SLC data port.
     - term checks in every test
   * - RV4-2
     - A queue slot held for a waiting return keeps the tail from moving
       while the rest of the queue is free, so the queue refuses lines
       below its size.
     - high
     - Returns of lines that already had their B go first, so a freed
       slot is held only briefly. The size does not count held slots, and
       that rests on simulation, not on a derivation.
     - ``QueueTakesTrackerLine`` and ``QueueTakesVictim`` in every test,
       ``memory_random_deep``
   * - RV4-3
     - A queue behind single-port SRAM gets a bubble per line on W and
       drains slower than the budget fills it.
     - high
     - The line data is in two banks of two-port SRAM, even and odd
       slots, each written on port A and read on port B. The two lines
       taken in one cycle go to neighbouring slots, so writes never meet
       on a port. W sends from a two-line buffer that port B fills one
       burst ahead, with priority over queue returns, and a line pushed
       into an empty queue enters the buffer from its push. W runs back
       to back, and a queue return takes one more cycle and waits for at
       most 8 buffer reads (inside the DRAM read, no term changes).
     - ``WDataReady`` and ``OccupancyWithinBudget`` in every test,
       ``memory_throughput``, ``test_wq_budget_occupancy``,
       ``test_latency_writeback_storm``
   * - RV4-4
     - After a late snoop answer, one transaction can put up to four lines
       into the queue (its victim, the in-time dirty line and the dirty line
       of the back-invalidation that the filter rewrite starts).
     - medium
     - The in-time dirty line goes into the SLC way that the lookup pinned,
       and the rewrite's lookup marks that way dirty, so the victim and the
       rewrite's back-invalidation are the only queue lines. A drop of an
       unused way rides in the same lookup, so the work after settling
       stays within the hold paths (latency bound, Broken contracts). A
       rewrite that the lookup sends back still takes one lookup more than
       counted, and stays open. A withheld CompAck no longer matters,
       because its timer ends the hold where an in-time CompAck would.
     - ``TwoQueueLinesPerTransaction`` in every test, timed out or not,
       ``test_breaker_write_queue``, ``test_breaker_read_unique``
   * - RV4-5
     - A response channel that takes the tracker's urgent mask treats a
       best-effort entry with an open back-invalidation as urgent.
     - medium
     - The channels use the transaction's own class.
     - ``reply_unit``, ``UrgentLineWaitBounded`` in every test
   * - RV4-6
     - A tracker write waits while a victim of its own line is still on its
       way to the queue.
     - medium
     - ``Wq`` counts 6 more cycles for it.
     - cover ``WriteMeetsItsVictim``, term checks in every test
   * - RV4-7
     - ``Wp`` grows with the queue's depth, to 308 cycles at 64 lines.
     - medium
     - The copy of a clean to physical storage goes on a write ID of its
       own and waits only for the DRAM writes of its line, so ``Wp`` no
       longer depends on the queue. It is 150 cycles.
     - ``TermSWp`` in every test, ``memory_persist_id``,
       ``test_mem_persist`` (``test_mem_persist_behind_queue``).
       ``test_maint_latency`` does not yet measure a clean to physical
       storage under load.
   * - RV4-8
     - The plan's estimate of about 780 cycles rests on two errors that
       cancel.
     - low
     - The bound is derived again: 846 cycles for a cluster under the
       reset table, against 384.
     - ``test_latency_worst_case`` (measured beside the bound)

Review of the latency redesign
------------------------------

The bound of the built design was far over the 384-cycle target, so the
architecture was changed: lookups run ahead on a chain, the line passes
from entry to entry, the hand-over no longer waits for SLC writes, the
shared resources serve time-critical work first and then the oldest. A
reviewer who had no part in the change
worked cases through it. The tests named here build each case at the pins
and check every requester's data, the final image and the coherence
order.

.. list-table::
   :header-rows: 1
   :widths: 7 37 9 29 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-17
     - L is in no SLC way. Behind a ReadShared of L wait cluster 2's
       ReadUnique, cluster 1's WriteBackFull of L and an engine clean of L,
       all looked up ahead, and the write-back allocated way w tagged L
       dirty. The ReadUnique's SnpUnique crosses the buffered write-back
       and supersedes it, so w keeps stale bytes tagged as L, or the
       clean's dirty data goes into a way no longer tagged L.
     - high
     - An admitted write-back is never superseded. The crossing snoop
       gets a dirty copy and the write-back still writes. No allocation
       depends on a snoop answer, so the tag state written at lookup is
       final.
     - ``test_dr17_admitted_writeback``
   * - DR-18
     - Cluster 1's ReadUnique passes v0 to cluster 2's ReadShared, which
       looked up with cluster 1 as owner. Cluster 1 stores v1, and its
       answer to the SnpShared carries v1 without dirtiness (or the port
       returns a buffered write-back as clean data). The reader keeps v0.
     - high
     - Data from the successor's own round replaces the passed line. The
       passed line is used only when the round returns none. The same
       holds for the line a back-invalidation takes from the entry ahead.
     - ``test_dr18_round_data_wins``, ``test_back_inval_pass_dirty``
   * - DR-19
     - An entry behind a back-invalidation looks up at once and allocates
       its line again. With six lines of one filter set each held and
       waited on, the sixteenth entry, a cluster read of the set, finds no
       victim.
     - high
     - Lookups run ahead only up to a back-invalidation, and every chain
       entry that does not hold its line counts as waiting. The bound
       gains one lookup.
     - ``test_dr19_full_filter_set``
   * - DR-20
     - A best-effort fill evicts dirty time-critical line L, and cluster
       0's ReadShared of L waits for a victim read that is served after
       every time-critical and older best-effort SLC access.
     - medium
     - An SLC victim read takes the class and age of the oldest entry
       waiting for the victim line when that is ahead of its own entry's, and
       the interference term counts one back-invalidation per older
       transaction and the victim reads that carry an older key.
     - ``test_dr20_victim_read_urgent``, ``test_victim_read_raised``
   * - DR-21
     - The zero-wait sum missed the SLC write and response of a cluster
       CMO and the second lookup of DR-19. A DRAM read error made every
       successor look up again and read DRAM. Clean to physical storage
       waited behind the whole write queue on one write ID.
     - high
     - The figures are corrected. A failed DRAM read passes the line on
       as poisoned, and successors that need its data answer with the
       error. Clean to physical storage gets its own bound term and write
       ID.
     - ``test_dr21_cmo_chain_latency``, ``test_dr21_poisoned_chain``
       (known issue: each read behind the error reads DRAM again), and
       ``test_back_inval_pass_taken_line`` for an error passed through a
       back-invalidation
