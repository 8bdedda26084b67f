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
  crossings resolved at the snoop answer. A crossing answered in the snoop
  contract's last cycle is in time, and one answered late keeps its
  write-back, so the line is never lost. Only a write-back still waiting in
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
  passed on as a poisoned line. Data from the successor's own snoop round
  always replaces a passed line.
- The shared lookup pipeline on two-port filter and SLC tag arrays (one
  port reads, the other writes the set back), which takes one lookup every
  cycle. Back-invalidation, the snoop engine with contract timers and
  quarantine, and the SLC with way pinning and locked ways.
- Every shared resource after admission (port buffer read, lookup, snoop
  round issue, SLC data port, write-queue port, DRAM read address, and each
  requester's response and data channels) grants time-critical work first
  and, within a class, the oldest admission first, through an age matrix
  over the 16 entries, with a best-effort grant after at most 8
  time-critical grants in a row. A back-invalidation takes the class and
  age of the oldest transaction waiting behind it, and every SLC victim read
  is time-critical.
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
  latency term is asserted per tracker entry in every test with the figure
  of the entry's class, waits included, except for a transaction that saw a
  contract broken (a late snoop, a DRAM error or a DRAM read over its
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
| `pnr` | hn at the layout sizes (32 KiB SLC, 1,024 filter entries) through the stock layout flow with the router, stage by stage (`pnr-<stage>`), see `pnr/README.rst`; fails today at global route | no |
| `model` | the Murphi models in `model/` (needs the `rumur` package) | no |

CI runs every mutant row that a simulation or an sby proof judges. Rows m27
and m42 are judged by eqy proofs that take about 15 and 3 minutes, and run
with the plain `make mutants`.

## Measured results

| Result | Target | Measured | Make target |
|---|---|---|---|
| Cluster latency bound under the reset table (`TC_ENTRIES` 1), derived | at most 384 cycles | 884 cycles (878 for a read), target missed; 1370 at `TC_ENTRIES` 2; 384 with every arbitration wait at zero | `doc/latency.rst`, checked term by term in `make test` |
| Cluster latency, directed worst case under the reset table, `TC_ENTRIES` 2 | within the derived bound | 231 cycles (bound 1359) | `make test` (`test_latency_worst_case`) |
| Chain worst case: three predecessors with snoop rounds on the contract's edge, an engine clean and a back-invalidation ahead, line passing | one DRAM read of the line, within the bound | one DRAM read at 40 cycles, 231 cycles (the test's own bound 975) | `make test` (`test_latency_worst_case_chain` and its seed) |
| Every requester in the random latency tests, AXI ports at 16 outstanding, three seeds each | within its own bound | clusters at most 135 cycles (bounds 665 to 2468), AXI ports at most 171 (bounds 2318 to 23453), engine at most 265 (bounds 1123 to 2739), pool ports at most 165 (bounds 10384 and 10448) | `make test` (`test_latency_random`, `_io`, `_urgent_io`, `_best_effort`, `_stress`, `test_mixed_random`, `test_mem_random`, `test_pool_random` and their seeds) |
| Write-back storm at the slot budget, three seeds | every requester within its bound | clusters at most 105 cycles (bound 665), AXI ports at most 126 (bounds 9161 and 9225) | `make test` (`test_latency_writeback_storm` and its seeds) |
| One cluster breaking its snoop contract on every snoop, then its CompAck contract, beside random traffic, three seeds | every other requester within its bound | clusters at most 118 cycles (bound 665), AXI ports at most 166 (bounds 11117 and 11181) | `make test` (`test_contract_breaker` and its seeds) |
| Best-effort turn of the tracker's arbiter at the top level | reached, the waiting read within its bound | the read takes 51 cycles alone and at most 62 beside eleven held back-invalidations (bound 13883 with `SNOOP_TIMEOUT` at 250) | `make test` (`test_latency_best_effort_turn`) |
| AXI port 0, directed worst case | within its bound | 243 cycles (bound 1166) | `make test` (`test_latency_worst_case_axi`) |
| Maintenance engine, one-line commands | within its bound | 275 cycles (bound 1123) | `make test` (`test_maint_latency`) |
| AXI bursts of 1 to 64 pieces beside up to 3 others | within the per-burst bound T(N) | every burst within it | `make test` (`test_axi_burst_bound`, `test_axi_pool_burst_bound`) |
| Idle slots carrying best-effort work, hn build | at least 90% | 318 of 318 | `make test` (`test_reclamation`) |
| Idle slots carrying best-effort work, pool build | at least 90% | 342 of 342 | `make test` (`test_pool_reclamation`) |
| Memory write queue under one read and two writes per slot | never refuses a line, at most the derived 50 lines | at most 7 lines at the top level, and the room and occupancy assertions never fired | `make test` (`memory_throughput`, `test_wq_budget_occupancy`, every test) |
| Pool port holding its own and all seven pool tracker entries | reached | DRAM reads of all eight entries outstanding in one cycle, with the DRAM model at 80-cycle reads (at 40 cycles six, because one piece is admitted per slot and chained pieces now take their line from the entry ahead) | `make test` (`test_axi_pool_eight_entries`) |
| Admission against an independent model of the schedule, both builds | no difference | none, three seeds each | `make test` (`test_adm_slots*`, `test_adm_round_robin*`, `test_adm_pool_slots*`, `test_adm_edges`, `test_adm_busy_errors`) |
| Counters and the latency count from a start near their top | saturate, reads never half updated | every counter saturates and clears as specified, and a 65,636-cycle read is kept as 65535 and counted over its bound | `make test` (`test_adm_saturation`, `test_adm_pool_saturation`, `test_max_latency_top`) |
| Regression | all pass | 205 pass, and `test_urgent_first_cluster` fails as a listed known issue | `make test` |
| Line and branch coverage of the RTL (hn tests) | 90% in every unit, every cover point | 99.5% of lines, 99.4% of branches, every unit at least 93.1%; 68 of 69 cover points, `SlcWriteWaitsForWritesAhead` not hit; measured on the joined design before the last fixes to seven new tests, which failed in that run | `make coverage` |
| Protocol models | no error, each within five minutes | the message model 4.53 million states, no error, every cover hit, in 44 minutes on 2 threads of a loaded machine (10 minutes of CPU), so over the limit as run; the pipeline model not rerun since its last run of 0.88 million states in 20 s | `make model` |
| Formal proofs | all proved | 11 tasks pass: 5 unbounded proofs, 5 cover tasks and the memory port checked bounded to depth 10 only, because its unbounded proof for two write IDs did not finish (see `formal/README.rst`) | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 81 rows: 75 killed, 2 proved equivalent by sby miters, 2 waived rows survived; the eqy proofs of m27 and m42 not run on this version (m27's wrapper does not yet drive the new age order input) | `make mutants` |
| Size by unit, both builds at full size, on the design before the write queue moved into SRAM | reported | hn: SLC data 24.5% of the area, memory port 18.5% (37,224 registers, now mostly in SRAM), IO ports 14.9%, tracker entries 14.3%, cluster ports 6.6%; pool: IO ports 32.6% | `make synth` (`build/synth/units.md`, `syn/README.rst`) |
| Synthesis of hn and pool at full size, 64 MHz, on the design before this version's changes | no negative setup slack at the slow and fast corners | hn 915,160 cells, +0.937 ns slow, +4.278 ns fast; pool 838,548 cells, +0.775 ns slow, +4.204 ns fast; not rerun on this version | `make synth` |
| Layout of hn at the layout sizes, on the design before the 64-line write queue | routed, timing met at both corners, no DRC | global route fails with congestion (28% of the die over capacity); no detailed route, final timing or GDS | `make pnr` (`pnr-cts`, `pnr-grt`) |

The latency figures are maxima of runs, well below their bounds. The
bounds come from the derivation in `doc/latency.rst`, which counts every
wait after admission with its contenders. The eqy proof rows m27 and m42 are
not run by CI (see `dv/mutants/README.rst` for when each was last proved).

## Known issues

- The latency target is missed. The requirement for a cluster under the
  reset table is at most 384 cycles, and the bound derived in
  `doc/latency.rst` is 884 cycles (878 for a read). With every arbitration
  wait at zero the same formula gives exactly 384, so the whole gap is in
  the waits at the shared resources. The arbiters now grant time-critical
  work first and the oldest admission first, but the term checks still
  count every wait on its own, and under that count an older transaction
  can come back at each resource, which raised the per-resource waits. A
  bound that counts each older transaction once over the whole latency,
  holds without a DRAM read in every predecessor's hold (a successor now
  takes the passed line), and lookups run ahead are the remaining steps.
  None of the three is built.
- Lookups do not run ahead on a chain yet. Write-queue writes of a line,
  the drop of an unused SLC way and the filter rewrite still hold the line
  until they are done. A MakeUnique or MakeInvalid whose round dropped its
  data, a partial write into an SLC hit without a whole line, and a
  back-invalidation pass nothing, so the entry behind reads the SLC or DRAM.
  The extended protocol models (lookups ahead, line passing) ran past five
  minutes and are not in `model/`. Their run found that a write-back
  admitted behind a back-invalidation must write the line passed to it, not
  its buffered copy. The built design writes nothing for such a write-back,
  which is safe, but no directed test of that case exists.
- On a cluster's data channel a best-effort line of an older entry can go
  out before a time-critical line that became ready in the same cycle
  (`test_urgent_first_cluster`, listed as a known issue). On an AXI port the
  same case is served in order.
- The bounds of the other requesters hold only while every cluster keeps
  its snoop contract. After a late snoop answer one transaction can put up
  to four lines into the write queue, and neither stopping the late
  cluster's admissions nor a larger queue bounds that (`doc/latency.rst`,
  Broken contracts). `test_contract_breaker` shows the bounds holding under
  its traffic, which does not reach the queue-filling case. A withheld
  CompAck costs the others nothing.
- A write-back crossing answered in time can still time out when the
  cluster's own snoop data is on its data channel or the port is replaying
  another crossing. The requester then gets an error, and no data is lost.
- The snoop round keeps its port and engine registers, so a round is still
  the contract plus 8 cycles, and snoop data goes to the requester after the
  whole line. Removing a stage did not fit the clock in a synthesis of the
  cluster port and the snoop engine.
- The write queue's room of 64 lines rests on simulation. Returns held for
  a waiting read are not counted in its size, and a line waiting behind a
  persist write for its B stays in the queue for up to `Wp`. No top-level
  traffic brings the queue near its derived 50 lines (the directed test
  reaches 7). The queue's 32 two-port macros are each only half used.
- `make synth`, `make pnr` and static timing were not run on this version.
  The figures above are from the design before it, and the per-unit table
  was measured before the write queue moved into SRAM. The new arbiters
  compare ages over 16 entries (32 at the SLC data port), and the two-port
  lookup arrays add a compare on the read enable path; none of this is
  timed. `pnr/macros.tcl` still places the old number of tag and filter
  macros. `make pnr` failed at global route from congestion on the design
  before the 64-line queue, and the tracker entries (two lines each), the
  IO ports and the cluster ports still hold their line data in registers.
- The pool top ties the core's cluster-side bundle (`cluster_i`) to zero,
  because the tracker in the shared core has its snoop-round ports in both
  builds, and both tops still pass their AXI, DRAM and APB ports into the
  core one by one.
- `test_axi_pool_eight_entries` reaches DRAM reads from all eight entries
  of a pool port only with DRAM reads at 80 cycles, twice the specification's
  limit. Time-critical AXI pieces and time-critical maintenance line
  operations run one at a time, in the requester's single reserved entry.
- The SLC walk of the maintenance engine reads at most one tag set every
  three cycles, so a walk of the full-size SLC takes at least 768 cycles.
  The scheduler's side of the saturating latency (a head that waits 65,536
  cycles before admission) is not exercised by any test.
- The memory port is checked formally only to a depth of 10 cycles, because
  the unbounded proof for two write IDs did not finish.
- The cover point `SlcWriteWaitsForWritesAhead` (an entry's SLC write of a
  line waiting for the writes of the entries ahead after a hand-over) was
  not hit in the last coverage run.
- The DRAM read limit mark that excuses a transaction from its term checks
  exists only in simulation builds with assertions on.
- The lookup pipeline's unit test model and `test_tc_admission`,
  `test_schedule_status` and `test_best_effort_pool` were written by the
  designers of those units. The admission model of `test_adm_slots*` checks
  the same rules independently.
