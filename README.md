# Slope-HN

Slope-HN is a time-predictable coherent home node and shared memory pool for
four CPU clusters and four IO-coherent AXI4 masters, written in
SystemVerilog. It has a 4,096-entry 8-way snoop filter, a 128 KiB 8-way
memory-side SLC, a 32-slot TDMA admission schedule with slack reclamation,
a maintenance engine, latency monitors, and a worst-case latency for every
admitted transaction that is derived in the documentation. It runs on one
clock near 64 MHz and targets IHP SG13G2 with its SRAM macros.

```
 cluster 0..3 --> cluster port --+
 AXI 0..3     --> IO port -------+--> TDMA      --> region --> tracker ----+--> lookup: snoop filter + SLC tags
 maintenance  --> engine --------+    scheduler     table      16 entries  +--> snoop engine --> cluster snoops
                  (SLC tag walk) <-----------------------------------------+--> SLC data, 2 banks, victim buffer
 APB          --> registers, monitors, logs                                +--> memory port  --> AXI4 to DRAM
```

The hn build (`slh_hn_top`) is the coherent home node. The pool build
(`slh_pool_top`) has eight AXI4 ports and no snoop filter or snoop engine,
for pooling memory between non-coherent masters. Both come from the same
units.

## Documentation

- `doc/architecture.rst`: how the block works, for a new colleague
- `doc/interface.rst`: ports, cluster protocol, AXI and DRAM behaviour,
  maintenance engine, register map and reset, enough to verify from
- `doc/latency.rst`: the latency bound, term by term, and the measured maxima
- `doc/design_review.rst`: the faults found in the plan and their tests
- `doc/protocol_models.rst`: the Murphi models of the protocol and the lookup
  pipeline, their counterexamples and the rules they settle
- `syn/README.rst`: synthesis and static timing
- `pnr/README.rst`: layout of hn at the layout sizes
- `sw/slh_regs.h`: register header for software
- `tools/README.rst`: tool versions and which tool runs each step

## Features that work now

- Four cluster ports with credits, write-back line buffers and write-back
  crossings resolved at the snoop answer. Each write-back buffer replays its
  line into the snoop engine on a data lane of its own, beside the cluster's
  own snoop data, so a crossing answered in the snoop contract's last cycle
  is in time whatever else is on the port's data channel. One answered late
  keeps its write-back, so the line is never lost. Only a write-back still waiting in
  its port is superseded by an invalidating snoop. An admitted one keeps its
  place on the chain and writes nothing of its own, because the crossing
  snoop has already taken its data.
- Every cluster request class: ReadShared, ReadUnique, CleanUnique (with the
  lost-copy case), MakeUnique, WriteBackFull, WriteCleanFull, Evict and the
  clean operations, including clean to physical storage. CompAck is taken
  from the pins with a contract of 2 cycles (`COMPACK_TIMEOUT`).
- Four AXI4 IO ports that take every AXI4 burst (INCR of 1 to 256 beats,
  WRAP of 2 to 16, FIXED, sizes of 1 to 16 bytes, any start address). A
  burst is split into line pieces, one tracker transaction each, with write
  beats merged by their strobes. 16 outstanding bursts per port, per-ID
  order, one B per write burst and each R beat with its own piece's
  response. A burst that breaks the AXI4 rules gets SLVERR and changes
  nothing.
- The maintenance engine (requester 8): clean to PoC, clean to physical
  storage, clean and invalidate, and invalidate over a line range, and SLC
  clean or clean and invalidate by region or by partition through an SLC tag
  walk in free lookup cycles, with abort, refused starts, counters, an error
  log and a completion interrupt.
- TDMA admission with active and shadow tables, swaps at frame boundaries
  and round-robin reclamation of idle slots, and the region table with host
  masks, shareable and private regions, classes and SLC way masks. A
  time-critical request is admitted only into a reserved tracker entry of
  its own requester, and `TC_ENTRIES` (reset 1, 2 programmable) limits each
  cluster's time-critical transactions in flight.
- The 16-entry tracker with same-line chains. An entry hands its line to
  the next one on the chain at its last response beat and CompAck, and its
  SLC writes of the line follow in chain order with the way pinned. At the
  hand-over the entry passes the newest value of the line to its successor
  over the port buffer bus, so along a chain only the first entry that needs
  the line's data reads it from the SLC or DRAM, and a DRAM read error is
  passed on as a poisoned line. A back-invalidation takes the line from the
  entry ahead of it and passes it on, with its own round's dirty data over
  it. Data from the successor's own snoop round always replaces a passed
  line. An entry whose snoop round timed out passes on only the in-time
  dirty line that it writes, or else nothing, and the entry behind then
  reads the SLC or DRAM for itself. Beats of a late answer never reach
  another requester, a write or a passed line.
- The shared lookup pipeline on two-port filter and SLC tag arrays (one
  port reads, the other writes the set back), which takes one lookup every
  cycle. Back-invalidation, the snoop engine with contract timers and
  quarantine, and the SLC with way pinning and locked ways. A read that
  misses the SLC fills a way with the line it returns, dirty when its round
  snooped the line's owner or when it took the line passed on by the
  transaction ahead, so a clean way always matches DRAM or its queued
  write. Every snoop
  round that finishes reports to its own tracker entry in the next cycle, so
  rounds that finish together do not wait for each other. A transaction
  whose snoop round timed out writes the in-time dirty line into the SLC way
  its lookup pinned, so it puts at most two lines into the write queue even
  while a cluster breaks its snoop contract.
- Every shared resource after admission (port buffer read, lookup, snoop
  round issue, SLC data port, write-queue port, DRAM read address, and each
  requester's response and data channels) grants time-critical work first
  and, within a class, the oldest admission first, through an age matrix
  over the 16 entries, with a best-effort grant after at most 8
  time-critical grants in a row. A back-invalidation takes the class and
  age of the oldest transaction waiting behind it, and an SLC victim read
  takes the most urgent class and age among its entry, the oldest entry
  waiting for the victim and its entry's back-invalidation. The write
  queue's return path and its victim check follow the same order, after the
  reads whose queue slot has had its B. The order is asserted at every tracker arbiter.
- The memory port: a write queue of 64 whole lines whose data sits in two
  banks of two-port SRAM, with registers for tags and control only and a
  two-line W buffer that keeps W beats back to back. It never refuses a line
  under the slot budget (assertions check the room, the occupancy and the
  two lines per transaction in every test). Reads of a queued or victim line
  are answered from the queue. The copy of a clean to physical storage goes
  out on a second write ID, dropping older unsent writes of its line and
  waiting only for those already at DRAM, so its wait `Wp` is 150 cycles.
- Per-requester latency monitors (`MAX_LATENCY`, `BOUND`, `OVER_COUNT`,
  bound-violation interrupt) that saturate at 65535 cycles, event counters
  and logs of snoop timeouts, CompAck timeouts and DRAM errors. Every
  transaction's whole latency is asserted in every test against the bound
  for the chain it found ahead at admission, and every latency term per
  tracker entry with the figure of the entry's class, except while a
  contract is broken (a late snoop, a DRAM error or a DRAM read over its
  40-cycle limit).
- The APB register block and the pool build.

## Running the checks

The test command is

```
make lint elab test
```

It needs Verilator 5.052, slang, the simulator and synthesis named in
`tools/README.rst`, and Python 3.11 with the packages of
`dv/requirements.txt`. `.ci/run` installs those packages into a fresh
environment and runs the command. `make test TESTS=name,...` runs a subset of
`dv/tests/list.txt`. Other targets:

| Target | What it does | In CI |
|---|---|---|
| `lint` | Verilator `-Wall` and slang on both builds | yes |
| `elab` | synthesis lint: no latch, loop, undriven or multiply driven net | yes |
| `test` | every unit and top-level test of `dv/tests/list.txt` | yes |
| `coverage` | the hn top-level tests under Verilator, line and branch coverage of every unit, 90% required | yes |
| `formal` | SymbiYosys proofs of the snoop engine, scheduler, tracker chains, class arbiter and memory port | yes |
| `mutants` | one-line faults (deliberate test bugs, applied to copies) against their catching tests or proofs | every row but the two eqy proofs |
| `synth` | synthesis of both builds at full size with the SRAM macros, then static timing at the slow and fast corners | no |
| `synth-module` | synthesis of one module alone with its module levels kept (`MODULE=name`) | no |
| `pnr` | hn at the layout sizes (32 KiB SLC, 1,024 filter entries) through the stock layout flow with the router, stage by stage (`pnr-<stage>`), see `pnr/README.rst`; passes the floorplan, placement not finished | no |
| `eq-synth`, `eq` | the equivalence tool on the layout netlist of hn against the RTL, or on another netlist of the same sizes (`EQ_NETLIST=file`) | no |
| `netsim` | `dv/tests/netlist.txt` on the layout netlist of hn at zero delay, every register starting from X | no |
| `model` | the Murphi models in `model/` (needs the `rumur` package), five minutes each on 2 threads | no |

CI runs every mutant row that a simulation or an sby proof judges. Rows m27
and m42 are judged by eqy proofs that take about 15 and 3 minutes, and run
with the plain `make mutants`.

## Measured results

| Result | Target | Measured | Make target |
|---|---|---|---|
| Cluster latency bound under the reset table (`TC_ENTRIES` 1), derived | at most 384 cycles | 510 cycles for a read, 511 with write data, target missed by 126; 641 and 642 at `TC_ENTRIES` 2; the chain alone with nothing granted ahead 409 | `doc/latency.rst`, asserted for every transaction (`TermWhole`) and term by term in `make test`; `test_latency_target` compares it with 384 and fails (listed known issue) |
| Cluster latency, directed worst case under the reset table, `TC_ENTRIES` 2 | within the derived bound | 191 cycles (bound 641) | `make test` (`test_latency_worst_case`) |
| Chain worst case: three predecessors with snoop rounds on the contract's edge, an engine clean and a back-invalidation ahead, line passing | one DRAM read of the line, within the bound | one DRAM read at 40 cycles, 231 cycles (the test's own bound and the shared table's 744) | `make test` (`test_latency_worst_case_chain` and its seed) |
| Every requester in the random latency tests, AXI ports at 16 outstanding, three seeds each | within its own bound | clusters at most 135 cycles (bounds 511 to 996), AXI ports at most 171 (bounds 846 to 4283), engine at most 265 (bounds 724 to 1209), pool ports at most 161 (bounds 2753 and 2817) | `make test` (`test_latency_random`, `_io`, `_urgent_io`, `_best_effort`, `_stress`, `test_mixed_random`, `test_mem_random`, `test_pool_random` and their seeds) |
| Write-back storm at the slot budget, three seeds | every requester within its bound | clusters at most 105 cycles (bound 438), AXI ports at most 126 (bounds 3859 and 3923) | `make test` (`test_latency_writeback_storm` and its seeds) |
| One cluster breaking its snoop contract on every snoop, then its CompAck contract, beside random traffic, three seeds | every other requester within its bound | within their bounds in every run | `make test` (`test_contract_breaker` and its seeds) |
| One cluster answering every snoop late while a snoopable AXI write fills the write queue, three seeds | at most two queue lines per transaction, every other requester within its bound | two lines per write alone, one or two beside traffic; other requesters at most 130 cycles, `OVER_COUNT` 0 | `make test` (`test_breaker_write_queue` and its seeds) |
| Best-effort turn of the tracker's arbiter at the top level | reached, the waiting read within its bound | the read takes 51 cycles alone and at most 62 beside eleven held back-invalidations | `make test` (`test_latency_best_effort_turn`) |
| AXI port 0, directed worst case | within its bound | 243 cycles (bound 601) | `make test` (`test_latency_worst_case_axi`) |
| Maintenance engine, one-line commands | within its bound | 275 cycles (bound 724) | `make test` (`test_maint_latency`) |
| Class and age order at the pins: DRAM read addresses, one cluster's data and response channels, waiters released together | time-critical first, then oldest | in that order in every run | `make test` (`test_age_order_*`, `test_urgent_first_cluster`) |
| AXI bursts of 1 to 64 pieces beside up to 3 others | within the per-burst bound T(N) | every burst within it | `make test` (`test_axi_burst_bound`, `test_axi_pool_burst_bound`) |
| Idle slots carrying best-effort work, hn build | at least 90% | 318 of 318 | `make test` (`test_reclamation`) |
| Idle slots carrying best-effort work, pool build | at least 90% | 342 of 342 | `make test` (`test_pool_reclamation`) |
| Memory write queue under one read and two writes per slot | never refuses a line, at most the derived 50 lines | at most 7 lines at the top level, and the room and occupancy assertions never fired | `make test` (`memory_throughput`, `test_wq_budget_occupancy`, every test) |
| Pool port holding its own and all seven pool tracker entries | reached | DRAM reads of all eight entries outstanding in one cycle, with the DRAM model at 80-cycle reads (at 40 cycles six, because one piece is admitted per slot and chained pieces now take their line from the entry ahead) | `make test` (`test_axi_pool_eight_entries`) |
| Admission against an independent model of the schedule, both builds | no difference | none, three seeds each | `make test` (`test_adm_slots*`, `test_adm_round_robin*`, `test_adm_pool_slots*`, `test_adm_edges`, `test_adm_busy_errors`) |
| Counters and the latency count from a start near their top | saturate, reads never half updated | every counter saturates and clears as specified, and a 65,636-cycle read is kept as 65535 and counted over its bound | `make test` (`test_adm_saturation`, `test_adm_pool_saturation`, `test_max_latency_top`) |
| Per-line coherence order under random traffic of every class, AXI reads and writes of both kinds, engine commands and late snoop answers | no CoRR or CoWW violation, final image equal | none in the four listed seeds (one at the layout sizes); seeds 3 to 12 at both sizes also passed once each; on SLC sets whose allowed ways are pending, none in the three listed seeds | `make test` (`test_value_order_random`, `test_value_order_ways` and their seeds) |
| Regression | all pass | 288 pass, 0 fail, and one listed known issue fails (`test_latency_target`, the missed latency target) | `make test` |
| Line and branch coverage of the RTL (hn tests) | 90% in every unit, every cover point | 99.4% of lines and 99.3% of branches, every unit at least 90.0% (`slh_tracker_entry_outcome` branches at 90.0%, `slh_tracker_entry_back_inval` at 91.7%); 80 of 82 cover points, the two not hit listed with their reasons in `dv/coverage/run.py` (`ReturnsOfBothClassesWait`, `LogBeforeReuse`), and `SlcWriteWaitsForWritesAhead` and `ReusedWhileAheadClaims` reached only outside the DRAM write contract | `make coverage` |
| Protocol models, with line passing and the back-invalidation pass | no error, each within five minutes | no error and every cover met in three runs each on 2 threads: the pipeline model 998,804 states in 69 to 131 s, the message model (four request kinds off) 2,833,509 states in 163 to 195 s; at a load average near 40 both run past the limit | `make model` |
| Formal proofs | all proved | 11 tasks pass: 6 unbounded proofs (the memory port's with invariants at two queue lines, 96 s in the latest run) and 5 cover tasks; the tracker chain's proof and cover passed five times each after its clear-order property and new cover point | `make formal` |
| Mutants (deliberate test bugs) | every row killed, proved equivalent or waived (at most two) | 114 rows; of the 112 that CI runs, 108 killed, m39 and m67 proved equivalent by sby miters, m05 and m12 waived survivors; m115, m116 and m118 to m126 new this version, and m121 to m126 run only with the rows whose lines moved; m42 last proved equivalent by eqy on an earlier version, m27 again on this version's memory port (762 s) | `make mutants` |
| Size of both builds at full size | reported, by unit | hn 856,304 cells and 88,331 registers, 65 macros, 19.256 mm²; pool 712,415 cells and 99,431 registers, 56 macros, 16.985 mm²; the table by unit in `syn/README.rst` is from a run before the tracker's area, victim read and return path changes (hn then 1,053,521 cells) | `make synth-flat-hn`, `make synth-flat-pool`, `make synth` (`syn/README.rst`) |
| Synthesis of hn and pool at full size, 64 MHz | no negative setup slack at the slow and fast corners | met: hn +0.493 ns slow and +4.401 ns fast, pool +0.441 ns and +4.195 ns, every SRAM macro input within its 0.595 ns transition limit (worst 0.472 and 0.452 ns); hold is left to the layout (-0.64 ns) | `make synth-flat-hn`, `make synth-flat-pool` |
| Layout of hn at the layout sizes, 65 macros in nine rows | routed, timing met at both corners, no DRC | floorplan passes (repair ends at +0.007 ns); global placement stopped after 16 minutes with a routing estimate of 3.97 times capacity in the busiest 1%; no placement, route or GDS | `make pnr-floorplan`, `make pnr-place` |
| Equivalence of the synthesized layout netlist of hn with the RTL | proved | not proved: no answer within 3,000 s, 29,105 compare points undecided (the routed netlist does not exist) | `make eq-synth EQ_BUDGET=3000` |
| Netlist simulation of hn, one cluster and one AXI test, from X | scoreboard passes | both pass (`netlist_read_shared`, `netlist_io_coherent`, twice each, 3 to 14 minutes and up to 10 GB each); a fault planted in a netlist copy fails the scoreboard | `make netsim` |

The latency figures are maxima of runs, well below their bounds. The
bounds come from the derivation in `doc/latency.rst`, which counts every
wait after admission and each grant of an older transaction once over the
whole latency. The eqy proof rows m27 and m42 are
not run by CI (see `dv/mutants/README.rst` for when each was last proved).

## Known issues

- The latency target is missed. The requirement for a cluster under the
  reset table is at most 384 cycles, and the bound derived in
  `doc/latency.rst` is 510 cycles for a read (511 with write data), 641 at
  `TC_ENTRIES` 2, so `test_latency_target` fails and is listed as a known
  issue. The bound counts each older transaction's grants once over the
  whole latency and one DRAM read per chain unless an entry ahead drops the
  line. The chain alone, with nothing granted ahead, is already over the
  target (409 cycles), because each hold keeps its own lookup and its
  requester's channel wait, since lookups do not run ahead. The
  interference is 101 cycles: 56 for the uses of older time-critical
  transactions and 45 for best-effort turns that can be due at each request
  on the critical path. Running lookups ahead and a turn rule that cannot
  fall due at every request are the next steps. Neither is built.
- Lookups do not run ahead on a chain. Write-queue writes of a line, the
  drop of an unused SLC way and the filter rewrite still hold the line until
  they are done. A MakeInvalid
  whose round dropped dirty data passes nothing, because the line it holds
  may be stale, and a partial write into an SLC hit passes nothing, so the
  entry behind reads the SLC or DRAM.
- Synthesis at full size meets setup in both builds at both corners with
  every macro input within its transition limit, but only the flat runs
  were made on the design as it now stands. The runs with module levels,
  and so the table by unit and the whole of `make synth`, are from the
  design before the tracker's area, victim read and return path changes,
  with the earlier transition and fan-out limits. Hold is repaired only by
  the layout.
- Equivalence of the layout netlist of hn with the RTL is not proved:
  `make eq-synth` gave no answer within 3,000 s and was not run unit by
  unit. A netlist simulation takes 3 to 14 minutes and up to 10 GB, so
  `make netsim` is not in CI, and its runs switch off the one testbench
  check that reads the filter inside the RTL.
- Layout: `pnr/macros.tcl` places the 65 macros of the layout sizes in nine
  rows on a 6,800 x 5,800 um die, and `make pnr-floorplan` passes. Global
  placement was stopped after 16 minutes with a routing estimate of 3.97
  times the capacity in the most crowded 1% of the core, so the layout is
  expected to congest. Nothing is placed, routed or merged.
- Area: the tracker entries, the IO ports and the cluster ports keep their
  line data in registers. Each port array is at most 4,096 bits, and the
  tracker's two lines per entry (18,432 bits) are written by up to 16
  sources and read whole every cycle, which `doc/architecture.rst` (Tracker
  line storage) gives as the reason they are not in macros. The snoop data
  input of each entry now takes one beat per round through a one-hot lane
  select, and each requester's data beat is an AND-OR over the entries of
  its partition, which took the tracker alone at the layout sizes from
  490,931 to 318,669 cells (`make synth-module MODULE=slh_tracker`). The
  SLC, write-queue, pass and DRAM line inputs of each entry and the write
  queue's read paths were not rebuilt.
- The pool top ties the core's cluster-side bundle (`cluster_i`) to zero
  and leaves `cluster_o` open, because the core, the tracker and the
  register block serve both builds with one port list. A full-size synthesis
  of the pool build with module levels kept leaves no cluster-side register
  but the three contract and `TC_ENTRIES` registers of the shared map
  (`doc/architecture.rst`, Builds). Both tops still pass their AXI, DRAM
  and APB ports into the core one by one.
- A rewrite of the filter after a late snoop answer that the lookup sends
  back takes one more lookup than `doc/latency.rst` (Grants ahead) counts.
  It needs a newcomer to evict the line within a few cycles, and no test
  reaches it. The assertion that a tracker entry never holds the port's
  write line and back-invalidation data at once now allows both after a
  timed-out outcome, when the port line is no longer used.
- The snoop round keeps its port and engine registers, so a round is still
  the contract plus 8 cycles, and snoop data goes to the requester after the
  whole line.
- The whole-latency check excuses every transaction while any live entry has
  seen a broken contract, so most of `test_contract_breaker` is not checked
  by it, and in the directed worst cases its smallest margin is 59 cycles,
  so it catches only large errors there. The write queue's room of 64 lines
  rests on simulation, and no top-level traffic brings the queue near its
  derived 50 lines.
- The term checks are excused for a DRAM read over its 40-cycle limit and,
  for every live entry, while an SLC victim waits for room in the write
  queue. A DRAM controller that breaks its rules in other ways makes the
  checks fire although every result stays correct. With write responses
  later than 40 cycles, the tracker's own writes can wait for room before
  any victim does, and that wait is not excused (`TermHm` fires while an SLC
  clean walk of the pool build fills the queue, for example). A controller
  that holds ARREADY low for thousands of cycles makes `TermS` and `TermH`
  fire. The count of victim reads that carry another transaction's class
  and age (two per transaction) is argued in `doc/latency.rst` and not
  asserted.
- `test_axi_pool_eight_entries` reaches DRAM reads from all eight entries
  of a pool port only with DRAM reads at 80 cycles, twice the specification's
  limit. Time-critical AXI pieces and time-critical maintenance line
  operations run one at a time, in the requester's single reserved entry.
- The SLC walk of the maintenance engine reads at most one tag set every
  three cycles, so a walk of the full-size SLC takes at least 768 cycles.
  The scheduler's side of the saturating latency (a head that waits 65,536
  cycles before admission) is not exercised by any test.
- The memory port is proved at two queue lines, with its in-flight write
  lists and persist records shrunk to two places (argued in
  `formal/README.rst`). One invariant of that proof holds only at this size,
  and drops and token promotions of the queue are not reached there.
- The cover point `SlcWriteWaitsForWritesAhead` is reached only by
  `test_slc_write_behind_hand_over`, which answers DRAM writes after 400
  cycles, outside the DRAM write contract. The same holds for
  `ReusedWhileAheadClaims` and `test_chain_entry_reused`, in which the
  entry ahead keeps its claim that long only because its SLC write waits
  behind a victim read for room in the victim buffer.
- A non-snoopable read takes the line that the transaction ahead of it on
  the chain passes on, which can be a cluster's data that the SLC does not
  hold yet (`doc/interface.rst`, Where requests meet). When the read misses
  the SLC and fills a way, the way takes that line, dirty. When it hits the
  SLC, or misses and gets no way, the SLC and DRAM keep the older copy, and
  a later non-snoopable read of the same line can get that copy, so a
  non-coherent master can see the value go back on a line that software
  has not cleaned. `test_value_order_random` accepts either value.
- The empty pass of a back-invalidation whose round timed out, which makes
  an entry sent back behind it drop the line it had taken from the entry
  ahead, is reached only by `test_back_inval_late_void_pass`, in 2 of its 40
  trials. Its window is one cycle wide, so a change of admission or
  hand-over timing can make the test fail for want of the case, which it
  reports as such.
- The DRAM read limit mark that excuses a transaction from its term checks
  exists only in simulation builds with assertions on.
- The lookup pipeline's unit test model and `test_tc_admission`,
  `test_schedule_status` and `test_best_effort_pool` were written by the
  designers of those units. The admission model of `test_adm_slots*` checks
  the same rules independently.
