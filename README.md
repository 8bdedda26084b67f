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
  admission grants time-critical work, back-invalidations and SLC victim
  reads first, and best-effort work gets a turn after 8 urgent grants.
- The memory port: a write queue of 32 whole lines on one write ID, partial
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
| `model` | the Murphi models in `model/` (needs the `rumur` package) | no |

CI runs every mutant row that a simulation or an sby proof judges. Rows m27
and m42 are judged by eqy proofs that take about 15 and 3 minutes, and run
with the plain `make mutants`.

## Measured results

| Result | Target | Measured | Make target |
|---|---|---|---|
| Cluster latency bound under the reset table, derived | at most 384 cycles | 1982 cycles (1968 for a read), target missed | `doc/latency.rst`, checked term by term in `make test` |
| Cluster latency, directed worst case under the reset table | within the derived bound | 248 cycles | `make test` (`test_latency_worst_case`) |
| Every requester in the random latency tests, AXI ports at 16 outstanding, three seeds each | within its own bound | clusters at most 163 cycles (bounds 1982 to 3811), AXI ports at most 167 (bounds 3627 to 9587), engine at most 288 (bounds 2403 to 4232), pool ports at most 161 (bounds 8457 and 8521) | `make test` (`test_latency_random`, `_io`, `_urgent_io`, `_best_effort`, `_stress`, `test_mixed_random`, `test_mem_random`, `test_pool_random` and their seeds) |
| AXI port 0, directed worst case | within its bound of 2375 | 319 cycles | `make test` (`test_latency_worst_case_axi`) |
| Maintenance engine, one-line commands | within its bound of 2403 | 274 cycles | `make test` (`test_maint_latency`) |
| AXI bursts of 1 to 64 pieces beside up to 3 others | within the per-burst bound T(N) | every burst within it | `make test` (`test_axi_burst_bound`, `test_axi_pool_burst_bound`) |
| Idle slots carrying best-effort work, hn build | at least 90% | 317 of 318 | `make test` (`test_reclamation`) |
| Idle slots carrying best-effort work, pool build | at least 90% | at least 95.3% | `make test` (`test_pool_reclamation`) |
| Memory write queue under one read and two writes per slot | never full | at most 11 lines, in the memory unit testbench's queue of 16 (the design's queue holds 32) | `make test` (`memory_throughput`) |
| Regression | all pass | 152 of 152 pass, no listed known issue | `make test` |
| Line and branch coverage of the RTL (hn tests) | 90% in every unit, every cover point | 99.5% of lines, 99.0% of branches, every unit at least 92.9%, 60 of 62 cover points (`best_effort_turn` and `same_id_waits` missed) | `make coverage` |
| Protocol models | no error, each within five minutes | the message model 4.09 million states in 50 s, the pipeline model 0.88 million in 20 s, on 8 cores while synthesis ran | `make model` |
| Formal proofs | all proved | 9 tasks pass: 5 unbounded proofs and 4 cover tasks | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 66 rows: 60 killed, 4 proved equivalent, 2 waived | `make mutants` |
| Synthesis of hn at full size, 64 MHz | no negative setup slack at the slow and fast corners | 789,161 cells and 30 macros (17.1 mm²), setup slack +0.542 ns slow, +4.248 ns fast | `make synth` |
| Synthesis of pool at full size, 64 MHz | no negative setup slack at the slow and fast corners | 728,572 cells and 21 macros (16.1 mm²), setup slack +0.169 ns slow, +4.166 ns fast | `make synth` |

The latency figures are maxima of runs, about a seventh of their bounds or
less. The bounds come from the derivation in `doc/latency.rst`, which counts
every wait after admission with its contenders. The eqy proof rows m27 and
m42 are not run by CI. m27 was proved again on the split memory port, m42
when it was added.

## Known issues

- The latency target is missed. The requirement for a cluster under the
  reset table is at most 384 cycles, and the bound derived in
  `doc/latency.rst` is 1982 cycles (1968 for a read). The bound is now
  sound as derived: every wait after admission is a term with a count of
  its contenders, and the term checks pass in every test. It is dominated
  by the room in the memory write queue and the victim buffer, which can
  sit on the hold path of every predecessor (up to 262 cycles each), and by
  the contention of the urgent entries at every shared resource. The
  latency document (Missed target) lists the structural changes that could
  close the gap with an estimate each. Even all of them leave about 610
  cycles, so meeting 384 needs fewer urgent contenders or fewer shared
  resources on the path of a read. The directed worst case reaches 248
  cycles, because it lines up at most two releases in one cycle, so the
  lookup, round-issue and room waits stay far from their figures.
- The bounds are loose, and measured maxima are about a seventh of them or
  less. With retire allowances of 1423 cycles for a cluster and 1059 for an
  AXI port, the pin-side start of a busy requester's transaction is often
  unknown, so the random tests check those through `MAX_LATENCY` and the
  per-entry term checks rather than at the pins. The term checks and the
  bound tables still count the pool entries as urgent contenders, although
  time-critical work no longer enters them. That overstates the waits.
- Two cover points are not hit by the top-level tests, so the coverage
  target's cover point part is missed. No top-level test reaches the
  best-effort turn of the tracker's arbiters (`best_effort_turn`), only its
  unit testbench, and no AXI test has a burst whose pieces are done while
  an older burst of its ID is still open (`same_id_waits`).
  `test_victim_buffer_full` fills the victim buffer only with DRAM write
  responses later than the contract allows, so it checks data and progress
  and not latency.
- The write queue of 32 lines is sized by an estimate of the slot budget's
  backlog, not derived, and a larger burst of writes stalls the victim
  path. A DRAM read that has lost its line to a newer write has its data
  dropped. That argument is reasoned, not proved. Reads that wait for a
  victim or for the queue's return path are reached only by the memory
  unit testbench.
- Time-critical AXI pieces and time-critical maintenance line operations
  run one at a time, in the requester's single reserved entry. A pool port
  carries at most four reads at once in its eight tracker entries, and no
  test shows a port holding all eight.
- The SLC walk of the maintenance engine reads at most one tag set every
  three cycles, so a walk of the full-size SLC takes at least 768 cycles.
  No counter is tested at saturation. `OVER_COUNT` needs at least 524,280
  cycles of one requester's traffic and the 32-bit counters at least 4.9
  billion.
- A write-back crossing answered in time can still time out when the
  cluster's own snoop data is on its data channel or the port is replaying
  another crossing. The requester then gets an error, and no data is lost.
- hn is about 700,000 cells, nearly all of them registers in the ports, the
  tracker entries' line buffers and the memory port, and it stays near that
  size at the layout sizes. The 32-line write queue, the queue return path,
  the arbiters and the region lookups before eligibility added about 90,000
  cells to hn and 110,000 to pool. The worst setup path of both builds runs
  through the latency monitor's maximum tree, with +0.169 ns in the pool
  build before placement, and hold slack before placement is negative at
  the SRAM data inputs, which is left to the layout's hold repair.
- `make pnr`, the netlist simulation from X and the equivalence check of
  the routed netlist do not exist yet.
- The lookup pipeline's unit test model and the tests `test_tc_admission`,
  `test_schedule_status` and `test_best_effort_pool` were written by the
  designers of those units, so they are not independent. The top-level
  `test_adm_*` tests check the admission rules independently.
- The two tops repeat their port and monitor wiring, and the two latency
  worst-case tests share set-up code that could be one helper.
