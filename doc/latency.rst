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

   L(r) = W(r) + A + P(r) * H + Hm + B + K + S + n * D + V + I(r)

The chain terms (``H``, ``Hm``, ``B``, ``K``, ``S`` and ``D``) are taken
with no grant ahead of any request and with the line passed along the
chain, and every wait at a shared resource is counted once over the whole
latency, in the interference term ``I(r)``. Our lookups do not run ahead
of the hand-over, so each hold and ``S`` carries its own lookup, and ``K``
is the lookup that a back-invalidation sends back.

The bound follows from four properties of the design. A slot owner that is
eligible at slot start is always admitted. The same-line chain ahead of a
transaction holds at most one transaction from each other requester, at
most one maintenance line operation and at most one back-invalidation.
Every shared resource serves time-critical work first and the oldest
admission first within a class, so a transaction admitted after ours never
gets ahead of it, or of any entry ahead of it on its chain. Each request of
an older transaction is therefore granted ahead of our critical path at
most once, whichever wait it falls into.

Two kinds of check run in every simulation. Every tracker entry counts the
cycles of the terms it lives through and asserts the per-entry figures of
its own class (``slh_tracker_entry_terms``), with every wait counted on its
own (`Grants ahead`_). Those figures are true statements but add up to far
more than the bound. Every entry also checks its whole latency against the
bound for the chain it found ahead of it (`Whole-transaction bound`_).
Admission to release is asserted in the tracker chains. The figures follow
the snoop and CompAck contracts programmed in ``SNOOP_TIMEOUT`` and
``COMPACK_TIMEOUT`` and the contender counts of the region table. A check is
not made for a transaction that saw its contract broken by a late snoop, a
DRAM error or a DRAM read slower than the controller's read rule (interface
specification, DRAM master). The memory port marks such a read in the first
cycle past the rule in which its last beat is still missing. Nor is it made
for a transaction in flight while an SLC victim waits for room in the write
queue, which the queue's depth rules out while DRAM answers writes within
its write rule. The whole
latency is also not checked while any live entry has seen a broken
contract, because a predecessor's broken contract can stretch its hold. A
transaction whose CompAck never came is checked like any other, because its
timer ends the hold where an in-time CompAck would. The tests also compare
whole latencies with the bounds, and the results are in the last section.

Terms
-----

.. list-table::
   :header-rows: 1
   :widths: 12 50 38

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
       registers its choice, and an entry that finds its line free is
       released in the cycle after the admission reaches the tracker
       (assertion ``TermA``).
     - 2
   * - ``S``
     - Service, from release to the cycle the last response beat leaves
       the home, with the line passed.
     - 46 for an urgent cluster read, 47 with write data
   * - ``H``
     - Time one cluster or IO predecessor holds the line, from its start
       to the end of its claim (see `Hold paths`_).
     - 52 for an urgent cluster entry at ``TC_ENTRIES`` 1, 56 at 2
   * - ``P(r)``
     - Number of other clusters and AXI ports that can reach the line,
       counted from the host mask of its region.
     - 3 for a cluster in a region of the four clusters
   * - ``Hm``
     - One maintenance line operation ahead, when the engine is in the host
       mask.
     - 47, or 0 if the engine cannot reach the region
   * - ``B``
     - One back-invalidation ahead, from its release to the release of the
       transaction behind it: a snoop round to the present clusters, an SLC
       lookup of the victim line, and the dirty data into the SLC or the
       write queue.
     - 47, or 0 in a private region
   * - ``K``
     - The lookup of the entry that the back-invalidation sends back, which
       is lost.
     - 4
   * - ``D``, ``n``
     - One read of the line from DRAM beyond the snoop round it overlaps,
       and the number of such reads a chain can need (`Line reads`_).
     - ``D`` = 16. ``n`` = 2 for a cluster in the first case below.
   * - ``V``
     - Waits before release for the victim read of another entry on the
       line, one for each entry of the chain and for the back-invalidation.
     - 2 each, 12 for the first case below
   * - ``I(r)``
     - Interference: the grants that can come ahead of the critical path
       over the whole latency (`Whole-transaction bound`_).
     - 101 for a cluster in the first case below, 216 at ``TC_ENTRIES`` 2

The components without any wait are the following.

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
     - ``SNOOP_TIMEOUT`` + 8
     - The snoop contract (24 cycles at reset, so 32 in all), two cycles
       through the cluster port in each direction, and the four data beats
       reaching the tracker
   * - DRAM read
     - 46
     - The 40-cycle DRAM limit, plus issuing the AR after lookup and bringing
       the last beat into the tracker
   * - SLC read
     - 4
     - Bank read, registered SRAM output, and the line into the entry
   * - Response
     - 2
     - Tracker to the port's response channel
   * - CompAck
     - ``COMPACK_TIMEOUT`` + 3
     - The CompAck contract (2 cycles at reset), counted from the last
       response beat on the pins, which is one cycle after it leaves the
       home through the port's output register. CompAck goes from the pins
       to the entry without a register, the entry finishes with the line in
       the next cycle, and the next entry on the line is released in the
       first cycle without the claim. A missing CompAck is cut off by its
       timer in the same cycle, so it costs exactly as much as one on the
       contract's last cycle.
   * - SLC or write-queue write
     - 5
     - The line reaches the SLC bank or the memory write queue
   * - Port buffer read
     - 1
     - The port registers the line before the shared bus carries it

Hold paths
~~~~~~~~~~

An entry is released when the entry ahead hands the line over (its last
response beat has left, its CompAck is in, its write-queue writes are taken,
any unused SLC way is given back and, if we were waiting, we have taken its
line). An SLC write that the entry ahead
still owes does not hold the line, but it keeps that entry's claim, and the
entry behind reads and writes the line in the SLC or DRAM only after every
claim ahead has ended. We call the first cycle in which an entry is released
and every claim ahead has ended its start. The entry may already have read
its port buffer, passed the lookup and issued its snoop round by then, and
each of those ends no later than it would from the start, so every path
below is an upper bound counted from the start. Each entry's start is no
later than the end of the claim ahead, so the holds add up along a chain as
before.

A started entry settles (every source of its outcome has answered) after
``t`` cycles, answers, and then finishes the work it owes the line. The
waits ``W...`` are those of the entry's class from the next sections.

.. code-block:: text

   t  = Wlkp + 3 + max(Wrnd + 32, War + 46, Wslc + 4)
        + (Wbuf + 1 for a transaction with write data)
   S  = t + 2 + Wch
   H  = max(S + 5,                            response, then CompAck
            max(t, Wlkp + 3 + Wv) + Wslc + 5, victim read, then SLC write
            t + Wq + 5,                       write into the write queue
            t + Wlkp + 4,                     drop of an unused SLC way
            t + Wbuf + 2)                     pass of the line
   Hm = max(S, the last four paths of H), with t and S without write data
   B  = Wrnd + 32 + max(Wlkp + 3 + max(Wslc + 1, Wq) + 5, Wbuf + 2)

The victim read starts right after the lookup, next to the snoop round and
the DRAM read, and the fill that overwrites the victim's way waits for it.
A fill that gets no data gives its way back with a second lookup. An entry
that has settled offers its line to the entry right behind, which takes it
on the port buffer bus in the offering entry's class and age. The offering
entry hands over in the cycle after that grant, so the pass ends at most
``Wbuf`` + 2 cycles after settling. An entry that took a line reads neither
the SLC nor DRAM. The SLC write of a back-invalidation can wait one grant
more than ``Wslc``, for the SLC read of its own entry, which the entry
offers first.

A back-invalidation takes the line from the last entry ahead of it on the
victim line and passes the newest line it holds to the first entry behind
it, its own round data over the line it took. The entry behind it still
reads the SLC or DRAM when the round brought no data and the
back-invalidation took no line, because no entry on the victim line had
passed the lookup when it was placed, or the last of them had nothing to
pass or had handed the line over without a successor. The pass is offered
in the cycle after the round ends, waits for the port buffer bus at the
back-invalidation's class and age, and ends the claim in the cycle after
its grant, so it ends ``Wbuf`` + 2 cycles after the round. The SLC lookup
and write of the dirty line run beside it and usually take longer. The pass
is one more port buffer grant, with the key of the oldest transaction
waiting behind the back-invalidation, and `Grants ahead`_ counts it with
that transaction.

The chain terms of the bound take these paths with no grant ahead and with
the line passed, so without the ``War + 46`` and ``Wslc + 4`` sources. What
is left of each wait is a fixed cycle: ``Wlkp`` = 1 (the grant cycle of the
lookup), ``Wq`` = 6 (a victim of the same line still in the victim path),
``Wv`` = 1 (the accept cycle) and ``Wch``, the response channel of the
entry's own requester. The other waits are 0. A DRAM read then costs
``D`` = 2 + 46 - 32 = 16 cycles beyond the round, the 2 being one grant of
a younger address already offered, which AXI does not allow to be taken
back. Every grant ahead is in ``I(r)``.

For example, an urgent cluster write-back at ``TC_ENTRIES`` 1 has ``t`` =
1 + 3 + 32 + 1 = 37 and ``S`` = 37 + 2 + 8 = 47. Its hold paths are 52, 42,
48, 42 and 39, so ``H`` = 52 and the response with CompAck sets it. An
engine operation has ``t`` = 36 and the paths 46, 41, 47, 41 and 38, so
``Hm`` = 47, set by the write into the write queue. ``B`` = 32 + 1 + 3 + 6
+ 5 = 47.

With every wait counted in its own figure, as the term checks assert them,
the same paths come to ``S`` = 106 and ``H`` = 147 for an urgent cluster
write-back (the example of `Grants ahead`_).

Arbitration after admission
---------------------------

Every tracker entry has a class. It is urgent (time critical) when the
region of its transaction is time critical (``REGION_CTRL.time_critical``
at its region lookup), and best-effort otherwise. Every entry also has an
age: an age matrix over the 16 entries (``slh_age_matrix``) records, for
every pair, which of the two was admitted first. An admission makes the new
entry younger than every other entry, so the matrix is always a strict total
order, and assertions check that in every test.

Nine kinds of resource share one kind of arbiter (``slh_class_arb``): the
port buffer read, the lookup pipeline, the snoop round issue, the SLC data
port and the port into the memory write queue in the tracker, the DRAM read
address, the write queue's return path and the check of reads waiting for a
victim in the memory port, and each requester's response and data channels.
Every request carries a class and an age. The arbiter grants urgent requests
first and, within the class, the request with the oldest age, and the lower
entry number between two requests of one age. After 8 urgent grants in a
row with a best-effort request waiting, the next grant goes to the oldest
best-effort request. A turn that is due stays due until its grant is taken,
and a stalled grant keeps its place, because the order only changes when an
older request arrives. So a transaction admitted after ours is never granted
ahead of ours in its class at any resource. The property is proved on the
arbiter and the age matrix (``formal/class_arb``) and asserted in every
arbiter and at the entry arbiters of the tracker.

Requests that are not a transaction's own work get their class and age as
follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Class and age
   * - Back-invalidation work (its snoop round, its SLC lookup of the dirty
       line and its write into the SLC or the write queue)
     - Those of the entry that started it. Once a transaction waits behind
       it on the victim line, those of the oldest such waiter, kept while
       the back-invalidation holds the line. Waiters only join at the back,
       so the oldest waiter never changes once there is one.
   * - Own SLC accesses of an entry that holds a back-invalidation
     - The more urgent of its own key and the back-invalidation's, because
       the entry offers its own SLC read ahead of the dirty line's write and
       would otherwise hold that write at its own class
   * - SLC victim read
     - The most urgent of three keys: those of its own entry, those of the
       oldest entry waiting for the victim line, and, while its entry holds
       a back-invalidation, that one's. Entries wait for the victim line
       until the victim is in the buffer, and the entry's back-invalidation
       write sits behind the victim read in the entry's request (design
       review DR-20).
   * - Victim buffer's write into the write queue
     - Urgent and older than every entry. It has a queue port of its own and
       enters in the cycle it reaches the buffer, beside a tracker write.

A back-invalidation or a victim read that takes a waiter's class can raise
best-effort work to urgent, for example when a best-effort AXI fill's filter
allocation evicts a line that a time-critical cluster read then waits for,
or when its SLC fill evicts a dirty time-critical line. Its age is the
waiter's, so a waiter's transaction only ever waits at a resource for work
that is older than itself or counted below.

A victim read is not offered while the victim buffer is full, because a
refused victim read would hold every other SLC access behind the write
queue.

The memory write queue never refuses a line, so a tracker write waits only
for its grant at the port and for a victim of its own line that is still on
its way from the SLC. The queue keeps its lines in order on one write ID,
and the writes of one line are never at the port together, because an entry
hands its line on only after its write is in the queue. So a write that
passes another at the port never reorders the writes of a line (design
review RV2-10).

No resource is held while its holder waits for another. The lookup
pipeline takes a request in every cycle, because the filter and tag arrays
write their sets back on a RAM port of their own. The SLC data port refuses only victim reads, and only while
the victim buffer is full, and those sit out. DRAM takes an offered read
address within its acceptance rule, the snoop round issue and the port
buffer read take every grant, and the response and data channels always
accept, a started line sending one beat every cycle. The write-queue port
is the one place where a granted write waits: while a victim of its own
line is in the SLC victim path, for at most the 6 cycles below, and the
victim path never waits for anything.

Contenders
~~~~~~~~~~

The waits of the urgent class depend on how many time-critical
transactions can be in flight at once, and we count them from the host
masks of the time-critical regions. A time-critical transaction is admitted
only into a reserved entry of its own requester, and a cluster holds at most
``TC_ENTRIES`` of them, so the time-critical transactions in flight are at
most ``uT``: the cluster's field of ``TC_ENTRIES`` for each cluster in a
time-critical host mask, and one for each AXI port and for the engine in
such a mask. ``uC(r)`` counts those that requester ``r`` itself can hold.

For example, with one time-critical region whose host mask holds the four
clusters and the engine, ``uT`` is 4 x 1 + 1 = 5 at the reset value of
``TC_ENTRIES``, and ``uC`` = 1 for a cluster and for the engine. With
``TC_ENTRIES`` at 2 for every cluster, ``uT`` = 9 and ``uC`` = 2 for a
cluster.

The term checks take ``TC_ENTRIES`` as it is programmed. After a field is
lowered they keep the old value until the tracker has been empty for a
cycle, because time-critical transactions admitted under the old value can
still be in flight.

Grants ahead
~~~~~~~~~~~~

While a request waits, an older request of its class is granted ahead of it
once for every request that the older transaction makes there, because an
older entry that comes back keeps its age. The count is therefore per use,
not per entry. One transaction makes these requests at most, while every
contract holds:

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Resource
     - Own requests
     - Back-invalidation it starts
   * - Port buffer read
     - 1
     - 0
   * - Lookup
     - 3 (the access, an access retried behind a back-invalidation, the
       drop of an unused way)
     - 1 (the SLC lookup of the dirty line)
   * - Snoop round issue
     - 1
     - 1
   * - SLC data port
     - 3 (a read, a write and the victim read of its fill)
     - 1
   * - Write-queue port
     - 1
     - 1
   * - DRAM read address
     - 1
     - 0

An older transaction of the class can also be the oldest waiter of one
back-invalidation, whose work then goes with its key. So does the pass of
that back-invalidation's line on the port buffer bus, and at the SLC data
port up to three accesses of the entry that started it (its victim read,
its read and its write). It also gives its key to victim reads of its own
line while it waits for them, which we charge at two for each transaction
(`Victim reads`_). So one older transaction brings at most ``k`` requests:
1 + 1 = 2 at the port buffer read, 1 at the DRAM read address, 3 + 1 + 1 =
5 at the lookup, 3 at the round issue and the write-queue port, and 3 + 2 +
1 + 1 + 3 = 10 at the SLC data port. The pool build has no
back-invalidation, so there ``k`` is 1, 3, 1, 5 and 1 at the port buffer
read and the DRAM read address, the lookup, the round issue, the SLC data
port and the write-queue port.

An urgent request waits for the requests of at most ``uT - 1`` older
time-critical transactions, ``n = (uT - 1) * k``, and for the best-effort
turns that fall among them, ``b(n) = 1 + floor(n / 8)``. This holds at the
SLC data port too, because a victim read that comes ahead of an urgent
request carries the key of an older time-critical transaction.

A best-effort request waits for the requests of every older best-effort
transaction, at most one in each other entry, so ``m = 15 * k``, and for 8
urgent grants before each of those and before its own, ``g = 9 * (m + 1) -
1`` grants. Where no request can be urgent, ``g = m``. That holds in a
region table without a time-critical region, at every arbiter.

.. list-table::
   :header-rows: 1
   :widths: 22 26 22 30

   * - Wait
     - Urgent
     - Best-effort
     - Urgent, example above
   * - Port buffer read ``Wbuf``
     - ``n + b(n)``, ``k`` = 2
     - ``g``, 278
     - 10
   * - Lookup ``Wlkp``
     - ``n + b(n) + 1``, ``k`` = 5
     - ``g + 1``, 684
     - 24
   * - Snoop round issue ``Wrnd``
     - ``n + b(n)``, ``k`` = 3
     - ``g``, 413
     - 14
   * - SLC data port ``Wslc``
     - ``n + b(n)``, ``k`` = 10
     - ``g``, 1358
     - 46
   * - DRAM read address ``War``
     - ``2 * (n + b(n) + 1)``, ``k`` = 1
     - ``2 * (g + 1)``, 288
     - 12
   * - Tracker write into the write queue ``Wq``
     - ``n + b(n) + 6``, ``k`` = 3
     - ``g + 6``, 419
     - 20
   * - Victim read accepted at the SLC data port ``Wv``
     - ``Wslc + 1``
     - ``Wslc`` of both classes ``+ 1``, 1405
     - 47
   * - Response and data channel ``Wch``
     - ``4 * (uC + b(uC - 1))``, or ``4 * (E - 1)`` where ``uC`` is 0
     - ``8 * (E + uC + 1)``, or ``4 * (E - 1)`` where ``uC`` is 0
     - 8 for a cluster and for the engine

A victim read waits at the SLC data port in the order of its key. A
best-effort one can take an urgent waiter's key part way through its wait,
so its ``Wv`` adds the waits of both classes. A tracker write also waits
while a victim of its own line is still on its
way from the SLC, which takes at most the 6 cycles of the two read stages
and the four victim buffer slots, because the queue takes every victim in
its first cycle. A lookup grant costs one cycle, because the filter and tag
arrays write their sets back on a port of their own and the pipeline takes a
lookup every cycle. A DRAM read address costs two cycles a
grant, and one more grant covers an address already offered, younger or
best-effort, which AXI does not allow to be taken back. ``E`` is the number of entries a
requester can hold: 5 for a cluster, 4 for an AXI port of the hn build, 8
for an AXI port of the pool build and 4 or 8 for the engine.

On a requester's data channel each entry has at most one line, so an urgent
line waits for the started line, the lines of the older time-critical
entries of its requester (``uC - 1``) and one best-effort turn, as before.
A best-effort line waits for the started line, the older lines of its
requester, the ``uC`` urgent lines already there and the urgent lines of
transactions admitted while it waits, at most one per 8-cycle slot, so its
wait ``W`` satisfies ``W <= 4 * (E + uC + 1) + W / 2``. For a best-effort
cluster line that is 56 cycles. The dataless response channel works the
same way, one response per cycle.

Compared with round-robin, the order helps where a transaction makes one
request (the DRAM read address and the channels),
because only older time-critical transactions count instead of every
urgent entry. It costs where a transaction can make several, because an
older one can come back within our wait. Each use of an older transaction is
granted ahead of ours once in our whole life, but the term checks bound
every wait on its own, so the figures above count every use in every wait.
The bound itself counts each use once (`Whole-transaction bound`_).

Waits after admission
---------------------

Every wait that a transaction can meet after admission is either one of
the terms or part of one. The table lists each wait and the per-entry term
whose figure holds it, with the figure of the urgent example. In the bound
the fixed cycles of a wait stay in that chain term and every grant that
comes ahead of it is counted in ``I(r)``.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Wait
     - Counted in
     - Derivation and status
   * - Victim read of another entry on the line, before release
     - ``V``, and ``I(r)`` for the grants ahead of it
     - An entry whose fill evicts a dirty line from the SLC claims that
       line until its victim read is granted, and an entry on the line that
       has not passed its lookup waits for the claim. The read is offered in
       the cycle after the lookup answer, so with no grant ahead the claim
       ends after one cycle and the waiter is released in the next, 2
       cycles for each entry of the chain. The read carries the key of its
       oldest waiter at least, so only older work is granted ahead of it.
   * - Lookup sent back behind a back-invalidation
     - ``K``
     - The entry on the line that is still inside the lookup pipeline when
       the back-invalidation is placed loses its lookup, 4 cycles. It then
       waits for the back-invalidation like any entry behind it. An entry
       still waiting for its lookup grant withdraws its request and loses
       no lookup.
   * - Hand-over on a chain
     - ``H``, ``B``
     - The next entry is released in the first cycle after the hand-over
       and starts in the first cycle after the claim ends, so a hand-over
       adds no cycle beyond the hold terms.
   * - Pass of the line to the entry behind
     - ``H``, ``Hm``, ``B`` (``Wbuf``)
     - The taker asks for the port buffer bus in the class and age of the
       offering entry, and an offering entry and its taker make one request at a
       time, as the offering entry's own buffer read did, so the urgent
       contenders stay ``uT``. The offering entry hands over in the cycle
       after the grant. A back-invalidation's pass has the key of its oldest
       waiter, which is the second use of ``k`` = 2.
   * - Port buffer read of write data
     - ``S`` (``Wbuf``)
     - One shared read port with the class arbiter. 10 cycles for an
       urgent entry in the example above.
   * - Lookup arbitration
     - ``S``, ``H``, ``Hm``, ``B`` (``Wlkp``)
     - The class arbiter, at one cycle a grant. This covers many entries
       released in the same cycle, as after a back-invalidation that
       several chains wait for. 24 cycles.
   * - Snoop round issue slot
     - ``S``, ``Hm``, ``B`` (``Wrnd``)
     - One round per cycle, the class arbiter over the own and
       back-invalidation rounds of the 16 entries. 14 cycles.
   * - Report of a finished round
     - Nothing
     - Each round has done wires of its own to its entry and reports in the
       cycle after it finishes, so rounds that finish in the same cycle do
       not wait for each other.
   * - SLC bank
     - ``S`` (SLC read), ``H`` (SLC write) (``Wslc``)
     - One access per cycle with the class arbiter, victim reads included.
       A victim read is not offered while the victim buffer is full, so it
       never holds another access. 46 cycles.
   * - Room for an SLC victim
     - ``H``, ``Hm`` (``Wv``)
     - None under the slot budget, because the queue takes every victim in
       the cycle it reaches the buffer. ``Wv`` is the grant at the SLC data
       port and the cycle after it, 47 cycles.
   * - Room in the write queue
     - ``H``, ``Hm``, ``B`` (``Wq``)
     - None under the slot budget. A tracker write waits for its grant at
       the class arbiter, 14 cycles. A write that meets a victim of its
       own line in the victim path would wait for it, but the entry that
       evicted the line keeps it until the victim read is granted, and the
       line's next transaction needs its lookup before it can write, by
       which time the victim is in the queue. ``Wq`` still counts the 6
       cycles of that wait (20 in all), because the queue's room checks
       show it only under the budget.
   * - Victim in the SLC victim buffer
     - ``S`` (DRAM read)
     - A read of a line that is on its way from the SLC to the write queue
       waits until the line is in the queue and is then answered from it.
       The victim reaches the queue three cycles after its read grant,
       because the queue takes it in the cycle it reaches the buffer, so
       the wait is at most 3 cycles, plus the return path below. This fits
       in the 46 cycles of the DRAM read.
   * - Write queued for the line
     - Nothing
     - The write queue holds whole lines only. A partial IO write merges
       its bytes into the line in its tracker entry first, and a clean to
       physical storage with nothing dirty queues a persist token, which is
       no write. So a read of a queued line is answered from the queue and
       never waits for a DRAM write response.
   * - Write queue ahead of a clean to physical storage
     - ``Wp``, for its own requester
     - The copy or token of a clean goes on a write ID of its own, so it
       waits only for the DRAM writes of its own line, not for the whole
       queue. From the cycle it enters the queue, the youngest write of its
       line already sent has its AW within 3 cycles and its B within 40 more,
       seen one cycle later (44). At most 11 other writes of its lane and its
       own then take 4 cycles each on W, with 6 cycles of fetch and AW (54).
       Its own B takes 40, its completion 1, and at most 11 other cleans
       (one per other entry that can hold a cluster or engine transaction)
       can complete ahead. ``Wp`` = 44 + 54 + 40 + 1 + 11 = 150 cycles
       (``MemPersistWaitCycles``). Nobody else waits for it, because the
       line is handed on once the copy or token is queued.
   * - DRAM read address issue
     - ``S`` (``War``)
     - The memory port offers one AR at a time with the class arbiter.
       DRAM takes an AR within one cycle of ARVALID (its acceptance rule),
       and every entry has at most one read, so an AR occupies the channel
       for at most 2 cycles. One more grant covers an AR already offered.
       12 cycles.
   * - Return path from the write queue
     - ``S`` (DRAM read)
     - The queue returns a whole line to the tracker in one cycle on a path
       of its own, so DRAM read data is never held back. Reads waiting for
       that path go one per cycle with the class arbiter, after any read
       whose slot has had its B. Every entry has at most one read, so at
       most the 15 other entries and one transaction per slot admitted
       while we wait get ahead, whatever the class. A cycle in which the
       W buffer fetches a line from the same queue bank holds the path.
       The buffer holds two lines and W takes 4 cycles a line, so that
       happens at most twice plus once every 4 cycles. The wait ``W`` is
       then the smallest that satisfies ``W`` = 15 + ``W`` / 8 + ``W`` / 4
       + 2, each quotient rounded up, which is 28 cycles, and a read
       answered from the queue has its line within 1 + 28 + 6 cycles of
       its lookup answer, inside the 46 of the DRAM read. The order only
       shortens the wait of a time-critical read, so no term changes.
   * - Response and data channel of the requester
     - ``S`` (``Wch``)
     - One response and one line at a time per port, time-critical entries
       first, oldest first within a class, and a started line finishes. 8
       cycles for a time-critical cluster line, 56 for a best-effort one.

Broken contracts
~~~~~~~~~~~~~~~~

A cluster that withholds CompAck costs the others nothing. Its entry's timer
ends the hold in the cycle that a CompAck on the contract's last cycle
would have ended it, so the CompAck path of ``H`` is the same either way and
every other requester keeps its bound. The term checks hold every entry
whose CompAck timed out to the same ``H``, so every test with a missing
CompAck checks this.

A late snoop answer is different. The round itself ends no later than one
answered in time, because the engine gives up in the cycle that the latest
in-time answer reaches it. The cost is in the transaction that saw the late
answer, which is usually another requester's. After settling it answers
with an error, writes any dirty line that came in time, gives back an SLC
way that gets no data, and rewrites the filter so that the late cluster
stays present. The rewrite allocates a filter entry when the line is no
longer in the filter, so it can start one back-invalidation.

Taking the late cluster out of admission while its quarantine lasts would
not help, because the work arises in other requesters' transactions, which
can be admitted at one per slot. A larger write queue would not help
either, because such transactions could add lines faster than DRAM drains
two per slot. So we keep the timed-out transaction itself inside the
budgets that every transaction already has in the bound:

* The dirty line that came in time goes into the SLC way that the lookup
  pinned for the transaction, and the rewrite's lookup marks that way
  dirty. Only a transaction without a pinned way, and a clean to physical
  storage, write the line to the write queue instead, and they drop any
  SLC copy of it.
* A drop of an unused way rides in the rewrite's lookup too, even ahead of
  a queue write of the line, because nobody reads the line before the
  hand-over, which waits for both.

The table gives the write-queue lines of each class after a timeout. A line
that the lookup left in the filter needs a rewrite allocation only if a
newcomer in its filter set chose it as a victim during the round.

.. list-table::
   :header-rows: 1
   :widths: 28 18 30 24

   * - Class
     - SLC victim
     - Dirty line from the round
     - Rewrite back-invalidation
   * - Snoopable AXI write, CleanInvalid
     - when it fills a way
     - into its pinned way, or to the queue when it has none (and so no
       victim)
     - possible, because the lookup removed the filter entry
   * - MakeInvalid
     - none
     - queue
     - possible, as above
   * - ReadUnique, CleanUnique, MakeUnique, CleanShared, clean to outer
       cache
     - when it fills a way
     - into its pinned way, or to the queue when it has none
     - only after an eviction during the round
   * - Clean to physical storage
     - none
     - queue
     - only after an eviction during the round
   * - ReadShared, snoopable AXI read
     - when it fills a way
     - none, because only the owner is snooped
     - only after an eviction during the round

Every row has at most two lines. For example, a snoopable full-line AXI
write of line L, which cluster 1 holds dirty and cluster 3 shares, fills
SLC way 0 over a dirty line D and removes L from the filter. Cluster 1
answers in time and cluster 3 late. Meanwhile a ReadUnique of another line
of the full filter set has taken the filter entry that L left, so the
rewrite back-invalidates a third line of the set. D and that line's dirty
data are the two queue lines, and cluster 1's line stays in way 0 as a
dirty line. The tracker's ``TwoQueueLinesPerTransaction`` checks two lines
for every transaction, timed out or not.

The other uses of the shared resources stay within `Grants ahead`_ as
well. The work after settling is one SLC or queue write and one lookup,
as for a transaction that drops a way, and the back-invalidation of the
rewrite is the one each transaction may start, because a round that can
time out needs a filter hit and only a miss allocates at the access. The
hold of a timed-out entry therefore has only the paths of ``H``. The entry
behind looks up only after its release (``LookupAfterHandOver``), which
waits for the rewrite, so it reads the rewritten filter and looks up once.
It reads the line itself unless the timed-out entry wrote a whole line,
because that is the only line a timed-out entry passes on.
None of this work arises while every contract holds, so the
whole-transaction bound and the term figures do not depend on it.

One case stays open. The lookup sends a rewrite back when a lookup just
ahead of it chose the same line as its filter victim, and the rewrite then
takes a second lookup, one more than `Grants ahead`_ counts. This needs a
newcomer to evict the line from the filter in those few cycles. Apart from it, the
other requesters keep their bounds while one cluster breaks its snoop
contract. ``test_breaker_write_queue`` runs the AXI write example above on
three seeds, alone and beside random traffic, and checks the queue lines
and every other requester against its bound register.
``test_breaker_read_unique`` checks that a timed-out ReadUnique leaves the
owner's line dirty in the way it filled. The DRAM term holds only while
DRAM keeps its 40-cycle limit.

Whole-transaction bound
-----------------------

At any cycle our transaction is held up by one thing on its critical path:
an entry ahead of it on its chain doing its own work, a back-invalidation
ahead, or our own work. The chain terms count that work with no grant
ahead. What they leave out are the cycles in which a request on the
critical path waits while a shared resource is granted to someone else.
Every resource grants in every cycle that it has a request (the lookup,
the round issue, the port buffer bus, the SLC data port and the write-queue
port take one a cycle, the DRAM read address one every 2 cycles), so each
such cycle belongs to one grant ahead of the critical path, and each grant
is counted once. The grants that can come ahead of a request of an urgent
transaction or of an entry ahead of it on its chain are the following.

* Grants of older time-critical transactions, with the back-invalidation
  work and the victim reads that carry their key. An entry ahead on our
  chain is older than us, and a back-invalidation ahead has the key of its
  oldest waiter, so a younger transaction is never granted ahead of any of
  them.
* Best-effort turns, after 8 time-critical grants in a row.

Older transactions
~~~~~~~~~~~~~~~~~~

An older transaction is live at our admission. Off our chain it counts with
every use it can make (`Grants ahead`_), with its line passed on the port
buffer bus to the entry behind it, in grant cycles:

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Resource
     - Older transaction off the chain
     - Chain predecessor
     - Our own back-invalidation
   * - Port buffer bus
     - 3
     - 1
     - 0
   * - Lookup
     - 5
     - 2
     - 1
   * - Snoop round issue
     - 3
     - 2
     - 1
   * - SLC data port
     - 10
     - 6
     - 1
   * - DRAM read address
     - 2 (one grant)
     - 0
     - 0
   * - Write-queue port
     - 3
     - 2
     - 1
   * - Sum
     - 26
     - 13
     - 4

A chain predecessor does its own work inside its hold, which is already
a term, and hands the line over before our entry starts. It can still
come ahead of us with its SLC write after the hand-over, and with the
back-invalidation it starts and the one it gives its key to as the oldest
waiter, with the pass of that one's line and the SLC read, write and victim
read of the entry that started it. Our own back-invalidation runs beside us with our
key, so its uses count too. Its pass goes with the key of its oldest waiter,
which is counted with that transaction if it is older than ours and is
never ahead of us otherwise. In the pool build there is no
back-invalidation, and an older transaction off the chain brings 14 (2, 3,
1, 5, 2 and 1) and a chain predecessor 1.

An urgent transaction counts the older time-critical transactions, at most
``uT - 1``, of which those on its chain count as predecessors. With
``TC_ENTRIES`` at 1 in the first case below the four older ones (three
clusters and the engine) can all be on our chain, so they bring 4 x 13 + 4
= 56 cycles. At 2, four more are off the chain and bring 4 x 26 = 104 more.
A best-effort transaction counts every older best-effort transaction, at
most one in each other entry.

Best-effort turns
~~~~~~~~~~~~~~~~~

A turn that is due when a critical-path request arrives is granted first,
because the run of 8 time-critical grants can have come from requests that
did not hold us up. So every request on the critical path can meet one
turn, and every 8 grants ahead of it one more. A chain entry has at most
these requests on its critical path: its port buffer read, its lookup, its
DRAM read address (2 cycles a grant), its victim read and SLC write after
settling (or the pass of its line), and the victim read of another entry
that it can wait for before release. That is 7 turn cycles for each entry
of the chain and for us, and 4 for a back-invalidation ahead (round,
lookup, write, and the lookup it sends back). The 8-in-a-row turns add
``floor(N / 8)`` at each resource, where ``N`` counts the grants of the
older transactions there. For the first case that is 5 x 7 + 4 + 6 = 45
cycles.

Victim reads
~~~~~~~~~~~~

A victim read goes in the order of its key, like every other SLC access
(design review DR-20). Its key is the most urgent of three: its own
entry's, that of the oldest entry waiting for the victim line, and that of
its entry's back-invalidation while the entry holds one. Every entry on a
line has the class of the line's region, as long as software changes a
region's class only as `Programming the bound registers`_ describes, so the
oldest waiter's key is ahead of, or equal to, the key of every waiter.

A victim read is granted ahead of a request on our critical path only when
its key is ahead of that request's. Every such request carries our key, the
key of an older entry on our chain, or the key of the oldest waiter of the
back-invalidation ahead, so for an urgent transaction the victim read
carries the key of an older time-critical transaction ``O``. That key gets
onto a victim read in three ways.

1. ``O``'s own fill evicts a dirty line. A transaction fills at most one
   SLC way, so this is one read.
2. ``O`` is the oldest waiter of a back-invalidation, and the entry that
   started it reads a victim. A transaction is the oldest waiter of at most
   one back-invalidation (`Grants ahead`_), and that entry makes at most
   one victim read.
3. ``O`` waits for the victim of its own line ``L`` before its lookup.
   A dirty copy of ``L`` leaves the SLC once, and ``L`` is in the SLC again
   only after an entry on ``L`` fills it at its lookup. Entries behind
   ``O`` look up after it, and ``O`` stops waiting once it has looked up,
   so every such fill is made by an entry ahead of ``O`` on ``L``. That
   entry is older than ``O`` and so older than us, it is live at our
   admission, and it fills at most once. We charge the eviction of the copy
   that was in the SLC when our latency began to ``O``, and every later one
   to the transaction whose fill brought the copy in, so each older
   transaction carries at most two such reads.

An older transaction off our chain therefore brings four victim reads, which
with its own read and write, the write of its back-invalidation and the
write and two accesses that its inherited back-invalidation brings make
``k`` = 10 at the SLC data port (`Grants ahead`_). A chain predecessor's own
victim read is inside its hold, because its claim lasts until the fill
behind that read has written the SLC. The victim reads that take its key as
a waiter are reads of our own line, which are the claims counted in ``V``.
While a predecessor waits for one, the critical path is the work of an
entry ahead of it, whose key is older, so these reads are never granted
ahead of the critical path. The predecessor brings only the victim read of
the entry whose back-invalidation it inherits (6 at the SLC data port).
Our own victim read goes with our key or with the key of an older waiter,
counted with that waiter. In our own request it goes before our SLC read,
which the chain terms cover because the read ends inside the snoop round.
A younger transaction's victim read can come ahead of us only with the key
of an older waiter, where it is counted. So at the SLC data port of the
first case the older transactions bring 4 x 6 + 1 = 25 grant cycles and 3
turns, and no victim read comes ahead for being a victim read.

A victim read that inherits an old key is never passed for ever. Its key
belongs to a live entry and is never behind its own entry's key. Only a
request with a key ahead of it is granted first, and such a request belongs
to one of the at most 15 entries admitted before the key's owner, each with
at most ``k`` requests at the port, or is urgent work passing a best-effort
read, which gives it a turn after 8 grants. Entries admitted later are
younger and never come ahead in the same class. The port grants in every
cycle that it has a request, apart from the cycles in which the victim
buffer is full, and while DRAM keeps its write rule the buffer drains
within 6 cycles, because the queue takes every victim in its first cycle. A waiting victim read is therefore
granted within ``Wslc`` of its key's class (assertion ``SlcGrantBounded``,
which starts its count again when the key changes). It waits for nothing
else and holds nothing that another request needs, so it takes part in no
cycle of waits.

An entry that waits for a victim always has that read counted. The read
carries the key of the oldest waiter or one ahead of it, and the waiters
are on our chain or are ourselves, so its grant is the claim in ``V`` and
every grant ahead of it belongs to an older transaction in ``I(r)`` or is a
turn, which the 7 turn cycles of each chain entry include. The tracker
asserts in every test that the key of a waiting victim read is one of the
three above and is not behind its entry, any waiter or its entry's
back-invalidation (``SlcVictimReadKeyOfWaiters``).

Best-effort transactions
~~~~~~~~~~~~~~~~~~~~~~~~

A best-effort request is passed by at most 8 time-critical grants before
every best-effort grant ahead of it and before its own. So a best-effort transaction takes ``I(r) = 9 x G + 8 x T``, where
``G`` is the sum of the grant cycles of its older best-effort transactions
(table above) and ``T`` the turn cycles of its chain. Time-critical work
admitted after it is inside the factor.

Line reads
~~~~~~~~~~

An entry that has settled offers the newest line it holds to the entry
right behind it, which takes it before its own release and then reads
neither the SLC nor DRAM. A passed line also goes on through entries that
leave it alone (Evict, a superseded write-back, a clean with nothing dirty),
and an entry that writes a whole line or answers with data passes that. So
the first entry of a chain that needs the line's data reads it, and every
later entry takes it. That read can be from DRAM, so the first ``D`` is
counted once per chain, in the hold of the reader or in our own service.

A MakeUnique or MakeInvalid whose round returned data drops it, so its
entry holds no current line, and the entry behind it that needs the data
reads it again. A back-invalidation passes the line it took or its round
data (`Hold paths`_). It has neither only in three cases, and none of them
adds a read.

* No entry on the victim line had passed the lookup when it was placed.
  Every entry of our chain that looks up is then behind it, so the read
  behind it is the first read of the chain.
* The last entry ahead of it had nothing to pass. That entry is a dropper,
  whose read behind it is already counted, or it got no line and so had no
  read ahead of it.
* The last entry ahead of it had handed the line over without a successor.
  An entry that waits on the line is always the successor, so that entry
  handed over before any later entry of our chain was admitted, and its
  read is outside our latency. An entry that took its line and is then
  sent back keeps it, unless the back-invalidation passes a newer one or,
  after a late answer, an empty one.

A read needs a reader behind a dropper, and the readers are the peers that
drop nothing and ourselves. So a chain needs at most
``n = min(1 + d, P - d + 1)`` reads, where ``d`` is the number of droppers
ahead. An engine line operation never drops data, and a partial write that
had no whole line leaves the newest line in the SLC, which the entry behind
reads in 4 cycles, inside the round. An entry that joins after the entry ahead has
handed over gets no offer and reads the line itself. Then the entry ahead
has only its SLC write left (its claim), which is shorter than ``H - D``,
so the read is inside the hold that the bound counts for the entry ahead.

For a cluster behind the three other clusters and the engine, one
MakeInvalid ahead gives ``n`` = min(2, 3) = 2, for example in the chain
ReadShared, MakeInvalid, ReadShared, engine clean, back-invalidation, our
ReadShared. The first ReadShared reads the line, the second reads it again
after the MakeInvalid, and the back-invalidation passes that line on to
us. Two droppers give min(3, 2) = 2 as well. An AXI port or the engine
behind four peers can find two droppers, so ``n`` = 3 there.

The check
~~~~~~~~~

Every tracker entry asserts, at its last response beat, that the time from
the first cycle of its admitting slot is within the bound for the chain it
saw (assertion ``TermWhole`` in ``slh_tracker_entry_terms``). At admission
the tracker counts the live entries on the line by kind (peers, engine,
MakeUnique and MakeInvalid), a back-invalidation on the line, and the other
live transactions of the entry's class. A back-invalidation that sends the
entry back later is added when it happens. The figure is computed with the
contracts in force and ``TC_ENTRIES`` as the term checks take it, and a
clean to physical storage adds ``Wp``. ``W`` is not part of it, because the
check starts at the slot. The same function gives the figures of this
document, and ``dv/tests/lib/bounds.py`` gives the same numbers for the
tests.

For the first case below (a cluster read at ``TC_ENTRIES`` 1, with the
chain of the example) the bound comes to

.. code-block:: text

   W 63 + A 2 + 3 x H 52 + Hm 47 + B 47 + K 4 + S 46 + 2 x D 16 + V 12
   + I (56 uses + 45 turns) = 510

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
starts runs beside it and adds only its grants (`Older transactions`_).

An older transaction is live at our admission, so it is counted once in
``I(r)``, or as a predecessor if it is on our chain. A younger one never
gets ahead of us or of an entry ahead of us, except through the best-effort
turns of ``I(r)`` and the back-invalidation ``B``. Its victim read can
come ahead only with an older waiter's key, and is then counted with that
waiter.

Clean to physical storage releases its line once the line is in the memory
write queue. Only its own requester waits for the DRAM write response, so
it never adds write-queue time to anyone else's bound.

Time-critical entries
---------------------

A time-critical transaction is admitted only into a reserved tracker entry
of its own requester, in owned and reclaimed slots alike, and a cluster
holds at most ``TC_ENTRIES`` of them at once (interface specification,
Schedule). So the urgent transactions that can get ahead of ours at a
shared resource are those in the reserved entries of the requesters in
time-critical host masks, and never a pool entry. Waiting for a free
time-critical entry of its own happens before eligibility, so it is not
part of the measured latency, just like waiting for any reserved entry.

Back-invalidation work does not add contenders of its own. A
back-invalidation runs at the class and age of the entry that started it,
or of the oldest transaction waiting behind it, so urgent back-invalidation
work is counted with the time-critical transaction it belongs to or waits
for (`Grants ahead`_). Each AXI port in a time-critical host mask adds one
time-critical transaction.

``TC_ENTRIES`` resets to 1 for every cluster. Raising a field to 2 only adds
urgent contenders, and the bound must then be computed for 2. The table
gives the first case of the next section for both values, for a read and
with write data. The per-entry term figures of the term checks are given
for comparison.

.. list-table::
   :header-rows: 1

   * - ``TC_ENTRIES``
     - ``uT``
     - ``H``
     - ``S``
     - ``I(r)``
     - Cluster bound, read and with write data
     - Per-entry ``H`` and ``B`` of the term checks
   * - 1 for every cluster (reset)
     - 5
     - 52
     - 46, 47
     - 101
     - 510, 511
     - 147, 125
   * - 2 for every cluster
     - 9
     - 56
     - 50, 51
     - 216
     - 641, 642
     - 261, 207

At 2 the cluster's data channel waits for one more line (``Wch`` = 12, so
``H`` and ``S`` grow by 4), and four older time-critical transactions can
be off the chain, which adds their uses and their turns. The per-entry
figures of the term checks count every use in every wait, so at 2 their
``H`` and ``B`` grow more than the whole bound does.

Bounds under the reset table
----------------------------

The reset table gives cluster ``c`` slots 2c, 2c+8, 2c+16 and 2c+24. AXI
ports 0 to 2 get four evenly spaced slots, but AXI port 3 loses slot 31 to
the maintenance engine, so its longest gap is 16 slots. The engine owns only
slot 31. For the hn build we take a time-critical shareable region of the
four clusters and the engine, a best-effort shareable region for each AXI
port that holds the four clusters, that port and the engine, and a private
region of each AXI port and the engine. With ``TC_ENTRIES`` at reset that
gives the counts of the example in `Contenders`_ (``uT`` = 5). A cluster in
the first region and the engine are urgent there,
and the AXI ports are best-effort everywhere. The figures are those of the
chain terms with the reset contracts (snoop 24, CompAck 2). ``S`` is the one
with write data, because ``BOUND[r]`` must hold for every transaction of
the requester. ``n`` is the largest number of line reads over the chains
the requester can find. That is 2 for a cluster and 3 for the AXI ports
and the engine, which can find two MakeUnique or MakeInvalid operations
ahead among four peers.

.. list-table::
   :header-rows: 1
   :widths: 30 6 4 10 6 6 6 8 10 14

   * - Case
     - W
     - A
     - P x H
     - Hm
     - B + K
     - S
     - n x D
     - V + I
     - Bound
   * - Cluster, time-critical region
     - 63
     - 2
     - 3 x 52
     - 47
     - 51
     - 47
     - 2 x 16
     - 12 + 101
     - 511
   * - AXI port 0 to 2, best-effort shareable region
     - 63
     - 2
     - 4 x 100
     - 86
     - 51
     - 51
     - 3 x 16
     - 14 + 3329
     - 4044
   * - AXI port 3, same region
     - 127
     - 2
     - 4 x 100
     - 86
     - 51
     - 51
     - 3 x 16
     - 14 + 3329
     - 4108
   * - AXI port 0 to 2, private region
     - 63
     - 2
     - 0
     - 86
     - 0
     - 51
     - 1 x 16
     - 4 + 3541
     - 3763
   * - Maintenance engine, time-critical region
     - 255
     - 2
     - 4 x 52
     - 0
     - 51
     - 47
     - 3 x 16
     - 12 + 101
     - 724

A predecessor's ``H`` is taken with the longest ``Wch`` of its class over
the other requesters in the host mask. The best-effort predecessors of an
AXI port are the clusters, so their ``H`` is taken with a cluster's data
channel (56 cycles), while the port's own ``S`` uses its own (12). The
back-invalidation ahead of an AXI port's transaction has the port's class,
because the port's transaction is its oldest waiter or waits behind an
older one of the same region. A best-effort transaction counts all 15
other entries as older, so its ``I(r)`` is 9 x (15 - c) x 26 + 9 x c x 13 +
9 x 4 + 8 x T for a chain of ``c`` entries with ``T`` turn cycles. In the
private region there is no chain to take the place of older transactions,
so ``I(r)`` is larger there than in the shareable one.

In the pool build there is no back-invalidation and no snoop engine, but
the chain terms still count a snoop round, as the per-entry terms always
have. With a best-effort region of the eight ports and the engine (``P`` =
7, ``Wch`` = 28) that gives ``H`` = 72, ``Hm`` = 66, ``S`` = 67 with write
data and ``I(r)`` = 1458, and a bound of 2194 cycles for AXI ports 0 to 6,
2258 for port 7, whose fourth slot goes to maintenance, and 2391 for the
engine.

The table leaves out ``Wp``. A clean to physical storage, from a cluster or
from the engine, adds ``Wp`` (`Waits after admission`_) to the bound of its
own requester: 660 cycles for a cluster (its clean has no write data) and
874 for the engine. Nobody else waits for the copy or token it queues, because a
read of a queued line is answered from the queue. For the engine the
service term is its own line operation (``Hm``) and no other maintenance
operation can be ahead of it.

``Hm`` is the longest that one engine line operation holds its line. A
by-address operation runs the lookup, at most one snoop round to the
present clusters, and writes any dirty snoop data into the SLC or the write
queue. An SLC clean reads the SLC line instead of snooping and finishes
with the line once the copy is in the write queue. Clean to physical
storage also finishes with its line at the write queue. Its own completion,
and so the engine's latency for it, further waits for the DRAM writes of its
own line on the persist write ID, which is ``Wp``. One-line commands of clean to PoC and of clean and invalidate are
measured by ``make test`` (``test_maint_latency``), from the start write to
the completion interrupt, under cluster traffic. The other operations are
not measured yet.

Missed target
-------------

The requirement for a cluster in the first case is at most 384 cycles, and
that stays the target. The sound bound is 510 cycles for a read and 511
with write data, so the target is missed by 126 and 127 cycles. At
``TC_ENTRIES`` 2 the bound is 641 and 642.

The chain alone, with no grant ahead of any request, is 409 cycles for a
read:

.. code-block:: text

   W 63 + A 2 + 3 x H 52 + Hm 47 + B 47 + K 4 + S 46 + 2 x D 16 + V 12 = 409

That is 25 over the target before any interference. Two reads of the line
(one more than a chain with nothing that drops the line) cost 16, the
victim claims 12 and the lost lookup 4. Each hold also keeps its own lookup
and its grant cycle (4), because lookups do not run ahead, and the data
channel wait of its requester (8).

The other 101 cycles are interference:

* 56 for the uses of the four older time-critical transactions on the
  chain outside their holds (4 x 13) and of our own back-invalidation (4).
* 45 for best-effort turns, 39 cycles of turns that can be due at the
  requests of the critical path and 6 more among the grants of older
  transactions.

Victim reads go in the order of their keys, so those of younger
transactions are not in the bound. Lookups run ahead would take the lookup out of every
hold behind the back-invalidation. The turn term counts a due turn at every
request, which the design allows, so cutting it needs a change to the turn
rule, not to the analysis.

Directed worst case
-------------------

``test_latency_worst_case`` builds the longest case for cluster 0 under the
reset table. Cluster 0 becomes eligible one cycle after its slot 0 started
(``W`` = 63), and its ReadUnique of L waits behind an engine clean of L that
takes cluster 3's dirty copy to the write queue, a back-invalidation of L
answered in the contract's last cycle, and a ReadUnique of L from each of
clusters 1, 2 and 3. Every DRAM read takes exactly 40 cycles, every snoop is
answered at the contract's edge and every CompAck comes on the last cycle of
its contract. The AXI ports keep L out of the SLC until the engine's write
of L has left the write queue, so the first read of L on the chain goes to
DRAM at the 40-cycle limit, every later entry takes the line from the entry
ahead, and the test checks that L was read from DRAM only once. The
measured read becomes eligible behind a
time-critical read of its own cluster, so the test sets ``TC_ENTRIES`` to 2
for every cluster and its bound is the one for 2.

The case reaches every chain term. Its bound at ``TC_ENTRIES`` 2 is 641
cycles (the chain of the first case with one dropper assumed, so two line
reads), and the test measured 191 (`Measured results`_). The chain ahead is
admitted during our own slot wait, so ``W`` and the chain overlap. In that
run the last response beats of the chain came 42 cycles apart, against
``H`` = 56 with no grant ahead, and no interference came near its figure.

``test_latency_worst_case_chain`` builds the same chain with every cluster,
AXI port and the engine time critical, so 12 older time-critical
transactions, and derives its bound on its own from the terms for the chain
it builds (no dropper, and the back-invalidation passes its line, so one
line read): 744 cycles. It measured 231, the
chain's last response beats again 42 cycles apart, and L was read from DRAM
once.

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
63, and the bound for the first case above becomes 566.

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
owns slots, over each region that ``r`` can reach, and takes the largest.

1. Take ``W(r)`` from the active table.
2. Count ``uT`` and ``uC`` from the host masks of the time-critical regions
   and from ``TC_ENTRIES``. In a time-critical region the older
   transactions are the other ``uT - 1``, and in a best-effort region the
   other 15 entries. Before a field of ``TC_ENTRIES`` is raised, every bound
   is raised to its value for the new field first.
3. Take the other clusters and AXI ports in the host mask as ``P(r)``, and
   add ``Hm`` if the engine is in it and ``B`` and ``K`` if the region is
   shareable.
4. Take ``n = min(1 + d + b, P - d + 1)``, the largest over ``d`` from 0
   to the number of other clusters in the mask, with ``b`` 1 in a
   shareable region.
5. Take ``S`` with write data if ``r`` sends any, and add ``V`` and
   ``I(r)`` as in `Whole-transaction bound`_.
6. Add ``Wp`` (150 cycles) if ``r`` itself issues clean to physical storage
   to those regions.

A transaction keeps the class of its region lookup. To make a best-effort
region time critical, software disables the region, waits until every
transaction admitted under the old attributes has completed, and only then
writes the new class and enables the region again. Without that wait an
urgent transaction can join a chain behind a best-effort one, whose hold is
only bounded by the best-effort figures. The wait is over at the latest
after the largest best-effort bound of the requesters in the region's host
mask, counted from the write that disabled it.

Before setting ``SWAP``, software raises each ``BOUND[r]`` to its value
across the swap. After ``STATUS.swap_pending`` clears, it keeps that value
until every transaction that became eligible before the swap has
completed, which takes no longer than the bound across the swap itself. It then
writes the new table's value.

AXI bursts
----------

An AXI port sends each burst to the tracker as pieces, one per run of beats
in one line, and every bound above is the bound of one piece. The monitors
count pieces too, so ``MAX_LATENCY`` and ``OVER_COUNT`` of an AXI port are
per piece. A burst of ``N`` pieces is bounded by counting the pieces the
port offers while the burst is in progress.

We call the time from the eligibility of one piece of the port to the
eligibility of the next piece the port offers a turn. A turn takes at most

.. code-block:: text

   U(r) = L(r) + max(R, D)
   D    = 4 * (m + 1) + 2

cycles. The piece is answered within ``L(r)``, taken as the largest bound
over the regions of the lines of every piece the port offers while the
burst is in progress, which are the lines of the burst and of the ``K``
other bursts below. ``Wp`` is never part of it, because an AXI port issues
no clean to physical storage. A line in no region is answered with its error at
most ``W(r) + A + S`` cycles after eligibility. The port's own entry is
free again at most ``R`` cycles after that (the retire allowance in
`Measuring at the pins`_), and the next piece is already in the offer
register. A next read piece may also wait for a read buffer. Every piece
the port has in the tracker has been answered by then, so the R channel
frees all four buffers within ``D`` cycles, where ``m`` is the largest
number of beats in one piece of the burst and of the ``K`` other bursts
(4 for 16-byte beats, 64 for 1-byte beats). A next write piece may wait
for its W beats, which take at most ``m + 2`` cycles once a write buffer is free.
With 16-byte beats ``D`` is 22, which is less than ``R``, so
``U(r) = L(r) + R``.

The port offers pieces in the order they became ready, and a burst goes
to the back after each piece (interface specification, Admission and
order), so between two pieces of a burst every other burst offers at most
one piece. Let ``K`` be the number of
other bursts of the port, reads and writes, that are outstanding at some
time while ours is, at most 15. The last response beat of a read burst
leaves the home at most

.. code-block:: text

   T(N) = (N - 1) * (K + 1) * U(r) + L(r)

cycles after its first piece became eligible. With ``K`` = 0 this is
``N * L(r) + (N - 1) * R`` for 16-byte beats. A write burst can lose one
more turn per piece, because its next piece is not ready while it still
takes its W beats, and the pieces that become ready in the meantime go
first. Its bound is

.. code-block:: text

   T(N) = (N - 1) * (K + 2) * U(r) + L(r)

when the master gives every W beat as soon as the port takes it. A burst
of one piece has ``T(1) = L(r)`` whatever else the port is doing.

Before its first piece a burst waits for the turns of the other bursts.
When a read burst's AR handshake is in cycle ``t`` and no older read of its
ID is outstanding, its first piece is eligible by cycle
``t + 4 + (K + 1) * U(r)``. When the last W beat of a write burst's first
piece is accepted in cycle ``t_w`` and no older write is outstanding on the
port, its first piece is eligible by cycle ``t_w + 3 + (K + 1) * U(r)``.
When older writes are outstanding, ``t_w + 3`` is replaced by the later of
``t_w + 3`` and the B handshake of the youngest older write, because write
pieces are offered in W order. A younger read of the same ID starts its
first piece only after the older one has offered its last.

A verifier can bound a whole burst from the pins with these figures. With
``io_r_ready_i`` and ``io_b_ready_i`` held high and every W beat given in
the cycle the port can take it:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Burst
     - Latest last response on the pins
   * - Read, AR handshake in cycle ``t``
     - ``t + 4 + (K + 1) * U(r) + T(N) + 2 + 3 * (m + 1) + n``, where ``n``
       is the number of beats of its last piece. The ``3 * (m + 1)`` cycles
       are the R beats of up to three buffered pieces of other bursts that
       can go first.
   * - Write, last W beat of its first piece in cycle ``t_w``
     - B in cycle ``t_w + 3 + (K + 1) * U(r) + T(N) + 2 + K``. The last ``K``
       cycles are the B responses of other bursts that can go first.

For example, AXI port 0 in a private region has ``L`` = 3763 and ``R`` =
3691, so ``U`` = 7454 with 16-byte beats. A 256-beat INCR read of 16-byte
beats is 64 pieces. Alone on the port (``K`` = 0) its last line reaches the
port at most 63 x 7454 + 3763 = 473,365 cycles after its first piece became
eligible, and with one other burst outstanding (``K`` = 1) at most 2 x 63 x
7454 + 3763 = 942,967 cycles. A one-line read of another ID that arrives
behind it sees ``K`` = 1 and ``T(1)`` = 3763, so its last R beat is on the
pins at most 4 + 2 x 7454 + 3763 + 2 + 15 + 4 = 18,696 cycles after its AR
handshake, instead of waiting for the 64 pieces.

Measuring at the pins
---------------------

The monitors measure from eligibility to the cycle the last response beat
leaves the home, as the interface specification defines (Measured latency).
A testbench can bound each transaction from the pins, with the cycle
offsets of the interface specification (Measured latency). The start is
never before the request is complete at the port plus 4 cycles for a
cluster request, 3 after the last write-back data beat, 4 after an AXI AR
handshake and 3 after the last W beat of an AXI write piece. The end is the last response beat on the
pins.
For a stricter start the latency tests also take the latest of these
cycles:

* the last response beat of every earlier transaction of the same
  requester
* for a cluster, ``R`` cycles after the last response beat of its second
  most recent earlier transaction, and for an AXI port, ``R`` cycles after
  that of its most recent one, because an entry can stay busy that long
  after its response

The testbench keeps ``io_r_ready_i`` and ``io_b_ready_i`` high and grants
the clusters enough response and data credits. A transaction measured this
way has a latency of at most ``L(r)``, because the start is never before its
eligibility.

The retire allowance ``R`` covers what an entry still owes after its last
response beat: CompAck, the rest of its hold, the DRAM read whose data a
snoop already supplied, and its own back-invalidation. The
back-invalidation first waits for the victim line's chain, whose entry
ahead can be of either class, and runs at either class. So ``R`` is ``H``
of the entry's class, or ``Wlkp + 3 + H + B`` with the longer ``Wlkp``,
``H`` and ``B`` of the two classes for an entry that can start a
back-invalidation. Under the reset table that is 684 + 3 + 3691 + 2496 =
6874 cycles for a cluster and 3691 for an AXI port. It is a design figure like
the terms above.

Measured results
----------------

Every figure below was measured by ``make test`` on the joined design with
the seed of the test's list line. A maximum is the largest ``MAX_LATENCY``
of the requesters of the row over the test and its seeds, as the test logs
it, and the tests also hold it to the window the pins allow.
``test_dr11_table_swap`` gives the largest latency of a cluster across the
swap and ``test_maint_latency`` the longest engine command. Random traffic
seldom lines up the worst case, so these maxima show that the bounds hold in
the runs and catch large regressions. They do not replace the derivation.
The bound of a row depends on the test's region table, because the urgent
contenders are counted from it, and is the largest bound the test logs for
the requesters of the row (a read can have a bound a few cycles lower).

.. list-table::
   :header-rows: 1
   :widths: 30 30 20 20

   * - Test
     - Requester
     - Maximum (cycles)
     - Bound (cycles)
   * - ``test_latency_worst_case``
     - cluster 0, the directed worst case, at ``TC_ENTRIES`` 2
     - 191
     - 641
   * - ``test_latency_worst_case_chain``
     - cluster 0, the passing chain, every requester time critical
     - 231
     - 744
   * - ``test_latency_worst_case_axi``
     - AXI port 0, the directed worst case
     - 243
     - 601
   * - ``test_latency_random`` and its two seeds
     - clusters, AXI ports, engine
     - 94, 159, 265
     - 511, 4183 to 4247, 724
   * - ``test_latency_io`` and its two seeds
     - clusters, AXI ports, engine
     - 112, 125, 183
     - 996, 996 to 1060, 1209
   * - ``test_mixed_random`` and its two seeds
     - clusters, AXI ports, engine
     - 111, 170, 239
     - 996, 4219 to 4283, 1209
   * - ``test_latency_urgent_io`` and its two seeds
     - clusters, AXI ports, engine
     - 98, 158, 240
     - 846, 846 to 910, 1059
   * - ``test_latency_best_effort`` and its two seeds
     - clusters, best-effort AXI ports, engine
     - 135, 162, 265
     - 511, 3944 to 4008, 724
   * - ``test_latency_stress`` and its three seeds
     - clusters, AXI ports
     - 135, 171
     - 511, 3859 to 3923
   * - ``test_latency_writeback_storm`` and its two seeds
     - clusters, AXI ports
     - 105, 126
     - 438, 3859 to 3923
   * - ``test_mem_random`` and its two seeds
     - clusters, AXI ports
     - 119, 167
     - 996, 3895 to 3959
   * - ``test_dr11_table_swap``
     - clusters across the swap
     - 100
     - 567 for cluster 0, 511 for the others
   * - ``test_pool_random`` and its three seeds
     - pool AXI ports 0 to 6, port 7
     - 106, 161
     - 2753, 2817
   * - ``test_maint_latency``
     - maintenance engine, one-line commands other than clean to physical
       storage, from the start write to the done interrupt
     - 275
     - 724

The largest maximum against its bound is the directed AXI worst case, 243
cycles against 601, about two fifths. The term checks and the
whole-transaction check passed in every test of the table, so no single
term and no transaction went over its figure either.
