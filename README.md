# Slope-HN

Slope-HN is a time-predictable coherent home node and shared memory pool for
four CPU clusters and four IO-coherent AXI4 masters, written in
SystemVerilog. It has a 4,096-entry 8-way snoop filter, a 128 KiB 8-way
memory-side SLC, a 32-slot TDMA admission schedule with slack reclamation,
and a worst-case latency for every admitted transaction that is derived in
the documentation. It runs on one clock near 64 MHz and targets IHP SG13G2
with its SRAM macros.

```
 cluster 0..3 --> cluster port --+
 AXI 0..3     --> IO port -------+--> TDMA      --> region --> tracker ----+--> lookup: snoop filter + SLC tags
                                      scheduler     table      16 entries  +--> snoop engine --> cluster snoops
 APB          --> registers                                                +--> SLC data, 2 banks, victim buffer
                                                                           +--> memory port  --> AXI4 to DRAM
```

The hn build (`slh_hn_top`) is the coherent home node. The pool build
(`slh_pool_top`) has eight AXI4 ports and no snoop filter or snoop engine,
for pooling memory between non-coherent masters. Both come from the same
units.

## Documentation

- `doc/architecture.rst`: how the block works, for a new colleague
- `doc/interface.rst`: ports, cluster protocol, AXI and DRAM behaviour,
  register map and reset, enough to verify from
- `doc/latency.rst`: the latency bound, term by term, and the measured maxima
- `doc/design_review.rst`: the faults found in the plan and their tests
- `doc/protocol_models.rst`: the Murphi models of the protocol and the lookup
  pipeline, their counterexamples and the rules they settle
- `sw/slh_regs.h`: register header for software
- `tools/README.rst`: tool versions and which tool runs each step

## Features that work now

- Four cluster ports with credits, write-back line buffers and write-back
  crossings resolved at the snoop answer.
- Every cluster request class: ReadShared, ReadUnique, CleanUnique (with the
  lost-copy case), MakeUnique, WriteBackFull, WriteCleanFull, Evict and the
  clean operations, including clean to physical storage, which answers after
  the DRAM write response.
- Four AXI4 IO ports with 16 outstanding transactions, per-ID order,
  snoopable and non-snoopable reads and writes of one line with byte strobes.
- TDMA admission with active and shadow tables, swaps at frame boundaries
  and round-robin reclamation of idle slots, and the region table with host
  masks, shareable and private regions, classes and SLC way masks.
- The 16-entry tracker with same-line chains, the shared lookup pipeline,
  back-invalidation, the snoop engine with contract timers and quarantine,
  the SLC with way pinning and locked ways, and the memory port.
- The APB register block (schedule, regions, locked ways, contracts,
  interrupts) and the pool build.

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
| `mutants` | 30 one-line faults (deliberate test bugs, in copies) against their catching tests | 29 rows (see below) |
| `model` | the Murphi models in `model/` (needs the `rumur` package) | no |

CI (`.ci/run`) runs every mutant row that a simulation judges. Row m27 is
judged by an equivalence proof that takes about 15 minutes, and runs with the
plain `make mutants`.

## Measured results

| Result | Target | Measured | Make target |
|---|---|---|---|
| Cluster latency under the reset table (clusters 0 to 3) | at most 384 cycles, bound 377 | 77, 92, 95, 90 cycles | `make test` (`test_latency_random`) |
| Idle slots carrying best-effort work, hn build | at least 90% | 318 of 318 | `make test` (`test_reclamation`) |
| Idle slots carrying best-effort work, pool build | at least 90% | at least 95.6% | `make test` (`test_pool_reclamation`) |
| Memory write queue under one read and two writes per slot | never full (16 lines) | at most 11 lines | `make test` (`memory_throughput`) |
| Regression | all pass | 65 of 65 | `make test` |
| Line and branch coverage of the RTL (hn tests) | 90% in every unit | 99.1% of lines, 98.1% of branches, every unit at least 91% | `make coverage` |
| Formal proofs | all proved | 15 properties proved unbounded, cover points reached | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 27 killed, 1 proved equivalent, 2 waived | `make mutants` |

## Known issues

- The protocol models' rule that a WriteCleanFull response can only lower
  the cluster's state (counterexample PM-8 in `doc/protocol_models.rst`) is
  not yet in `doc/interface.rst`, the cluster model or the RTL, and the
  directed tests named for the models' counterexamples are not written yet,
  except `test_rv3_makeunique_dirty`.
- The maintenance engine (range CMOs and SLC clean by region or partition)
  is not built. Requester 8 never requests, so its slot is always reclaimed.
- The monitor, log and maintenance registers are reserved and read as zero.
- AXI bursts that cross a 64-byte line are answered with SLVERR and have no
  effect. Line splitting is not built.
- `make synth` and `make pnr` do not exist yet, and `syn/` is empty.
- A read that meets a partial write or a victim on its way to the write
  queue waits for it in the memory port. That wait is not a term of the
  latency bound yet.
- The latency terms are design targets that have not been measured one by
  one, and random traffic stays far below the bounds.
- The lookup pipeline's unit test model was written by the pipeline's own
  designer, so it is not independent. The top-level tests are.
