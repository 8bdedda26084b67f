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
  the DRAM write response.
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
  masks, shareable and private regions, classes and SLC way masks.
- The 16-entry tracker with same-line chains, the shared lookup pipeline,
  back-invalidation (the victim line's SLC way stays pinned for it), the
  snoop engine with contract timers and quarantine, the SLC with way pinning
  and locked ways, and the memory port.
- Per-requester latency monitors (`MAX_LATENCY`, `BOUND`, `OVER_COUNT`,
  bound-violation interrupt), event counters (filter hits, snoops sent,
  back-invalidations, reclaimed and idle slots) and logs of snoop timeouts,
  CompAck timeouts and DRAM errors. Every latency term (A, S, H, Hm, B) is
  asserted per tracker entry in every test.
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
| Cluster latency, directed worst case under the reset table | at most 384 cycles (derived bound 383) | 266 cycles | `make test` (`test_latency_worst_case`) |
| Cluster latency, random traffic with every AXI port saturated, three seeds | within the bound of 383 | at most 100 cycles | `make test` (`test_latency_random` and its seeds) |
| AXI port 0, directed worst case | within its bound of 446 | 321 cycles | `make test` (`test_latency_worst_case_axi`) |
| Maintenance engine, one-line commands | within its bound of 587 | 285 cycles | `make test` (`test_maint_latency`) |
| Idle slots carrying best-effort work, hn build | at least 90% | 319 of 320 | `make test` (`test_reclamation`) |
| Idle slots carrying best-effort work, pool build | at least 90% | at least 95.5% | `make test` (`test_pool_reclamation`) |
| Memory write queue under one read and two writes per slot | never full (16 lines) | at most 11 lines | `make test` (`memory_throughput`) |
| Regression | all pass | 108 of 108 pass, and the 8 listed known issues fail | `make test` |
| Line and branch coverage of the RTL (hn tests) | 90% in every unit, every cover point | 99.3% of lines, 98.8% of branches, every unit at least 92.6%, 54 of 54 cover points | `make coverage` |
| Protocol models | no error, each within five minutes | the message model 4.09 million states in 45 s, the pipeline model 0.88 million in 16 s, on 8 cores | `make model` |
| Formal proofs | all proved | 9 tasks pass: 5 unbounded proofs and 4 cover tasks | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 44 rows: 39 killed, 3 proved equivalent, 2 waived | `make mutants` |
| Synthesis of hn at full size, 64 MHz | no negative setup slack at the slow and fast corners | 698,921 cells and 30 macros (15.8 mm²), setup slack +0.705 ns slow, +4.388 ns fast | `make synth` |
| Synthesis of pool at full size, 64 MHz | no negative setup slack at the slow and fast corners | 618,758 cells and 21 macros (14.5 mm²), setup slack +0.230 ns slow, +4.027 ns fast | `make synth` |

The latency figures are maxima of runs. The bounds come from the derivation
in `doc/latency.rst`, which is not yet sound for the worst case (see the
first known issue). The eqy proof rows m27 and m42 were last run when they
were added, not on this commit.

## Known issues

- The latency bound is not proven for the worst case, so the 384-cycle
  target is not shown to hold. The derived cluster bound under the reset
  table is 383, but the waits for shared resources after release (port
  buffer read, lookup arbitration, snoop round issue, SLC bank, DRAM read
  return path and the requester's own response channel) are derived in
  `doc/latency.rst` and are not inside its figures. With the AXI ports
  saturated the per-entry term checks fail (`test_latency_io` and its two
  seeds, where a cluster read reaches S = 59 against 51, and
  `test_pool_random_seed2`, S = 53). These tests are listed as known
  issues. A sweep of 270 further seeds of the random tests, run before the
  last fixes of the joined design, found the same
  `TermS` failure in 7 of 26 seeds of `test_pool_random`, and one `TermB`
  failure, where a back-invalidation ahead of a transaction took longer than
  B = 37 under late snoops, the slowest DRAM and saturated AXI ports
  (`test_latency_stress_seed20`, listed as a known issue).
  The review of the changed plan (RV2-1 to RV2-12 in
  `doc/design_review.rst`) estimates about 465 cycles once these waits are
  terms, so the target needs structural changes that are not made.
- A read that meets the no-strobe write of a clean to physical storage, or
  a queued partial write, waits for it in the memory port, up to Wp = 104
  cycles beyond S (LT-3, `test_latency_clean_physical` and
  `test_pool_random_seed4`, listed as known issues). A clean to physical
  storage also waits for every write queued ahead of it, which no bound
  covers (RV2-4).
- The maintenance hold term Hm = 40 does not count the copy of an engine
  clean to physical storage into the write queue, which needs at least 3
  more cycles (RV2-1). Only one-line commands other than clean to physical
  storage are measured against the engine's bound, and the SLC clean hold
  time is not measured on its own.
- A read behind a long read on the same AXI port waits until every piece of
  the long read is admitted, whatever its ID, because read pieces are
  admitted in AR order. In the pool build a port has four read buffers for
  up to eight tracker entries. The per-burst bound T(N) is derived but not
  measured, and the random burst tests check read data as any version since
  the read started, not exactly.
- The SLC walk of the maintenance engine reads at most one tag set every
  three cycles, so a walk of the full-size SLC takes at least 768 cycles.
  A command that finds neither its own slot nor an idle slot is not tested,
  and no counter is tested at saturation. `test_maint_traffic_seed22`
  fails its own floor of 8 finished commands (7 finish), and is listed as a
  known issue until the floor is derived from the command length.
- A write-back crossing answered in time can still time out when the
  cluster's own snoop data is on its data channel or the port is replaying
  another crossing. The requester then gets an error, and no data is lost.
- hn is about 700,000 cells, nearly all of them registers in the ports, the
  tracker entries' line buffers and the memory port, and it stays near that
  size at the layout sizes. The worst setup path (the latency monitor's
  maximum tree) has +0.230 ns in the pool build before placement, and hold
  slack before placement is negative at the SRAM data inputs, which is left
  to the layout's hold repair.
- `make pnr`, the netlist simulation from X and the equivalence check of
  the routed netlist do not exist yet.
- The lookup pipeline's unit test model was written by the pipeline's own
  designer, so it is not independent. The top-level tests are.
- The two tops repeat their port and monitor wiring, and the two latency
  worst-case tests share set-up code that could be one helper.
