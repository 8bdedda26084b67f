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
  write-back, so the line is never lost.
- Every cluster request class: ReadShared, ReadUnique, CleanUnique (with the
  lost-copy case), MakeUnique, WriteBackFull, WriteCleanFull, Evict and the
  clean operations, including clean to physical storage, which answers after
  every older DRAM write has its response.
- Four AXI4 IO ports that take every AXI4 burst (INCR of 1 to 256 beats,
  WRAP of 2 to 16, FIXED, sizes of 1 to 16 bytes, any start address). A
  burst is split into line pieces, one tracker transaction each, with write
  beats merged by their strobes. 16 outstanding bursts per port, per-ID
  order, one B per write burst and each R beat with its own piece's
  response. Every outstanding read burst is split side by side and pieces
  are offered in the order they became ready, so a long burst streams while
  bursts of other IDs keep moving. A burst that breaks the AXI4 rules gets
  SLVERR and changes nothing.
- The maintenance engine (requester 8): clean to PoC, clean to physical
  storage, clean and invalidate, and invalidate over a line range, and SLC
  clean or clean and invalidate by region or by partition through an SLC tag
  walk in free lookup cycles, with abort, refused starts, counters, an error
  log and a completion interrupt. With no slot of its own it runs in
  reclaimed slots only.
- TDMA admission with active and shadow tables, swaps at frame boundaries
  and round-robin reclamation of idle slots, and the region table with host
  masks, shareable and private regions, classes and SLC way masks. The
  region of every requester's head is looked up before eligibility, a
  time-critical request is admitted only into a reserved tracker entry of
  its own requester, `TC_ENTRIES` limits each cluster to 1 or 2
  time-critical transactions at once, and `REGION_BUSY` tells software when
  a region may be rewritten.
- The 16-entry tracker with same-line chains, the shared lookup pipeline,
  back-invalidation, the snoop engine with contract timers and quarantine,
  and the SLC with way pinning and locked ways. Every shared resource after
  admission (port buffer read, lookup, snoop round issue, SLC data port,
  write-queue port, DRAM read address, and each requester's response and
  data channels) uses one urgent-first arbiter: time-critical work,
  back-invalidations and SLC victim reads go first, and best-effort work
  gets a turn after 8 urgent grants.
- The memory port: a write queue of 64 whole lines on one write ID, sized
  from the slot budget so that it never refuses a line while DRAM keeps its
  rules (at most 50 lines are derived, and assertions check the room, the
  occupancy and the two lines per transaction in every test), partial
  IO writes merged into their line inside the tracker entry, reads of a
  queued or victim line answered whole from the queue on a path of their
  own (no read ever waits for a DRAM write), persist tokens for clean to
  physical storage with the error of an older failed write, and
  time-critical reads first at the DRAM read address.
- Per-requester latency monitors (`MAX_LATENCY`, `BOUND`, `OVER_COUNT`,
  bound-violation interrupt), event counters (filter hits, snoops sent,
  back-invalidations, reclaimed and idle slots) and logs of snoop timeouts,
  CompAck timeouts and DRAM errors. Every latency term (S, H, Hm, B, and
  S + Wp for a clean to physical storage) is asserted per tracker entry in
  every test with the figure of the entry's class, waits included.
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
| `formal` | SymbiYosys proofs of the snoop engine, scheduler, memory port and tracker chains | yes |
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
| Cluster latency bound under the reset table, derived | at most 384 cycles | 846 cycles (835 for a read), target missed | `doc/latency.rst`, checked term by term in `make test` |
| Cluster latency, directed worst case under the reset table, every read of the line from DRAM at 40 cycles | within the derived bound (835 for a read) | 288 cycles | `make test` (`test_latency_worst_case`) |
| Every requester in the random latency tests, AXI ports at 16 outstanding, three seeds each | within its own bound | clusters at most 163 cycles (bounds 846 to 1914), AXI ports at most 167 (bounds 1658 to 9400), engine at most 288 (bounds 1055 to 2131), pool ports at most 161 (bounds 8581 and 8645) | `make test` (`test_latency_random`, `_io`, `_urgent_io`, `_best_effort`, `_stress`, `test_mixed_random`, `test_mem_random`, `test_pool_random` and their seeds) |
| Write-back storm at the slot budget (dirty SLC victims and dirty back-invalidations, DRAM B at the limit, AXI ports writing lines that find no SLC way), three seeds | every requester within its bound | clusters at most 120 cycles (bound 675), AXI ports at most 126 (bounds 4025 and 4089) | `make test` (`test_latency_writeback_storm` and its seeds) |
| Best-effort turn of the tracker's arbiter at the top level | reached, the waiting read within its bound | reached 3 times, the read takes 69 cycles against 51 alone (bound 5813 with `SNOOP_TIMEOUT` at 250) | `make test` (`test_latency_best_effort_turn`), `make coverage` |
| AXI port 0, directed worst case | within its bound of 1025 | 319 cycles | `make test` (`test_latency_worst_case_axi`) |
| Maintenance engine, one-line commands | within its bound of 1055 | 274 cycles | `make test` (`test_maint_latency`) |
| AXI bursts of 1 to 64 pieces beside up to 3 others | within the per-burst bound T(N) | every burst within it | `make test` (`test_axi_burst_bound`, `test_axi_pool_burst_bound`) |
| Idle slots carrying best-effort work, hn build | at least 90% | 317 of 318 | `make test` (`test_reclamation`) |
| Idle slots carrying best-effort work, pool build | at least 90% | at least 95.3% | `make test` (`test_pool_reclamation`) |
| Memory write queue under one read and two writes per slot | never refuses a line, at most the derived 50 lines | at most 11 lines in the memory unit testbench's queue of 16, at most 7 lines in the design's queue of 64 at the top level, and the room and occupancy assertions never fired | `make test` (`memory_throughput`, `test_wq_budget_occupancy`, every test) |
| Pool port holding its own and all seven pool tracker entries | reached | DRAM reads of all eight entries outstanding in one cycle | `make test` (`test_axi_pool_eight_entries`) |
| Admission against an independent model of the schedule (owner first, round robin of reclaimed slots, entries by class, `TC_ENTRIES`, swaps and region class changes in mid-run, `REGION_BUSY`), both builds | no difference | none, three seeds each | `make test` (`test_adm_slots*`, `test_adm_round_robin*`, `test_adm_pool_slots*`, `test_adm_edges`, `test_adm_busy_errors`) |
| Counters from a start near their top | saturate, reads never half updated | every monitor, event and maintenance counter saturates and clears as specified | `make test` (`test_adm_saturation`, `test_adm_pool_saturation`) |
| Regression | all pass | 178 of 178 pass, no listed known issue | `make test` |
| Line and branch coverage of the RTL (hn tests) | 90% in every unit, every cover point | 99.6% of lines, 99.4% of branches, every unit at least 93.1%, 63 of 63 cover points | `make coverage` |
| Protocol models | no error, each within five minutes | the message model 4.09 million states in 50 s, the pipeline model 0.88 million in 20 s, on 8 cores while synthesis ran | `make model` |
| Formal proofs | all proved | 9 tasks pass: 5 unbounded proofs and 4 cover tasks | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 73 rows: 67 killed, 4 proved equivalent, 2 waived | `make mutants` |
| Synthesis of hn at full size, 64 MHz | no negative setup slack at the slow and fast corners | 915,160 cells and 30 macros (19.1 mm²), setup slack +0.937 ns slow, +4.278 ns fast | `make synth` |
| Synthesis of pool at full size, 64 MHz | no negative setup slack at the slow and fast corners | 838,548 cells and 21 macros (17.9 mm²), setup slack +0.775 ns slow, +4.204 ns fast | `make synth` |
| Layout of hn at the layout sizes, run on the design before the 64-line write queue | routed, timing met at both corners, no DRC | floorplan, placement and clock tree done (954,605 instances, 57% of a 5.6 by 4.8 mm die, setup +0.002 ns slow and hold +0.137 / +0.100 ns after the clock tree, by placement estimate); global route fails with congestion (28% of the die over capacity); no detailed route, final timing or GDS | `make pnr` (`pnr-cts`, `pnr-grt`) |

The latency figures are maxima of runs, well below their bounds. The
bounds come from the derivation in `doc/latency.rst`, which counts every
wait after admission with its contenders. The eqy proof rows m27 and m42 are
not run by CI (see `dv/mutants/README.rst` for when each was last proved).

## Known issues

- The latency target is missed. The requirement for a cluster under the
  reset table is at most 384 cycles, and the bound derived in
  `doc/latency.rst` is 846 cycles (835 for a read). The write queue no
  longer puts a room wait on the hold paths. What remains is the contention
  of up to 12 urgent entries at the shared resources and a lookup and a
  DRAM read inside the hold of every predecessor on the chain. With every
  arbitration wait at zero the same chain still gives 432 cycles, so 384
  needs a successor to take the line from its predecessor's entry without a
  DRAM read of its own, or fewer transactions counted ahead of a
  time-critical one. `doc/latency.rst` (Missed target) lists the cuts with
  estimates. The directed worst case reaches 288 cycles, because it lines
  up at most two releases in one cycle, so the lookup and round-issue waits
  stay far from their figures.
- The bounds of the other requesters hold only while every cluster keeps
  its snoop contract. After a late snoop answer one transaction can put up
  to four lines into the write queue (design review RV4-4), and the queue's
  size does not count queue slots kept for a waiting return, which rests on
  simulation (RV4-2). The write queue's data is 32,768 registers, because a
  queue behind single-port SRAM would not drain one line every 4 cycles.
  No top-level traffic brings the queue near its derived 50 lines (the
  directed test reaches 7).
- The bounds are loose, and measured maxima are far below them. With retire
  allowances of 1197 cycles for a cluster and 1059 for an AXI port, the
  pin-side start of a busy requester's transaction is often unknown, so the
  random tests check those through `MAX_LATENCY` and the per-entry term
  checks rather than at the pins. The best-effort turn is reached at the
  top level only with `SNOOP_TIMEOUT` raised to 250, and no top-level test
  shows the urgent-first order on a response channel (only `reply_unit`).
- `test_victim_buffer_full` fills the victim buffer only with DRAM write
  responses later than the contract allows, so it checks data and progress
  and not latency. A DRAM read that has lost its line to a newer write has
  its data dropped. That argument is reasoned, not proved.
- Time-critical AXI pieces and time-critical maintenance line operations
  run one at a time, in the requester's single reserved entry. A pool port
  carries at most four reads at once, and reaches its eighth tracker entry
  only while same-line chains hold its first pieces.
- The SLC walk of the maintenance engine reads at most one tag set every
  three cycles, so a walk of the full-size SLC takes at least 768 cycles.
  `MAX_LATENCY` is not tested near its top. The counter saturation tests
  set the counter flops from the hierarchy before driving real events.
- A write-back crossing answered in time can still time out when the
  cluster's own snoop data is on its data channel or the port is replaying
  another crossing. The requester then gets an error, and no data is lost.
- hn is about 915,000 cells, nearly all of them registers and multiplexers
  in the ports, the tracker entries' line buffers and the memory port, and
  it stays near that size at the layout sizes. The 64-line write queue added
  about 120,000 cells. `make pnr` fails at global route from congestion
  (28% of the die over capacity, run before the 64-line queue), and the
  setup margin after the clock tree is +0.002 ns in the memory port's read
  data path and +0.019 ns of recovery at the cluster ports' reset pins.
  Moving the line buffers into SRAM or narrowing their multiplexers is the
  likely fix. Detailed route, the GDS, the netlist simulation from X and
  the equivalence check of the routed netlist have not been reached, the
  pool build is not laid out, and `make pnr` is not run in CI.
- The lookup pipeline's unit test model and `test_tc_admission`,
  `test_schedule_status` and `test_best_effort_pool` were written by the
  designers of those units. The admission model of `test_adm_slots*` checks
  the same rules independently.
- The two tops still repeat the pass-through of their AXI, DRAM and APB
  ports into the shared core, and the core carries the cluster-side ports
  in the pool build too, tied off there.
