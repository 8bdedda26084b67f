Architecture
============

Slope-HN is the home for a range of shared memory. Four CPU clusters and
four IO-coherent AXI masters send it their requests, and it answers every one
of them within a bound that we can compute in advance. It follows the usual
arrangement of a non-inclusive hierarchy with a separate snoop filter and a
memory-side system-level cache at the point of coherence ("Hardware
coherency concepts", section 8.2). What it adds is a time-division admission
schedule, so that the time-critical clusters never queue behind best-effort
traffic for longer than their own table allows.

The whole block runs on one clock at about 64 MHz and has one reset. The
interface seen by a cluster, an AXI master, DRAM and software is specified
in `Interface <interface.rst>`_, and the worst-case latency is derived in
`Latency bound <latency.rst>`_.

.. code-block:: text

   cluster 0..3 --> cluster port --+
   AXI 0..3     --> IO port -------+--> region --> TDMA ------> tracker --+--> lookup: filter + SLC tags
   maintenance  -------------------+    lookup     scheduler   16 entries  +--> snoop engine --> clusters
                                                                            +--> SLC data, 2 banks
   APB --> registers, monitors                                              +--> memory port --> DRAM

Builds
------

There are two builds from the same units. The hn build (``slh_hn_top``) is
the full coherent home node. The pool build (``slh_pool_top``) has eight AXI
ports, no cluster ports and no snoop filter or snoop engine. It shares memory
between masters that do not cache it, and it keeps the SLC, the schedule and
the latency bound. Both builds take the SLC size as a parameter (128 KiB, or
32 KiB for layout), and the hn build also takes the filter size (4,096
entries, or 1,024 for layout).

Both tops instantiate one core (``slh_home_core``), which holds every unit
except the cluster ports and the snoop engine. The hn top places those two
beside the core and links them to it through one packed struct each way
(``cluster_i`` and ``cluster_o``). In the pool build the build parameter
leaves the filter arrays out of the lookup pipeline and numbers the eight AXI
ports from requester 0, and every cluster-only path of the shared units
(snoop rounds, back-invalidation, CompAck timers, the snoop log and the filter
and snoop counters) sees constants. The pool top holds ``cluster_i`` at zero
and leaves ``cluster_o`` open.

We keep those link ports in the pool build on purpose. A SystemVerilog module
has one port list for every parameter value, and the core, the tracker and the
register block serve both builds, so a port that only hn uses cannot leave the
pool build while they stay shared. Synthesis removes everything behind the
zero link instead. In a synthesis of the pool build at full size with its
module levels kept (``make synth-units-pool``), the only cluster-side state
left is the three registers that the register map keeps in both builds
(``SNOOP_TIMEOUT``, ``COMPACK_TIMEOUT`` and ``TC_ENTRIES``, 24 flops). No
register of a snoop round, a back-invalidation, a CompAck timer, the snoop log
or the filter and snoop counters remains, and the tracker's snoop-round
arbiter is gone.

Life of a transaction
---------------------

Ports
~~~~~

A request first lands in its port. The cluster port decodes the six cluster
channels, hands out request and write-back credits for the buffer space it
really has, and keeps write-back lines in its two line buffers. Either
way, the port offers its oldest request to the scheduler only once the
request is complete, meaning its write data is buffered and room for its
response is reserved. From then on the home never has to wait for the
requester.

The AXI port holds up to 16 bursts and cuts each one into line pieces,
where a piece is the run of beats that falls into one line. Each piece is
its own tracker transaction, so a 256-beat INCR of 16-byte beats becomes 64
transactions that flow through admission one after another while the port
keeps accepting and answering bursts of other IDs. Reads are split ahead of
time by ``slh_io_split``, which steps one line per cycle. Pieces enter
admission in arrival order, so a short read behind a long one waits for the
long one's pieces to be admitted, but its data and response do not wait for
the long one's R beats. Write pieces form
as their beats arrive in ``slh_io_wdata``, which merges each beat into a
line buffer with its strobes. ``slh_io_offer`` gives every piece on offer or
in the tracker an entry of its piece table, whose number is the tag the
tracker sees, and holds a piece back while another piece of the port has
the same line in the tracker. ``slh_io_rdata`` keeps read lines until the R
channel has sent them, one piece at a time, and only the oldest piece of a
burst may go, because pieces can come back out of order.

We size the buffers from the tracker partition. The piece table has one
entry per tracker entry the port can hold plus one for the offer (5 in the
hn build, 9 in the pool build). The four read buffers match the four entries
an hn port can hold. A write buffer is free again once the tracker has read
the line, which happens soon after admission, so four write buffers keep W
moving while earlier pieces wait for their slots. None of them has to hold a
whole burst.

Admission
~~~~~~~~~

The scheduler runs a frame of 32 slots of 8 cycles. Each slot of the active
table belongs to one requester. At the first cycle of a slot, the owner is
admitted if it has a complete request and a free tracker entry of its own
that the request may take. If not, the slot is reclaimed and a round-robin
arbiter gives it to another requester that is ready. Each cluster has two
reserved tracker entries, each AXI port and the maintenance engine one, and
three more form a pool that only best-effort requests in reclaimed slots may
use. Because the pool never decides whether an owner gets its own slot,
best-effort traffic that drains the pool cannot push a cluster out of its
slot.

Time-critical requests never enter the pool. We do this for the latency
bound, which grows with the number of time-critical transactions that can
be in flight at once, because every one of them can get ahead of ours at
every shared resource behind the tracker. With the pool closed to them,
that number is the reserved entries of the requesters in time-critical host
masks. ``TC_ENTRIES`` cuts it further. At 1, its reset value, a cluster
keeps at most one time-critical transaction in flight, and its second
reserved entry is left to its best-effort requests. For example, with the
four clusters and the engine in the time-critical host masks, at most 5
time-critical transactions are live at the reset value and at most 9 with
every cluster at 2.

The scheduler keeps, per tracker entry, whether it holds a time-critical
transaction and which region it was admitted under. The first gives each
cluster's count against its limit, and the second drives ``REGION_BUSY``,
which software polls before it rewrites a region.

One admission per slot also means the rest of the block sees at most one
new transaction every 8 cycles, which sizes everything behind it.

Region lookup
~~~~~~~~~~~~~

The scheduler must know the class of each head before the slot starts, so
the region lookup sits in front of it. In every cycle, ``slh_region``
compares the head of each of the nine requesters against the 16 regions and
registers the result, which the scheduler uses in the next cycle. A new head
is therefore eligible one cycle after it appears. The region says which
requesters may use it, whether it is shareable (tracked by the filter) or
private, whether it is time critical, and which SLC ways its fills may use.
A miss or a requester outside the host mask is answered with an error and
has no other effect, and such a request counts as best-effort.

The admitted record already carries its region, so it goes from the
scheduler's output register straight into the tracker. The admission
pipeline (``A``) is two cycles, the scheduler's register and the tracker's
line compare. A lookup after admission would have cost the same cycle
there instead, and it could not have told the scheduler the class.

Tracker
~~~~~~~

The tracker has 16 entries and is where the order of transactions on a line
is decided. A new entry compares its line against every live entry. If the
line is free, the entry is released at once. If not, it joins the end of
that line's chain and is released when the entry ahead hands the line over.
An entry hands the line over when its last response beat has left and its
CompAck is in (or its timer ran out), provided its writes into the memory
write queue have been taken and any unused SLC way is given back. An SLC
write it still owes for the line does not hold the line. The entry stays on
the chain until that write is taken, its way stays pinned, and the entry
behind waits for it before it reads or writes the line in the SLC or DRAM,
so writes of a line still reach the SLC in chain order. For example, a
cluster write-back hands the line over as soon as its Comp has left, and the
ReadShared behind it runs its lookup and snoop round while the write-back's
line is still waiting for the SLC data port, then reads the written line. An
entry stays allocated a little longer, until its back-invalidation and any
DRAM read it started have also finished.

Write-queue writes still hold the line, because the DRAM read of the entry
behind is issued with its lookup answer and must find the queued line.

The entries share the port buffer read, the lookup pipeline, the snoop
round issue, the SLC data port and the port into the memory write queue,
each of which takes one request per cycle. An entry is urgent when its
region is time critical, and an age matrix records which of any two entries
was admitted first. Every one of these resources uses the same class
arbiter (``slh_class_arb``). It grants urgent requests first and the oldest
admission first within a class, and gives best-effort work a turn after 8
urgent grants in a row, so both classes have a bound and a transaction
admitted after ours never gets ahead of ours in its class. A
back-invalidation runs with the class and age of the entry that started it,
or of the oldest transaction waiting behind it on the victim line. An SLC
victim read goes in the same order, with the class and age of its entry or
of the oldest entry waiting for the victim line, whichever is ahead.
The memory port issues DRAM read addresses with the same arbiter, and each
requester's response and data channels use it too, where only the
transaction's own class and age count. A data line that has started keeps
its channel for all four beats. `Latency bound <latency.rst>`_ counts every
one of these waits.

Line passing
~~~~~~~~~~~~

Once an entry has settled, it offers the newest value of its line to the
entry right behind it on the chain, and that entry takes it before it is
released. The line travels over the port buffer bus, which every entry can
already capture, in the class of the offering entry. When an entry waits
behind it, the offering entry hands the line over only after the pass. An
entry that took a line reads neither the SLC nor DRAM for it. It still
snoops the clusters the filter names, and any data its own round returns,
dirty or clean, replaces the passed line on every beat. So along a chain
only the first entry that needs the data reads it, and every later one gets
it from the entry ahead. SLC clean line operations are the exception. They
still read a dirty SLC way, because they copy the SLC's own line, which can be
older than the passed line when a cluster holds the line dirty. If the
entry ahead has nothing to pass, the entry behind reads the SLC or DRAM
after the claims ahead have ended, as above. What each class passes on:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Class
     - Passes on
   * - ReadShared, ReadUnique, IO and non-snoopable reads, CleanUnique that
       lost its copy
     - The line it answered with (its own snoop data, else the passed line,
       else the SLC or DRAM line)
   * - WriteBackFull and WriteCleanFull once admitted, full-line IO writes
     - The line it wrote
   * - Partial IO write
     - The merged line when it had a whole line under its strobes (snooped,
       passed, or read from the SLC or DRAM). Nothing when it wrote only its
       strobed bytes into an SLC hit, because the newest line is then only
       in the SLC.
   * - CleanUnique with its copy, CleanShared, clean to outer cache,
       CleanInvalid
     - The dirty line its snoop brought, which it also writes. The passed
       line unchanged when its round brought no data. Nothing when the round
       brought data that the class does not keep.
   * - MakeUnique
     - The dirty line its round brought, which it also writes, else the
       passed line unchanged
   * - MakeInvalid
     - The passed line unchanged when the round brought no data. Nothing
       when it brought data, because the class drops that data and the
       passed line can be a clean copy of it, so only the SLC or DRAM line
       is current.
   * - Superseded write-back, Evict
     - The passed line unchanged
   * - Clean to physical storage
     - The line it copied to the write queue (snoop data, the passed line
       or the SLC line), else the passed line unchanged
   * - SLC clean and clean-and-invalidate line operations
     - The dirty SLC line it copied to the write queue, else the passed
       line unchanged
   * - Back-invalidation
     - The line its round brought, else the line it took from the entry
       ahead of it on the victim line, else nothing
   * - A read whose DRAM data came back with an error
     - The error. An entry behind that needs the data answers with
       ``ErrData`` without reading again, and a full-line write ends it.
   * - Any class whose snoop round timed out
     - The whole line it writes (dirty round data that came in time), else
       nothing, not even a DRAM error. Its own line can hold beats of the
       late answer, or a passed line whose only dirty holder answered late.
       A back-invalidation that writes nothing makes an empty pass instead,
       and an entry that took a line before it was sent back behind it
       drops that line and reads for itself.

An entry that took a line and misses the SLC fills its way with that line,
and its lookup marks the way dirty. The line can be a cluster's data that
DRAM lacks. For example, a ReadUnique that snooped a dirty owner finds
every allowed way pending and fills nothing, and a non-snoopable read
behind it, which snoops nobody, takes the owner's line from it. The pass
always arrives before the hand-over, which the lookup waits for, so the
lookup knows of the pass. The way is dirty even when the passed line came
from DRAM. That costs one DRAM write later, which the write queue's budget
already allows, because it counts a victim for every transaction that
fills a way.

A pass adds no line storage. The offering entry drives its own buffer, or
its write line after a merge, onto the bus through one shared multiplexer,
and the taking entry loads it into its own buffer, where the bus is one more
input beside the SLC, DRAM and snoop data.

A back-invalidation sits on the chain of its victim line like an entry, and
it passes the line in the same way. It waits for the entries on the victim
line that had passed the lookup when it was placed, and it takes the line
from the last of them before its round starts. Its round data then replaces
that line on every beat, and once the round has ended it offers the result
to the first entry behind it. The pass runs beside the SLC lookup and write
of its dirty data, and the back-invalidation keeps its claim until the
entry behind has taken the line. The line is kept in the entry's second
buffer, which a class that can allocate a filter entry never uses for write
data, and it crosses the bus with the class and age of the
back-invalidation.

For example, cluster 1 reads V and its entry reads V from DRAM. Cluster 2's
read of another line then evicts V from the filter while cluster 1's entry
still holds V, and cluster 3's read of V arrives behind the
back-invalidation. The back-invalidation takes cluster 1's line, snoops
cluster 1, which answers without data, and passes the line to cluster 3's
entry, so DRAM is read once. Had cluster 1 stored to V after a ReadUnique,
its dirty data would have replaced the taken line and reached cluster 3.

The entry behind a back-invalidation therefore reads the SLC or DRAM only
when the round brought no data and the back-invalidation took no line.
That happens when no entry on the victim line had passed the lookup when
the back-invalidation was placed, when the last such entry had nothing to
pass (see the table), or when it had already handed the line over without
a successor. An entry that took a line and is then sent back behind a new
back-invalidation, because it had not yet passed the lookup, keeps that
line. It is still the newest value unless the back-invalidation passes
another, which then replaces it.

Lookup pipeline
~~~~~~~~~~~~~~~

A released entry reads the filter set and the SLC tag set of its line. The
SRAM outputs are registered first, because the macros are slow at the slow
corner. In the next stage a class table decides the snoop round, the state
to grant where that is known already, the new filter entry and the SLC work,
and the pipeline writes the new filter and tag state right away. So both
arrays always hold the final state of the last transaction on a line, and
the filter is always a superset of the real copies. A fill gets its dirty
bit here too, before its data arrives. A read fill is dirty when its line
can differ from DRAM, which is when the round snoops the owner or the entry
holds a line passed along the chain (see `Line passing`_).

Both arrays are two-port SRAMs (``slh_ram_2p``). One port reads the set of
the lookup entering the pipeline and the other writes back the set of the
lookup that left it a cycle earlier, so the write-back never takes a read
cycle and a new lookup can enter in every cycle. A set written back reaches
the RAM two cycles after the read of the lookup right behind it, so up to
three lookups ahead can still have a write of the same set on the way. We
keep the images of those three in registers and give the newest one to the
lookup in its second stage instead of the RAM data. The kit's macros do
not resolve a read and a write of one row in the same cycle, so a read of
the row being written is left out, and its image comes from those
registers too.

For example, lookups A, B, C and D of one set enter in cycles 0 to 3. B
takes A's image straight from the stage that computes it. C takes A's image
from the write register and B's from the stage, and the newer one wins. D's
read in cycle 3 is left out when A writes its set, because that write is in
the RAM in the very same cycle, and D takes C's image.

When a cluster read needs a filter entry and the set is full, the lookup
also picks a victim line and hands its presence bits to the entry, which
back-invalidates it alongside its own work. If the victim line is in the
SLC, the entry also keeps its way pinned until the back-invalidation is
over, and the lookup's own fill skips that way. A filter set always lies
inside one SLC set (an elaboration check), so the victim's SLC copy is in
the tag set the lookup has just read. We compare every filter line with
every SLC tag in parallel, and the tag store chooses a fill way for each
filter way that could be the victim. The victim choice then only selects
one of them, which keeps the compare and the fill choice off its path.

An entry on a new filter victim line, or on a new dirty SLC victim line,
that has not passed its lookup is sent back to wait for the victim's
back-invalidation or victim read. The tracker learns of the victim only
with the answer, three cycles after the evicting lookup entered, so the
lookup itself compares the line of every lookup in stage 2 with the
victims of the four lookups before it. A match is answered as a retry
and writes neither array. That covers every lookup accepted up to the
cycle after the answer. An entry that is still waiting for its grant then
withdraws its request, because a grant in any later cycle would be past
the compare. For example, a best-effort read of V that loses the lookup to
four time-critical reads in a row, while the read just ahead of them
evicts V, withdraws its request in the cycle after that read's answer and
asks again once the back-invalidation of V has ended.

Snoop engine
~~~~~~~~~~~~

The snoop engine sends a round to every target cluster, collects one
response from each, and passes owner data beat by beat to the tracker. Each
round has a timer for the 24-cycle snoop contract. A cluster that misses it
is logged and left out, and the requester gets an error instead of a
possibly stale line.

The round passes one register on each side of the cluster. A round leaves
the tracker's round arbiter in the cycle of its grant and is registered in
the engine, which drives the snoop pins straight from that register. We keep
it so that the pins are driven from a flop, because they get only 70% of
the period after the cluster's budget and the round arbiter sits in front.
On the way back there are two. The port registers the answer and its beats
at the pins, and the engine registers the beats it passes to the tracker
and the report of each finished round. The first stays because the input
budget leaves no room for the crossing check. The second stays because the
crossing check (a read of the snoop's line by identifier, a compare with
the port's write-backs and the replay multiplexer) already takes about 8
ns at the slow corner in a synthesis of the port alone. Reporting a round
in the cycle its last beat arrives would put the engine's round completion
and quarantine update behind that check in the same cycle.
CompAck takes no register at all. It goes from the pins to the tracker entries' tag compare, which is
short, so a line is handed on one cycle after its CompAck arrives.

Each of the 32 rounds has its own done wires to its tracker entry, one set
for the entry's own round and one for its back-invalidation. A round
reports in the cycle after it finishes, whatever other rounds finish with
it, so the report is no shared resource and adds no wait to the bound. For
example, when the owners answer the reads in entries 1, 13 and 0 in the
same cycle, all three entries see their done together, and the
requester's data channel then sends the lines oldest first.

The timer is set at the pins and allows for the cluster port's fixed stages.
When an answer without data crosses a buffered write-back, the port sends
the converted answer in the cycle it would have passed the plain one and
replays the line behind it, so an answer in the last cycle of the contract
still completes in time. Each of the port's two write-back buffers replays
on a snoop data lane of its own, and the cluster's own snoop data has a
third, so a crossing never waits for the data channel. Two crossings and
an own transfer can be in flight at once. The tracker entries therefore
take snoop beats from 12 lanes, three per cluster. The engine reports
every timeout to the cluster ports as well, in the cycle the entry gets
its done, as a mask of the identifiers each cluster missed. A port only
lets a crossing supersede its write-back while the round is in time. A
crossed write-back that was already admitted keeps its place on the chain,
but its data is treated as stale, because a transaction between it and the
snooper may have written a newer line. When a cluster really is late its
write-back stays live and writes the line into the SLC, and the dropped
late answer takes no data with it.

The timeout log and the interrupt are off the latency path, so they take
one timeout per cycle. Rounds open one per cycle and expire a fixed time
later, so two of them time out in the same cycle only when software lowers
the contract while they are open. A timeout waits in a flag of its round
and reaches the log in round-robin turn. A waiting timeout whose
identifier is about to open a new round goes to the log in that cycle,
because the new round overwrites the line it logs. No timeout is dropped,
and assertions in the engine check that a flag is never set twice or
cleared before its log event.

SLC and memory port
~~~~~~~~~~~~~~~~~~~

The SLC has two banks on the low set bit. Each access reads or writes a
whole line with byte enables. A way that an entry will still read or write
is pinned and cannot be chosen as a victim. Dirty victims go through a
victim buffer into the memory write queue. The memory port issues reads with
the tracker entry as ARID and writes in queue order on write ID 0. The queue
holds whole lines only, because a partial IO write reads its line and merges
its bytes in its tracker entry first. While a line is on its way to DRAM, it
stays visible to reads in the victim buffer or the write queue, and a read
of it gets the newest copy from there, whole, on a path of its own, without
waiting for DRAM. The queue keeps its tags and pointers in registers and its
line data in two banks of two-port SRAM, even slots in one and odd slots in
the other. Port A of a bank only writes and port B only reads. A tracker line
and a victim taken in the same cycle go to neighbouring slots, so each bank
takes at most one write per cycle. W is sent from a two-line buffer that port
B fills ahead of the burst, and a line that enters an empty queue goes into
the buffer straight from its push, so W bursts still follow each other
without a gap. The copy of a clean to physical storage goes out on write
ID 1 as soon as no older write of its line is at DRAM, ahead of the queue.
It drops the older writes of its line that have not been sent, and a later
write of its line waits for its B, so DRAM still applies the writes of a
line in order. Its requester therefore waits for at most two DRAM writes
and not for the queue. A clean with nothing dirty leaves only a persist
token in the port, which completes at the B of the youngest write of its
line queued ahead of it, after making that write a persist write if it has
not been sent.

Maintenance engine
~~~~~~~~~~~~~~~~~~

The maintenance engine is requester 8 and behaves like a port that makes
up its own requests. A command from the registers feeds a line source,
which either counts through an address range or walks the SLC tags. The
walk asks the lookup pipeline for one tag set at a time and gets it in any
cycle where no tracker lookup is accepted, so it never delays a
transaction. The set comes back two cycles later through the same
forwarding as a lookup, so it is the newest image of the set. We register it, compare the
eight tags with the region range or the way mask, and hand the matches on
one per cycle.

Each line becomes an ordinary request of class CleanShared, clean to
physical storage, CleanInvalid, MakeInvalid, SLC clean or SLC clean and
invalidate. The engine offers it to the scheduler like a port head and
keeps a small table of the lines it has in the tracker, indexed by the
transaction tag. The table has one row for every tracker entry the engine
can get (its reserved entry and the pool) plus one for the offered head, so
the engine never waits for a row. Lines of one command are all different,
so there is never a second operation on a line in flight. The two SLC
classes read the line from the SLC when it is dirty and put it into the
memory write queue, then finish with the line. For clean to physical
storage we watch the memory port's persist completions of requester 8 and
match them by line, which is how a DRAM write error reaches the engine's
error log.

Tracker line storage
~~~~~~~~~~~~~~~~~~~~

Every tracker entry keeps its lines in registers (``slh_tracker_entry_data``).
The own line collects the data that the transaction answers with or passes on,
and the second line holds the port's write line or the line of a
back-invalidation, never both. The byte mask says which bytes of the write
line the port sent.

.. list-table::
   :header-rows: 1
   :widths: 22 12 33 33

   * - Array (each entry)
     - Bits, 16 entries
     - Written
     - Read
   * - Own line (``u_data/data_q``)
     - 8,192
     - One beat of the own snoop round, from any of the 12 snoop data
       lanes, or a whole line from the SLC, the write queue or the port
       buffer bus (a passed line), or one DRAM beat. One of these per cycle.
     - A beat per cycle by the requester's data channel, and whole by the
       SLC data port, the write-queue port and the port buffer bus
   * - Second line (``u_data/alt_q``)
     - 8,192
     - A whole line from the port buffer bus (the port's write line, or the
       line a back-invalidation takes), or one beat of the
       back-invalidation's round from any lane
     - Whole, merged under the byte mask into the write line, or as it is
       by a back-invalidation's SLC write, write-queue write or pass
   * - Byte mask (``u_data/wmask_q``)
     - 1,024
     - With the port's write line
     - With every read of the write line

Each array is past the RAM wrapper's limit of 4,096 bits, but macros would
not serve it, because of how it is used. The entries run side by side, so in
one cycle up to 12 entries take a snoop beat, one more takes an SLC line, one
a write-queue line, one a DRAM beat and one a passed line, while three
others give out a whole line (SLC data port, write-queue port, pass) and up
to nine give out a response beat. A macro has one or two ports, so a shared
array would have to make these wait, and each wait would land in the snoop
round, the pass or a response beat, all of which are in the bound. Banked by
entry, a line that is read whole in one cycle takes eight
``RM_IHPSG13_1P_64x64_c2`` with one of their 64 words used, which for the
32 lines comes to 256 macros and about 12.9 mm², three times the whole
tracker in registers (4.14 mm² in a synthesis of the tracker alone). A macro
output would also have to be registered, one more cycle on every pass, SLC
write and response beat. So the lines stay in registers, and we keep the
logic around them small instead.

Only the owner answers a snoop with data, so each of an entry's two rounds
has at most one lane carrying its data in a cycle. Each entry therefore
picks its own round's beat and its back-invalidation's beat from the 12
lanes with a one-hot select on the lane's entry and round fields, and writes
the 128-bit beat into its place in the line. We keep the lanes apart up to
the entries because the three lanes of a cluster can all carry beats in one
cycle (its own snoop data and two crossing replays), so merging them first
would make a round wait. On the way out, each requester's data channel takes
its beat only from the entries that the partition lets that requester hold
(for example entries 2, 3 and the pool 13 to 15 for cluster 1), as an AND-OR
over their grants, and never reads all 16.

A synthesis of the tracker alone at the layout sizes (32 KiB SLC, 1,024-entry
filter, ``make synth-module MODULE=slh_tracker``) shows the effect of these
selects. Each row adds its change to the one above, and the area is
standard-cell area at the slow corner.

========================================= ============ ============ ==========
Tracker alone (``slh_tracker``)           Cells        Registers    Area
========================================= ============ ============ ==========
Whole line built per lane, read by index  490,931      24,466       6.03 mm²
One-hot beat select per round             347,016      24,466       4.42 mm²
Response beat from the partition only     318,669      24,466       4.14 mm²
========================================= ============ ============ ==========

The worst slack that synthesis estimates for the tracker alone, with the
port budgets of the SDC, is -0.07 ns in the first row and -0.17 ns in the
last, both on paths from an entry's chain state to the port buffer index
(``buf_index_o``), which these changes leave as they were.

Port line storage
~~~~~~~~~~~~~~~~~

The ports keep their lines in registers. The RAM wrapper places an array in
macros only when it holds more than 4,096 bits, and every line array of a
port is below that. The table lists them per port, with the way each one is
used.

.. list-table::
   :header-rows: 1
   :widths: 24 12 32 32

   * - Array
     - Bits
     - Written
     - Read
   * - IO port read lines (``u_rdata/data_q``)
     - 2,048
     - One beat per cycle from the tracker's data bus, four lines
     - One beat per cycle by R, any beat of a full line, in the same cycle
       as a fill of another line
   * - IO port write lines (``u_wdata/data_q``)
     - 2,048
     - One W beat per cycle with its byte enables, four lines
     - A whole line in one cycle by the tracker's port buffer read
   * - IO port write strobes (``u_wdata/strb_q``)
     - 256
     - ORed with the strobes of every W beat
     - Whole, with the line, and by the offer for the piece at the head
   * - Cluster port write-back lines (``u_wb/data_q``)
     - 1,024
     - One beat per cycle from the data channel, two lines
     - A whole line in one cycle by the tracker's port buffer read, and beat
       by beat onto the snoop data channel when a snoop crosses the
       write-back

Macros would not pay for these arrays even above the wrapper's limit. The
kit's smallest macros have 64 words, and they are at most 64 bits wide (32
for the two-port ones), while a port array is a few lines deep and is used a
beat or a whole line at a time. The IO port's read lines can be written and
read in the same cycle, so they would need two-port macros, at least four
``RM_IHPSG13_2P_64x32_c2`` for a 128-bit beat. Those take 0.21 mm² before
halos with 16 of their 64 words used, more than the 0.18 mm² of the whole
read data block of one port in registers in a synthesis of the port alone,
and their output would have to be registered, which puts one more cycle
into every R beat. A write line with its strobes is 576 bits read in one
cycle, which takes at least nine single-port macros of 64 bits (0.45 mm²,
with four of their 64 words used), and a single-port macro could not take a
W beat in the cycle of the tracker's read. The same holds for the cluster
port's write-back lines, which the tracker also reads whole.

Neither port copies the line that the tracker reads into an output
register. Each registers the index of the buffer and drives the port buffer
bus from the buffer itself in the next cycle, when the tracker takes the
line. The read frees the buffer, but a W beat or a new write-back writes
into it at the end of that cycle at the earliest, so the line is still
whole when it is taken (the cluster port asserts this as
``read_line_not_written``). The tracker sees the same line in the same
cycle as with an output register, and the ports keep one or two bits of
index instead of 576 bits of line and strobes in an IO port and 512 bits of
line in a cluster port. In a synthesis of the cluster port alone the copy
was worth this much:

=========================================== ========== ========== ==========
Cluster port alone (``slh_cluster_port``)   Cells      Registers  Area
=========================================== ========== ========== ==========
Buffer line copied into an output register  15,519     3,460      0.276 mm²
Buffer line driven by a registered index    14,322     2,949      0.245 mm²
=========================================== ========== ========== ==========

Examples
--------

ReadUnique that meets a dirty owner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Cluster 2 holds line L as UD. Cluster 1 wants to write L and sends
ReadUnique.

1. The request waits in cluster 1's port for cluster 1's next slot and is
   admitted into one of cluster 1's two reserved entries.
2. The request's region, found while it waited, is shareable, and the
   tracker finds no other entry on L, so the entry is released two cycles
   after admission.
3. The lookup finds L in the filter with cluster 2 present and owner. It
   misses in the SLC and takes a fill way, which it marks dirty because the
   round snoops the owner. It writes the filter entry as cluster 1 only,
   owner cluster 1, and starts a DRAM read at once in case no snoop data
   comes.
4. The snoop engine sends SnpUnique to cluster 2, which answers "I, data,
   dirty" with four beats.
5. The snoop data wins over the DRAM data, which is dropped when it
   arrives. Cluster 1 receives four beats with state UD, and the same line
   is written into the fill way. The way stays dirty, because DRAM does not
   hold that line, and a later SLC clean writes it to DRAM even after a
   MakeInvalid has dropped cluster 1's copy.
6. Cluster 1 sends CompAck, and the next transaction on L may start.

If cluster 2 had missed the snoop contract, cluster 1 would get an error
with no data, and the filter would be rewritten to keep cluster 2 as the
owner, because cluster 2 may still hold the only dirty copy.

IO write of a full line held dirty
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An AXI master writes all 64 bytes of L as a snoopable write while cluster 0
holds L as UD. The port merges the beats into one line and offers it. After
lookup, cluster 0 is sent SnpCleanInvalid and answers with its dirty data,
which is dropped because every byte is about to be replaced. The new line is
written into the SLC, the filter entry is invalidated, and the master gets
OKAY. A partial write goes the same way, except that the strobed bytes are
merged over the cluster's dirty data.

Units and files
---------------

.. list-table::
   :header-rows: 1
   :widths: 18 36 46

   * - Folder
     - Files
     - Contents
   * - ``rtl/pkg``
     - ``slh_pkg.sv``
     - Shared sizes, encodings, channel structs and reset tables
   * - ``rtl/include``
     - ``slh_assert.svh``
     - Assertion macros used by every module
   * - ``rtl/common``
     - ``slh_rst_sync``, ``slh_ram_sp``, ``slh_ram_2p``, ``slh_fifo``,
       ``slh_rr_arb``, ``slh_class_arb``, ``slh_age_matrix``
     - Reset synchronizer, single-port and two-port RAM wrappers and small
       primitives
   * - ``rtl/port``
     - ``slh_cluster_port``, ``slh_cluster_wb``, ``slh_io_pkg``,
       ``slh_io_port``, ``slh_io_split``, ``slh_io_wdata``, ``slh_io_offer``,
       ``slh_io_rdata``
     - Cluster port adapter with the write-back crossing check, and the AXI
       IO port with its burst splitting and line buffers
   * - ``rtl/adm``
     - ``slh_adm_pkg``, ``slh_tdma``, ``slh_region``
     - Schedule tables, slot admission and reclamation, region lookup
   * - ``rtl/core``
     - ``slh_core_pkg``, ``slh_tracker``, ``slh_lookup``,
       ``slh_lookup_store``, ``slh_coh_table``, ``slh_filter``,
       ``slh_slc_tags``, ``slh_snoop``, ``slh_slc_data``, ``slh_mem_port``
     - Tracker and hazard chains, lookup pipeline with the filter and SLC
       tag arrays, snoop engine, SLC data banks and memory port
   * - ``rtl/maint``
     - ``slh_maint_pkg``, ``slh_maint``, ``slh_maint_source``,
       ``slh_maint_regs``
     - Maintenance engine: command registers, line source with the SLC tag
       walk, and the table of its lines in flight
   * - ``rtl/regs``
     - ``slh_regs``, ``slh_monitor``, ``slh_logs``
     - APB register block, latency monitors, event counters and error logs
   * - ``rtl/top``
     - ``slh_hn_top``, ``slh_pool_top``, ``slh_home_core``, ``slh_top_pkg``
     - The two top levels, and the core that both instantiate, which holds
       every unit but the cluster ports and the snoop engine. The hn top
       places those two and links them to the core through one packed struct
       each way (``cluster_i``, ``cluster_o``), which the pool top leaves idle.
   * - ``sw``
     - ``slh_regs.h``
     - Register header for software

The pool build has no cluster ports, no snoop engine and no snoop filter.
