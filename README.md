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
  line.
- The shared lookup pipeline on two-port filter and SLC tag arrays (one
  port reads, the other writes the set back), which takes one lookup every
  cycle. Back-invalidation, the snoop engine with contract timers and
  quarantine, and the SLC with way pinning and locked ways. Every snoop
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
  age of the oldest transaction waiting behind it, and every SLC victim read
  is time-critical. The order is asserted at every tracker arbiter.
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
| `formal` | SymbiYosys proofs of the snoop engine, scheduler, tracker chains and class arbiter, and a bounded check of the memory port | yes |
| `mutants` | one-line faults (deliberate test bugs, applied to copies) against their catching tests or proofs | every row but the two eqy proofs |
| `synth` | synthesis of both builds at full size with the SRAM macros, then static timing at the slow and fast corners | no |
| `pnr` | hn at the layout sizes (32 KiB SLC, 1,024 filter entries) through the stock layout flow with the router, stage by stage (`pnr-<stage>`), see `pnr/README.rst`; passes the floorplan, placement not finished | no |
| `model` | the Murphi models in `model/` (needs the `rumur` package); fails today, neither model finishes within its five minutes | no |

CI runs every mutant row that a simulation or an sby proof judges. Rows m27
and m42 are judged by eqy proofs that take about 15 and 3 minutes, and run
with the plain `make mutants`.

## Measured results

| Result | Target | Measured | Make target |
|---|---|---|---|
| Cluster latency bound under the reset table (`TC_ENTRIES` 1), derived | at most 384 cycles | 596 cycles for a read, 597 with write data, target missed by 212; 728 and 729 at `TC_ENTRIES` 2; the chain alone with nothing granted ahead 409 | `doc/latency.rst`, asserted for every transaction (`TermWhole`) and term by term in `make test` |
| Cluster latency, directed worst case under the reset table, `TC_ENTRIES` 2 | within the derived bound | 191 cycles (bound 728) | `make test` (`test_latency_worst_case`) |
| Chain worst case: three predecessors with snoop rounds on the contract's edge, an engine clean and a back-invalidation ahead, line passing | one DRAM read of the line, within the bound | one DRAM read at 40 cycles, 231 cycles (the test's own bound 827, the shared table's 845) | `make test` (`test_latency_worst_case_chain` and its seed) |
| Every requester in the random latency tests, AXI ports at 16 outstanding, three seeds each | within its own bound | clusters at most 135 cycles (bounds 597 to 1132), AXI ports at most 171 (bounds 982 to 3959), engine at most 265 (bounds 814 to 1348), pool ports at most 165 (bounds 2537 and 2601) | `make test` (`test_latency_random`, `_io`, `_urgent_io`, `_best_effort`, `_stress`, `test_mixed_random`, `test_mem_random`, `test_pool_random` and their seeds) |
| Write-back storm at the slot budget, three seeds | every requester within its bound | clusters at most 105 cycles (bound 514), AXI ports at most 126 (bounds 3400 and 3464) | `make test` (`test_latency_writeback_storm` and its seeds) |
| One cluster breaking its snoop contract on every snoop, then its CompAck contract, beside random traffic, three seeds | every other requester within its bound | within their bounds in every run | `make test` (`test_contract_breaker` and its seeds) |
| One cluster answering every snoop late while a snoopable AXI write fills the write queue, three seeds | at most two queue lines per transaction, every other requester within its bound | two lines per write alone, one or two beside traffic; other requesters at most 130 cycles, `OVER_COUNT` 0 | `make test` (`test_breaker_write_queue` and its seeds) |
| Best-effort turn of the tracker's arbiter at the top level | reached, the waiting read within its bound | the read takes 51 cycles alone and at most 62 beside eleven held back-invalidations | `make test` (`test_latency_best_effort_turn`) |
| AXI port 0, directed worst case | within its bound | 243 cycles (bound 702) | `make test` (`test_latency_worst_case_axi`) |
| Maintenance engine, one-line commands | within its bound | 275 cycles (bound 814) | `make test` (`test_maint_latency`) |
| Class and age order at the pins: DRAM read addresses, one cluster's data and response channels, waiters released together | time-critical first, then oldest | in that order in every run | `make test` (`test_age_order_*`, `test_urgent_first_cluster`) |
| AXI bursts of 1 to 64 pieces beside up to 3 others | within the per-burst bound T(N) | every burst within it | `make test` (`test_axi_burst_bound`, `test_axi_pool_burst_bound`) |
| Idle slots carrying best-effort work, hn build | at least 90% | 318 of 318 | `make test` (`test_reclamation`) |
| Idle slots carrying best-effort work, pool build | at least 90% | 342 of 342 | `make test` (`test_pool_reclamation`) |
| Memory write queue under one read and two writes per slot | never refuses a line, at most the derived 50 lines | at most 7 lines at the top level, and the room and occupancy assertions never fired | `make test` (`memory_throughput`, `test_wq_budget_occupancy`, every test) |
| Pool port holding its own and all seven pool tracker entries | reached | DRAM reads of all eight entries outstanding in one cycle, with the DRAM model at 80-cycle reads (at 40 cycles six, because one piece is admitted per slot and chained pieces now take their line from the entry ahead) | `make test` (`test_axi_pool_eight_entries`) |
| Admission against an independent model of the schedule, both builds | no difference | none, three seeds each | `make test` (`test_adm_slots*`, `test_adm_round_robin*`, `test_adm_pool_slots*`, `test_adm_edges`, `test_adm_busy_errors`) |
| Counters and the latency count from a start near their top | saturate, reads never half updated | every counter saturates and clears as specified, and a 65,636-cycle read is kept as 65535 and counted over its bound | `make test` (`test_adm_saturation`, `test_adm_pool_saturation`, `test_max_latency_top`) |
| Regression | all pass | 232 pass, 0 fail, and no test is listed as a known issue | `make test` |
| Line and branch coverage of the RTL (hn tests) | 90% in every unit, every cover point | not measured on this version: its run stopped on three tests that could not read the core's DRAM and SLC read requests under Verilator and on an exclusion that no longer matched, both fixed after it; on the design before the joined changes 99.5% of lines, 99.4% of branches, every unit at least 93.1%, all 69 cover points (`SlcWriteWaitsForWritesAhead` only outside the DRAM write contract) | `make coverage` |
| Protocol models, with line passing and the back-invalidation pass | no error, each within five minutes | no error in any run, but neither model finishes within five minutes on 2 threads: the pipeline model 3,063,512 states in 302 s once (a second run was stopped past 300 s), the message model with four request kinds off stopped past 300 s at more than 2.45 million states; `make model` fails | `make model` |
| Formal proofs | all proved | 11 tasks pass on this version: 5 unbounded proofs, 5 cover tasks and the memory port checked bounded to depth 10 only, because its unbounded proof for two write IDs did not finish (see `formal/README.rst`); the snoop engine's proof and cover also passed five times each and the tracker chain's proof six times | `make formal` |
| Mutants (deliberate test bugs) | every row killed, proved equivalent or waived (at most two) | 100 rows, 19 new (m90 to m108); every new row and every row on a line this version changed killed when rerun; of the 98 rows that CI runs, 26 were run on the final RTL before stopping (24 killed, m05 and m12 waived survivors); m39 and m67 proved equivalent by sby miters, m42 by eqy in 336 s; m27's eqy proof failed two partitions and was not rerun after its match list was corrected | `make mutants` |
| Size of both builds at full size, on the design before the joined changes of this version | reported | hn 794,566 cells and 93,225 registers, 65 macros, 19.304 mm²; pool 678,268 cells and 104,006 registers, 56 macros, 17.148 mm²; the table by unit was not written, because its script stops on the negative slack | `make synth` (`syn/README.rst`) |
| Synthesis of hn and pool at full size, 64 MHz, on the design before the joined changes of this version | no negative setup slack at the slow and fast corners | missed: hn -3.169 ns slow and +4.393 ns fast, pool -1.738 ns slow and +4.368 ns fast, every failing endpoint an SRAM address or enable pin driven by one small gate | `make synth` |
| Layout of hn at the layout sizes, 65 macros in nine rows | routed, timing met at both corners, no DRC | floorplan passes (repair ends at +0.007 ns); global placement stopped after 16 minutes with a routing estimate of 3.97 times capacity in the busiest 1%; no placement, route or GDS | `make pnr-floorplan`, `make pnr-place` |

The latency figures are maxima of runs, well below their bounds. The
bounds come from the derivation in `doc/latency.rst`, which counts every
wait after admission and each grant of an older transaction once over the
whole latency. The eqy proof rows m27 and m42 are
not run by CI (see `dv/mutants/README.rst` for when each was last proved).

## Known issues

- The latency target is missed. The requirement for a cluster under the
  reset table is at most 384 cycles, and the bound derived in
  `doc/latency.rst` is 596 cycles for a read (597 with write data),
  728 at `TC_ENTRIES` 2. It counts each older transaction's grants once
  over the whole latency and one DRAM read per chain unless an entry ahead
  drops the line. The chain alone, with nothing granted ahead, is already
  over the target (409 cycles), because each hold keeps its own lookup and
  its requester's channel wait, since lookups do not run ahead. Of the
  interference, the largest part is the SLC victim reads, which go ahead of
  every other SLC access whatever their age, and the best-effort turns that
  can be due at each request on the critical path. Giving a victim read the
  class and age of its entry, or of the oldest entry waiting for the victim,
  and running lookups ahead are the next steps. Neither is built.
- Lookups do not run ahead on a chain. Write-queue writes of a line, the
  drop of an unused SLC way and the filter rewrite still hold the line until
  they are done. A MakeInvalid
  whose round dropped dirty data passes nothing, because the line it holds
  may be stale, and a partial write into an SLC hit passes nothing, so the
  entry behind reads the SLC or DRAM.
- Synthesis at full size misses setup at the slow corner: hn by 3.169 ns and
  pool by 1.738 ns (`make synth`, on the design before the joined changes
  of this version). Every failing endpoint is an SRAM macro address or
  enable pin. The SLC data and write-queue addresses leave the arbiters on
  one small gate that drives 16 or 17 macros, and the synthesis step builds
  no buffer tree for them. Registering the macro inputs in the RAM wrapper
  would fix it at one cycle per SLC data and write-queue access, which is not
  done. The fast corner meets (+4.39 ns and +4.37 ns), and hold is repaired
  only by the layout. The joined design of this version was not synthesized.
- Layout: `pnr/macros.tcl` places the 65 macros of the layout sizes in nine
  rows on a 6,800 x 5,800 um die, and `make pnr-floorplan` passes. Global
  placement was stopped after 16 minutes with a routing estimate of 3.97
  times the capacity in the most crowded 1% of the core, so the layout is
  expected to congest. Nothing is placed, routed or merged.
- Area: the three snoop data lanes of every cluster port (own snoop data and
  one per write-back buffer) add about 125,000 cells by a unit synthesis,
  mostly in the 12-lane snoop data input of the 16 tracker entries. The
  tracker entries, the IO ports and the cluster ports still keep their line
  data in registers. The port arrays are each at most 4,096 bits and are
  justified in `doc/architecture.rst`, but the tracker's two lines per entry
  (18,432 bits of line data) are not, and the wide line multiplexers into
  the entries were not rebuilt.
- The pool top ties the core's cluster-side bundle (`cluster_i`) to zero,
  because the tracker in the shared core has its snoop-round ports in both
  builds, and both tops still pass their AXI, DRAM and APB ports into the
  core one by one.
- The write queue's return path and its victim check in `slh_mem_reads`
  serve waiting reads lowest entry first. The wait is counted in the DRAM
  read term, but it does not follow the time-critical-then-oldest order.
- A rewrite of the filter after a late snoop answer that the lookup sends
  back takes one more lookup than `doc/latency.rst` (Grants ahead) counts.
  It needs a newcomer to evict the line within a few cycles, and no test
  reaches it. The assertion that a tracker entry never holds the port's
  write line and back-invalidation data at once now allows both after a
  timed-out outcome, when the port line is no longer used.
- A round that finishes at once because its cluster is quarantined is not
  logged as a timeout, although `doc/interface.rst` says it is.
- The snoop round keeps its port and engine registers, so a round is still
  the contract plus 8 cycles, and snoop data goes to the requester after the
  whole line.
- The whole-latency check excuses every transaction while any live entry has
  seen a broken contract, so most of `test_contract_breaker` is not checked
  by it, and in the directed worst cases its smallest margin is 59 cycles,
  so it catches only large errors there. The write queue's room of 64 lines
  rests on simulation, and no top-level traffic brings the queue near its
  derived 50 lines.
- `test_axi_pool_eight_entries` reaches DRAM reads from all eight entries
  of a pool port only with DRAM reads at 80 cycles, twice the specification's
  limit. Time-critical AXI pieces and time-critical maintenance line
  operations run one at a time, in the requester's single reserved entry.
- The SLC walk of the maintenance engine reads at most one tag set every
  three cycles, so a walk of the full-size SLC takes at least 768 cycles.
  The scheduler's side of the saturating latency (a head that waits 65,536
  cycles before admission) is not exercised by any test.
- The memory port is checked formally only to a depth of 10 cycles, because
  the unbounded proof for two write IDs did not finish. The eqy proof of
  mutant row m27 did not pass: two of its partitions failed on nets that
  carry the port's idle read value, which its match list now leaves out,
  and the proof was not run again after that change.
- The cover point `SlcWriteWaitsForWritesAhead` is reached only by
  `test_slc_write_behind_hand_over`, which answers DRAM writes after 400
  cycles, outside the DRAM write contract.
- The DRAM read limit mark that excuses a transaction from its term checks
  exists only in simulation builds with assertions on.
- The lookup pipeline's unit test model and `test_tc_admission`,
  `test_schedule_status` and `test_best_effort_pool` were written by the
  designers of those units. The admission model of `test_adm_slots*` checks
  the same rules independently.
