Protocol models
===============

We check the coherence protocol with two Murphi models in ``model/``.
``protocol.m`` follows the messages between three clusters and the home for
two lines, and an unexpected message is an error there. ``pipeline.m``
follows the tracker and the lookup pipeline cycle by cycle, with the filter
and SLC tag sets that the pipeline reads in one cycle and writes two cycles
later. Both check ownership, data, order and progress. Every counterexample
they produced while we built them is listed below with the rule we adopted
and the directed test it becomes.

Both models follow the chain rules of the built design. An entry looks up
after the entry ahead of it has handed the line over, which happens when the
last response beat has left and the CompAck is in. At the hand-over the
entry passes the newest value of the line it holds to the entry behind, and
that entry reads neither the SLC nor DRAM for the line. Any data that its
own snoop round returns replaces the passed line.

``make model`` runs both. It turns each model into C with rumur (the Debian
package ``rumur``) for ``MODEL_THREADS`` threads (2 unless set), compiles it
with ``gcc -O3 -mcx16`` and runs the checker with a limit of five minutes.
The checker exits with 1 on any error, including a ``cover`` that is never
reached.

Rumur is run with ``--pack-state off``, ``--scalarset-schedules off`` and a
64 MB initial state set (``MODEL_RUMUR_FLAGS``). Together with ``-O3`` this
took the CPU time of a bounded run of ``pipeline.m`` from 6.2 s to 3.3 s,
with the same states and rules. The options change no result, but a
counterexample trace then shows clusters, lines and entries under permuted
names, so set ``MODEL_RUMUR_FLAGS`` empty to read one. The checker's output
is line buffered, so a run stopped by the limit still leaves its last
progress report in the log.

.. list-table:: Results on 2 threads of the shared 8-core machine
   :header-rows: 1

   * - Model
     - Configuration
     - Run
     - States
     - Rules fired
     - Time
     - Result
   * - ``protocol.m``
     - 3 clusters, 2 lines, 1 filter entry, 2 requests in flight, every request
     - 1
     - more than 2,030,000
     - more than 4,115,000
     - stopped, last report at 429 s
     - no error, not finished
   * - ``protocol.m``
     - as above, without WriteCleanFull and CleanShared
     - 1
     - more than 3,630,000
     - more than 8,800,000
     - stopped, last report at 358 s
     - no error, not finished
   * - ``protocol.m``
     - as above, also without MakeUnique
     - 1
     - more than 3,260,000
     - more than 8,490,000
     - stopped, last report at 275 s
     - no error, not finished
   * - ``protocol.m``
     - as above, also without Evict (``make model``)
     - 1
     - more than 2,040,000
     - more than 5,000,000
     - stopped by a 900 s limit, last report at 832 s
     - no error, not finished
   * - ``protocol.m``
     - the same, by ``make model``
     - 2
     - more than 2,450,000
     - more than 6,420,000
     - stopped by the limit, last report at 289 s
     - no error, not finished
   * - ``pipeline.m``
     - 3 tracker entries, 3 lines, 2 clusters, 2 filter ways, 2 SLC ways, admission in any cycle
     - 1
     - more than 820,000
     - more than 1,135,000
     - stopped, last report at 260 s
     - no error, not finished
   * - ``pipeline.m``
     - as above, admission at most every second cycle (``make model``)
     - 1
     - 3,063,512
     - 10,258,850
     - 302 s
     - no error, every cover met, over the limit
   * - ``pipeline.m``
     - the same, by ``make model``
     - 2
     - more than 1,230,000
     - more than 1,800,000
     - stopped by the limit, last report at 264 s
     - no error, not finished
   * - ``pipeline.m``
     - as above, admission at most every third cycle
     - 1
     - more than 1,230,000
     - more than 1,804,000
     - stopped, last report at 581 s
     - no error, not finished
   * - ``pipeline.m``
     - admission at most every second cycle, with the faster rumur and gcc
       options, no limit
     - 3
     - 3,063,512
     - 10,258,850
     - 1,398 s (366 s of CPU)
     - no error, every cover met
   * - ``pipeline.m``
     - the same, with dead fields cleared, no limit
     - 1
     - 998,804
     - 3,115,758
     - 425 s (122 s of CPU)
     - no error, every cover met
   * - ``protocol.m``
     - without WriteCleanFull, CleanShared, MakeUnique and Evict, with the
       faster options, no limit
     - 3
     - 2,833,509
     - 15,657,263
     - 822 s (258 s of CPU)
     - no error, every cover met
   * - ``pipeline.m``
     - with dead fields cleared, by ``make model``
     - 2 to 4
     - 998,804
     - 3,115,758
     - 131 s, 69 s and 105 s
     - no error, every cover met, passed
   * - ``protocol.m``
     - without the four requests, by ``make model``
     - 4 to 6
     - 2,833,509
     - 15,657,263
     - 163 s, 169 s and 195 s
     - no error, every cover met, passed

The machine is shared, and its load average moved between about 7 and 30
during the first runs and between 33 and 41 during the three runs without
a limit, so the same run can take three times as long from one hour to the
next. The CPU
time of the checker is the steadier figure. The times above are therefore
only a guide to the margin.

``make model`` passes when the machine is not loaded too heavily. In three
runs after these changes, at load averages between about 9 and 30,
``pipeline.m`` took 69 s to 131 s and ``protocol.m`` 163 s to 195 s. The
same checkers need about 122 s and 258 s of CPU time, so each finishes
within the limit when its two threads get about half a core each or more.
Neither does at a load average near 40, as the runs without a limit above
show.

``protocol.m`` runs in ``make model`` with ReadShared, ReadUnique,
CleanUnique and WriteBackFull only. With every request on, no run has
finished, and the last one had explored more than 2 million states after
429 s. The next cut would be one request in flight beside a
back-invalidation, which loses the two-request races that most of the
counterexamples below need, so we have not taken it.

Message model
-------------

Three clusters share two lines, L0 and L1. Each cluster holds each line in
UD, SD, UC, SC, UCE or I. The home keeps one filter entry (presence vector
and optional owner), so a cluster read that allocates one line evicts the
other line's entry and back-invalidates it. The SLC and DRAM are one value
per line, which we call memory here. The tracker keeps one active
transaction per line and a chain of waiting ones in admission order.

Each cluster has its own channels, ordered within a channel and unordered
between channels: snoops to the cluster, responses and data to the
cluster, snoop responses and CompAck from the cluster, and write-back and
snoop data from the cluster. The port adapter holds the write-back line
buffer. A request without data is admitted as it is sent, because the
admission order between clusters is free anyway. A WriteBackFull or
WriteCleanFull is admitted once its data has reached the buffer. Two
messages of different lines commute at the home, so the model lets a
message overtake any message of another line in its channel and keeps
order only within a line. This removes states and no ordering that can
change an outcome.

The clusters issue ReadShared and ReadUnique from I, CleanUnique from SC
or SD, MakeUnique from I, WriteBackFull and WriteCleanFull from SD or UD,
Evict from UC or SC, and CleanShared from SC. A CleanUnique whose requester
is no longer present is served as a ReadUnique. A clean copy (UC, SC, UCE)
can be dropped without a message, and UC, UCE or UD can be written by a
full-line store, which makes the line UD. The snoop answers follow the
table in the Interface document, section "Snoops and snoop responses".

Data is a flag on every copy of a line that says whether it holds the
latest value. Copies sit in clusters, in the port buffer, in messages, in
the active transaction and in memory. A store sets the writer's flag and
clears every other one, so a stale read, a lost write or a CoRR or CoWW
violation shows up as a cleared flag where the checks below look. Idle
fields are undefined, so that states which differ only in them are one
state.

Line passing works as in the design. When an entry finishes, it offers the
line it holds to the first entry on the chain, which keeps it until its
lookup. A read holds the line it answered with, a write-back that writes
holds the line it wrote, and CleanUnique and the back-invalidation hold the
dirty line their round brought. Otherwise an entry offers the line it was
passed, or nothing. An entry that is offered nothing keeps what it already
has. That case arises when a back-invalidation is placed ahead of an entry
that has been handed a line but has not yet looked up. The back-invalidation
then took no line, and the entry keeps the one it was handed. A
back-invalidation placed behind an active entry takes the line from it at
its hand-over, like any other entry.

A write-back that is admitted and then crossed by an invalidating snoop
(for example the back-invalidation placed ahead of it) writes nothing, as
in the design. It still updates the filter, and it passes on the line it
was handed. A write-back that is crossed while it still waits in its port
is superseded as before.

For example, cluster 0 holds L0 UD and a read of L1 by cluster 1 evicts
L0, while cluster 0's WriteBackFull of L0 is already on the chain. The
back-invalidation goes ahead of it and its SnpCleanInvalid meets the
buffered line, which the port returns as dirty data. The back-invalidation
writes that line to memory and passes it to the write-back, which writes
nothing and hands the same line on to whatever comes next.

The model checks in every state that

* a UD, UC or UCE copy is the only copy, and at most one copy is dirty;
* every copy is present in the filter, or is the target of a snoop still
  open or of a back-invalidation still queued;
* every UD, SD, UC or UCE copy is the recorded owner, or such a target;
* every readable copy holds the latest value;
* memory holds the latest value, or a dirty copy, a live buffered
  write-back, or dirty data in flight does;
* every outstanding request is queued, active or answered, and every
  response the home waits for is on its way.

Any message that its receiver does not expect in its state is an error,
for example a dataless unique grant to a cluster in I or a snoop that
overtakes a grant. The checker also reports a deadlock, a state from which
every rule leads back to the same state. The ``cover`` properties make
sure the run reaches the races this model is for, among them a write-back
superseded by SnpUnique or SnpCleanInvalid, an invalidating snoop that
meets an admitted write-back, a SnpShared that meets a live write-back, a
snoop response held for write data, a back-invalidation that invalidates a
cluster whose CleanUnique is queued, a line handed to a waiting entry, a
back-invalidation holding the line of the entry ahead, a snoop round open
beside a passed line, and an admitted write-back crossed by a
back-invalidation. The two covers of WriteCleanFull and CleanShared are met
at once when those requests are switched off, so they check nothing in the
run of ``make model``.

To stay within five minutes, each cluster has at most one request in
flight and the system at most two. A back-invalidation can still run beside
both. An earlier version of the model with three requests in flight
passed 8 million states without finishing in five minutes. We also ran a
rumur liveness property ("every transaction completes") with one request
in flight, and it passed (227,353 states, 20 s). At two requests in flight
rumur's liveness proof did not finish in five minutes, so the check above
that nothing anyone waits for is lost takes its place.

Line passing made the state space several times larger, so the run of
``make model`` also switches off four requests with the constants
``WRITE_CLEAN``, ``CLEAN_SHARED``, ``MAKE_UNIQUE`` and ``EVICT``. Each can
be switched back on for a run by hand, which does not finish in five
minutes on 2 threads (see the table).

``protocol.m`` as ``make model`` runs it leaves out

* WriteCleanFull, CleanShared, MakeUnique and Evict. So the run no longer
  checks PM-1, PM-4 to PM-6 and PM-8 with line passing, nor what these
  requests pass on. A silent eviction still leaves stale presence behind;
* lookups ahead of the hand-over and the repeated lookup after a broken
  contract, which the built design does not have;
* a third request in flight, and two requests from one cluster;
* MakeUnique from SC and CleanShared from I, which the home serves exactly
  as MakeUnique from I with stale presence and CleanShared from SC;
* ReadUnique from SC, clean to outer cache, clean to physical storage,
  CleanInvalid and MakeInvalid;
* the AXI ports, non-snoopable accesses and private regions;
* snoop and CompAck timeouts, error responses and DRAM errors, so a
  poisoned line passed along a chain is not modelled;
* the SLC as a level of its own (victims, the victim buffer and the memory
  write queue);
* the victim rule of the filter (a line with a waiting transaction is never
  the victim). With one entry the model may evict any line, which covers
  more cases than the design allows;
* timing, which ``pipeline.m`` covers.

Pipeline model
--------------

Three tracker entries serve two clusters and three lines, L0, L1 and L2,
that all map to one filter set of two ways and one SLC set of two ways. One
``rule`` is one clock cycle, and every decision in it is taken from the
registers as they stand at the start of the cycle.

A cycle can admit one request (ReadShared, which allocates, or a
WriteBack, which removes presence) and complete one item (an entry that
finishes with its line, or a back-invalidation that finishes). The
admission compare matches the line of every live entry and the victim line
of every back-invalidation still running, and a new entry joins the tail of
that line's chain. Released entries enter stage 0 one per cycle, oldest
first. Stage 0 reads the filter set and the SLC tag set, stage 1 holds the
registered outputs, and stage 2 compares, chooses victims and writes both
sets at the end of the cycle. That write is forwarded into the lookups in
stage 1 and stage 0, so each reaches stage 2 with the current set.

A filter victim is the first invalid way, else the first way in replacement
order whose line has no waiting entry. Its presence vector goes to the
allocating entry, which back-invalidates the line behind the entry on that
line that has passed lookup. Every entry on the victim line that has not
passed lookup is sent back to wait behind it. An SLC way is pinned from the
lookup of an entry that reads or writes it until that entry finishes with
its line. A pinned way is never a victim, and a lookup that finds no free
way does not allocate. An entry holds its line for any number of cycles,
standing for its snoops, response and CompAck.

The finish of an entry is its hand-over. A ReadShared without a passed line
reads the SLC or DRAM then, and any item that the finish releases takes the
line the finishing item holds. A back-invalidation takes the line of the
entry it waits behind, and an entry sent back behind a back-invalidation
keeps the line it was handed. A WriteBack gets the newest value of its line
at its lookup, which makes every other value of the line stale, and it
hands the line over before its SLC write lands. It then stays live, with
its way pinned, until the write is done. Such writes land in admission
order, and a ReadShared without a passed line waits for every older owed
write of its line before it reads. In the model the admission compare does
not match an entry that only owes its SLC write, so a later entry on the
line is released at once and reads after the write.

The scheduler admits one transaction per 8-cycle slot. The model admits
one every second cycle at most (``ADMIT_GAP`` is 1), which still covers
every timing of the design and gave the smallest run of the gaps we tried.

At the end of each cycle the model clears the fields that no rule reads
again, so that states which differ only in them are one state. An entry
that only waits for its back-invalidation keeps no line, operation,
requester or predecessor. An entry past lookup forgets whether it met a
back-invalidation, and it keeps its admission order only against live
entries of its own line, because it is never issued again and the order
checks and owed writes compare entries of one line. The order of the
other entries against it is kept, which one cover reads. This took the run
from 3,063,512 to 998,804 states with the same result.

The model checks that

* at stage 2 the forwarded set equals the array, so no lookup acts on an
  old set;
* at stage 2 the entry waits for nothing, no other entry on its line has
  passed lookup, no older entry on its line is still behind it, and no
  back-invalidation of its line is still running;
* a line is never in two filter ways or two SLC ways;
* every copy a cluster holds is present in the filter or is a target of a
  running back-invalidation;
* an entry or back-invalidation writes the SLC only into a way that still
  holds its line;
* a victim way always exists, and no transaction meets two
  back-invalidations;
* every waiting entry hangs from a live item on its line whose chain ends
  in an item that can move, so nothing waits for ever;
* a ReadShared answers with a passed line only if it is still the newest,
  and reads the SLC or DRAM only when they hold the newest value.

A liveness property ("every entry retires") also passes, in 2.5 minutes,
so it is run by hand and not by ``make model``. That figure is from the model
before line passing, and the liveness property has not been run on the
current one. Eleven ``cover`` properties confirm that the run reaches the
cases this model is for, among them a back-invalidation waiting behind an
entry, an older entry sent back behind one, a victim chosen around a line
with a waiting entry, an SLC way pinned for a back-invalidation, a lookup
with no SLC way to fill, three lookups in the pipeline at once, a lookup
of an entry that holds a passed line, a back-invalidation that took the
line of the entry ahead, an entry sent back behind a back-invalidation
that keeps its line, and a read that waits for an owed SLC write.

``pipeline.m`` leaves out

* ReadUnique, whose filter write differs only in the presence vector it
  writes;
* the messages and data, which ``protocol.m`` covers;
* a rotating replacement order. Way 0 is tried first, and the three lines
  are symmetric, so any line can still be the victim;
* more sets and banks, locked ways and region masks, and the victim buffer;
* errors, timeouts and maintenance;
* more than one completion in a cycle;
* snooped data. A back-invalidation round brings no data here, and its SLC
  write of dirty data is left to ``protocol.m``;
* the DRAM read issued at lookup. The model reads at the hand-over instead.

Rules the models settle
-----------------------

The models pass with the rules below built in, and the RTL must follow
them. Rules 1 to 12 come from ``protocol.m``, rules 13 to 20 from
``pipeline.m``, and rules 21 to 24 on line passing from both. The Interface document carries the ones visible at the
ports.

Cluster protocol:

1. The port checks a snoop response without data against every write-back
   of that line it still holds from that cluster, including one whose data
   beats are still arriving, when the response arrives and not when the
   snoop passes (PM-2).
2. Such a response waits in the port until all four write-back beats are
   in the buffer (PM-3).
3. A cluster sends its write-back request no later than a snoop response
   that answers a snoop of that line without data.
4. An invalidating snoop that meets a write-back takes the buffered line
   as dirty data. If the write-back is still waiting for admission it is
   superseded, and it later completes with state I, writes nothing and
   changes no filter state. An admitted write-back is not superseded. It
   updates the filter in its turn but never writes its stale data, because
   a transaction between it and the snooper can write a newer value first
   (PM-9). A SnpShared gets a clean copy, and the write-back stays live.
   In the model every crossing answer may find its write-back admitted or
   still waiting, so both cases are checked.
5. While a write-back of a line is in flight, its cluster answers every
   snoop of that line without data and does not store to the line (PM-1).
6. A WriteCleanFull response can only lower the cluster's state. The
   cluster keeps the lower of its current state and the granted one, with
   I below SC below UC (PM-8).
7. A cluster keeps its copy of a line while its CleanUnique for the line is
   in flight, and only a snoop can take it (PM-7).
8. Dirty data returned to a MakeUnique is written into the SLC (PM-4), and
   a cluster that holds SD or UD never issues MakeUnique (PM-5).
9. A clean operation sends SnpCleanInvalid to the owner when the owner is
   not the requester, and every invalidated cluster loses its presence bit
   (PM-6).
10. WriteBackFull and Evict remove the requester and clear the owner only
    when it is the requester. WriteCleanFull leaves the filter unchanged.
11. A unique grant leaves only after every snoop of the transaction is
    answered. The cluster acknowledges every ReadShared, ReadUnique,
    CleanUnique and MakeUnique response with CompAck, and the home sends
    it no snoop of that line before the CompAck arrives.
12. CleanUnique from a present requester is granted UD when the filter
    records the requester as owner, else UC. A cluster that holds SD is
    always the recorded owner.

Tracker and lookup pipeline:

13. The stage 2 write of the filter and SLC tag set is forwarded to the
    lookups in stage 1 and stage 0.
14. An allocating lookup pins the SLC way of its filter victim line for
    the back-invalidation, and its own fill never takes that way (LP-1).
15. The admission compare does not match an entry or back-invalidation
    that finishes with the line in the same cycle. The new entry is then
    released at once (LP-2).
16. Back-invalidation placement treats an entry that finishes with the
    victim line in the same cycle as gone. The back-invalidation starts at
    once, and the entry that followed on the line still goes behind it
    (LP-3).
17. Everything on the victim line that has not passed lookup goes behind
    the back-invalidation: entries in stage 0 or 1, released entries not
    yet issued, and the entry chosen for stage 0 in that cycle, whose issue
    is dropped (LP-4).
18. The admission compare also matches the victim line that stage 2
    chooses in the same cycle, so a new entry on it waits behind the new
    back-invalidation (LP-5).
19. An entry in the lookup pipeline is not a waiting entry for the victim
    choice. With the sizes of the model a victim way always exists, and no
    transaction meets two back-invalidations.
20. Released entries enter stage 0 one per cycle, oldest first. Any order
    that cannot starve an entry would pass as well.

Line passing:

21. At the hand-over an entry offers the newest line it holds to the entry
    behind, which uses it only when its own round brings no data. An entry
    that is offered nothing keeps the line it was handed earlier, which
    happens when a back-invalidation that took no line is placed ahead of
    it before its lookup.
22. A back-invalidation placed behind an entry that has passed lookup takes
    that entry's line at its hand-over. Its round data replaces the line,
    and it passes the result to the first entry behind it.
23. An admitted write-back that an invalidating snoop has crossed writes
    nothing. It passes on the line it was handed, which is at least as new
    as its buffered copy.
24. SLC writes owed after a hand-over land in admission order, and an entry
    with no passed line reads the SLC only after every older owed write of
    its line has landed.

Snoop timeouts are not modelled. Their rules are in the Interface
document, section "Snoop timeout", and the tests of DR-8 and RV-5 cover
them.

Counterexamples
---------------

The runs with line passing in the table found no counterexample. PM-10
and LP-6 below come from runs with rule 23 or rule 24 undone, which show
that the new data checks can fail. The other cases come from the models
before line passing. ``protocol.m`` with line passing has finished only
without WriteCleanFull, CleanShared, MakeUnique and Evict. With those
requests on, its state space has not been covered completely, and a
counterexample may still lie in the part it did not reach.

Each counterexample below is what rumur reported, shortened to the steps
that matter, and each one was reproduced at the end against the final
model by undoing only its rule. The last column is the directed test it
becomes. Each test drives its case at the pins of ``slh_hn_top`` and checks
every result against the reference model. Some cases hinge on one cycle
inside the lookup pipeline, which the pins do not show. Their tests sweep
the delays the testbench controls across that cycle and check every trial,
but they cannot tell which trial met the cycle exactly.

.. list-table:: Message model
   :header-rows: 1
   :widths: 6 40 10 44

   * - ID
     - Failing trace
     - Rule
     - Directed test
   * - PM-1
     - Cluster 2 holds L1 UD (value v1) and sends WriteCleanFull, keeping
       UC, then stores again (v2). A back-invalidation of L1 reaches it,
       and it answers with v2 as dirty data, which goes to memory. The
       write-back is then admitted, is not superseded, and writes v1 over
       v2. No copy of v2 is left ("the latest data is lost").
     - 5
     - ``test_pm1_writeclean_meets_backinval``. Cluster 0 holds L UD (v1),
       or SD beside a sharer, and sends WriteCleanFull, which waits in its
       port behind a read that has no data credit. A ninth line of the
       filter set evicts L, and cluster 0 answers without data. In two
       rounds the answer comes before the last write-clean beat. Expected:
       the next owner of L reads v1 from the home, the write-clean
       completes with I, and it does not overwrite the v2 that the next
       owner wrote back. The test holds the write-clean before admission.
       A back-invalidation that comes after the tracker has read the port
       buffer is covered by ``test_trk_writeclean_backinval``.
   * - PM-2
     - Cluster 1 holds L1 UD. Cluster 2's ReadShared sends SnpShared to
       it, which passes the port while no write-back is buffered. Cluster
       1 then sends WriteBackFull and answers the snoop without data. A
       port that decided when the snoop passed lets the answer through, and
       cluster 2 gets SC with the old memory value ("a readable copy is
       stale"). RV-1 is the same case with SnpUnique.
     - 1, 3
     - ``test_pm2_snpshared_meets_late_writeback``. Cluster 1 holds L UD
       (v1). The SnpShared of cluster 2's ReadShared reaches it, it sends
       WriteBackFull 1 to 15 cycles later and answers "I, no data" later
       still, up to 22 cycles after the snoop. Expected: cluster 2 gets SC
       with v1, the write-back stays live and writes v1, and a later read
       returns v1. Three rounds use ReadUnique instead, where the
       write-back is superseded and the reader gets v1 as UD.
   * - PM-3
     - Cluster 1 holds L1 UD and sends WriteBackFull. Its data beats are
       still on the way when its answer to cluster 2's SnpShared, "I, no
       data", reaches the port. Without the hold the answer passes and
       cluster 2 reads the old memory value.
     - 2
     - ``test_pm3_answer_before_writeback_beats``. As PM-2, but cluster 1
       sends the write-back request before the snoop arrives and stops its
       data after one to three beats. It answers 1 to 9 cycles after the
       snoop and sends the other beats from 6 to 20 cycles after it.
       Expected: the reader's data comes after the last beat and is v1, as
       SC for ReadShared and UD for ReadUnique.
   * - PM-4
     - Cluster 2 holds L0 UD (v1). Cluster 0's MakeUnique invalidates it,
       and the dirty data that comes back is dropped. Cluster 0 holds UCE
       without data and memory holds the old value ("the latest data is
       lost"). Same case as RV-3.
     - 8
     - ``test_rv3_makeunique_dirty``.
   * - PM-5
     - Cluster 2 holds L0 UD (v1) and sends MakeUnique. It is granted UCE,
       which holds no data, and v1 is gone.
     - 8
     - No RTL test, since the home cannot tell. The cluster model in the
       testbench refuses to send MakeUnique from any state but I and SC.
   * - PM-6
     - Cluster 1 read L1 as UC, answered cluster 2's SnpShared and went SC,
       and is still recorded as owner. It sends CleanUnique, which queues
       behind cluster 0's CleanShared. The CleanShared invalidates cluster
       1 but leaves its presence bit, so the CleanUnique is granted UC
       without data to a cluster in I ("dataless unique grant to a cluster
       without the line"). RV-2 is the same case with cluster 1 in SD.
     - 9
     - ``test_pm6_cleanshared_before_cleanunique``. Cluster 1 holds L SC or
       SD as recorded owner, and cluster 2 shares it. Cluster 0 sends
       CleanShared, and cluster 1 sends CleanUnique in the cycle the
       SnpCleanInvalid reaches it, or 0 to 9 cycles after the CleanShared.
       Expected: when the CleanShared is serialized first, cluster 1 loses
       its copy and its presence bit, and its CleanUnique is answered as a
       ReadUnique with four data beats and UC. Both requests are checked
       against the model in the order seen at the pins.
   * - PM-7
     - Cluster 0 holds L0 SC as recorded owner and sends CleanUnique, then
       drops the line without a message. The filter still shows it
       present, so it is granted UD without data for a line it no longer
       has.
     - 7
     - No RTL test. The cluster model refuses to drop a line while its
       CleanUnique is in flight, and ``test_pm6`` checks the legal case,
       where a snoop takes the copy.
   * - PM-8
     - Cluster 2 holds L1 UD and sends WriteCleanFull (UC). The write-back
       is granted UC, and cluster 0's ReadUnique then sends SnpUnique to
       cluster 2, which overtakes the WriteCleanFull response. Cluster 2
       goes to I and cluster 0 gets UC. The response arrives and cluster 2
       takes UC, a second unique copy that the filter does not track
       ("filter presence does not cover a copy").
     - 6
     - ``test_pm8_writeclean_response_overtaken``. Cluster 2 sends
       WriteCleanFull of L, and another cluster then sends ReadUnique or
       ReadShared of L. At the pins the home always sends the response
       before the next snoop, so the cluster model holds the response on a
       slow path until it has taken the snoop. Expected: cluster 2 answers
       without data and stays in I (SC after SnpShared) when the UC
       response arrives, and the reader gets the written line as UC (SC).
       Rounds that send the read early, where it may be serialized first,
       are checked against the model in the order seen.
   * - PM-9
     - Cluster 1 holds L2 UD (v1) and sends WriteBackFull, which is admitted
       behind cluster 0's MakeUnique of L2. The SnpCleanInvalid crosses the
       buffered write-back, cluster 0 gets UCE and stores v2, and a
       back-invalidation placed ahead of the write-back writes v2 to
       memory. An admitted write-back that still writes its data then puts
       v1 over v2 ("the latest data is lost").
     - 4
     - ``test_crossing_admitted_writeback``. The owner sends WriteBackFull
       just after a SnpUnique reaches it and answers without data up to
       the contract's edge, so some write-backs are admitted before the
       answer and some are not. Expected: the reader gets v1 as UD either
       way, and a superseded write-back writes nothing. In the last rounds
       a CleanInvalid of a third cluster is admitted between the ReadUnique
       and the write-back and writes the reader's v2. Expected: a later
       read returns v2, not the write-back's v1.
   * - PM-10
     - Cluster 1 holds L1 UD (v1) and sends WriteBackFull, which is admitted
       behind cluster 2's ReadUnique of L1. The SnpUnique crosses the
       buffered line, and cluster 2 gets v1 as UD and stores v2. Cluster
       0's ReadShared of L0 then evicts L1, and the back-invalidation goes
       ahead of the waiting write-back and writes v2 to memory. If the
       crossed write-back then writes its buffered v1, v2 is lost ("the
       latest data is lost", 105,252 states, 1 thread).
     - 23
     - Not written yet. It is ``test_crossing_admitted_writeback`` with a
       back-invalidation of L in place of the CleanInvalid. Expected: a
       later read returns v2.

.. list-table:: Pipeline model
   :header-rows: 1
   :widths: 6 40 10 44

   * - ID
     - Failing trace
     - Rule
     - Directed test
   * - LP-1
     - Reads of L1, L2 and L0 pass lookup one after another. L1 and L2
       fill both filter ways and both SLC ways. In L0's stage 2 the filter
       evicts L1 (way 0), and L1 hits SLC way 0, so the back-invalidation
       will write way 0. In the same cycle L0's fill takes SLC way 0, which
       was not pinned at the start of the cycle ("back-invalidation data
       would land in another line's way").
     - 14
     - ``test_lp1_victim_way_pinned``. The victim line is UD in cluster 0
       and held in the SLC in way 0, the only way its region may fill. The
       other seven lines of its filter set sit in the other ways. A read of
       a new line of the same region and set evicts it. Expected: the
       back-invalidation writes the dirty line into its own way, and the
       new line does not allocate, so the next read of the victim line
       needs no DRAM read and the next read of the new line does. The way
       mask stands in for the SLC replacement order.
   * - LP-2
     - Entry P (ReadShared L1) has passed lookup. In the cycle P finishes
       with L1, a ReadShared of L1 from the other cluster is admitted. The
       compare matches P, but P's finish releases only the successors it
       had at the start of the cycle, so the new entry waits for ever ("every
       waiting entry can still be released").
     - 15
     - ``test_lp2_admit_as_line_frees``. A cluster reads L and delays its
       CompAck by 1 to 8 cycles, and another cluster sends a read of L 0 to
       7 cycles after the first read's last data beat, in 64 trials.
       Expected: the second read completes at every offset with the
       model's result, and its snoop comes after the first CompAck.
   * - LP-3
     - Entry X (ReadShared L0) is in stage 2 and evicts L1 in the cycle
       entry P, which has passed lookup on L1, finishes with it. The
       back-invalidation is placed behind P and never released, so X never
       retires.
     - 16
     - ``test_lp3_backinval_as_line_frees``. L1 is the next victim of a
       full filter set and dirty in cluster 0. Cluster 1 reads L1 with a
       CompAck delay of 1, 4 or 8 cycles, and cluster 3 sends a read of L0
       of the same set 0 to 14 cycles after cluster 1's snoop, in 24
       trials. Expected: the back-invalidation runs in both holders after
       the CompAck, both reads complete with the model's results, and a
       later read of L1 returns cluster 0's data.
   * - LP-4
     - A ReadShared of L1 is admitted with no match and is chosen for stage
       0 in the cycle X's stage 2 evicts L1. The re-wait compare sees only
       stages 0 and 1 as they were at the start of the cycle, so the entry
       is both sent back and issued, and it looks up L1 while the
       back-invalidation runs ("lookup of an entry that still waits").
     - 17
     - ``test_lp4_issue_in_eviction_cycle``. An earlier read of L0 would
       allocate L0 itself, so X waits behind the back-invalidation of L0
       instead and then evicts L1, which is UD in cluster 0. The holder of
       L0 answers after 10 to 22 cycles, which moves X's lookup over every
       phase of the slot in which a read R of L1 is admitted, and R is sent
       so that it enters the pipeline near that lookup. Expected: R gets
       cluster 0's data, from its own snoop when it looked up before the
       eviction, or from the home after the back-invalidation. Both orders
       occur in the 26 trials.
   * - LP-5
     - A ReadShared of L1 is admitted in the cycle X's stage 2 evicts L1.
       The admission compare cannot see the back-invalidation yet, and its
       placement cannot see the new entry, so the entry passes lookup of L1
       while the back-invalidation to the cluster that holds L1 still runs
       ("access to a line ahead of its back-invalidation").
     - 18
     - ``test_lp5_admit_in_eviction_cycle``. As LP-4, with R sent 2 to 8
       cycles later, so that its admission falls near X's lookup, in 39
       trials. Expected as for LP-4.
   * - LP-6
     - Cluster 1 reads L1 and then writes it back. In the cycle the
       write-back hands L1 over, and before its SLC write lands, cluster 0's
       ReadShared of L1 is admitted. The compare does not match the
       finishing write-back (rule 15), so the read is released at once with
       no passed line, and without rule 24 it reads the SLC before the owed
       write ("an entry read a stale line from the SLC or DRAM", 137,022
       states, 1 thread).
     - 24
     - Not written yet. It is LP-2 with a WriteBackFull in place of the
       first read, and the reader must get the written line.
