"""Reset in the middle of traffic, and accesses in the first cycle after it."""

import cocotb

from units.memory.bench import MemoryBench, ReadRequest, SlcRequest, WriteRequest
from units.memory.dram import DramConfig
from units.memory.memory_model import (FULL_STRB, KIND_PERSIST, SLC_READ_TO_ENTRY,
                                       SLC_READ_TO_VICTIM, SLC_WRITE)
from units.memory.traffic import RandomTraffic, pick_lines


@cocotb.test()
async def reset_in_traffic(dut):
    config = DramConfig(aw_ready=0.7, w_ready=0.7, r_valid=0.8, b_valid=0.8, read_errors=0.05,
                        write_errors=0.05)
    bench = MemoryBench(dut, config, limit=12000)
    rng = bench.rng
    sets = bench.slc.sets
    await bench.start()

    # Reads here take lines that are never written, which keeps this test on reset
    # alone; reads that meet queued writes are the ordering tests' subject
    traffic = RandomTraffic(bench, pick_lines(bench, 12), slc_load=0.6, write_load=0.4,
                            read_load=0.4, read_lines=[0xF000 + index for index in range(8)])
    for round_number in range(4):
        traffic.prefill()
        await bench.until(lambda: not bench.slc_queue and bench.slc_item is None, 600)
        bench.generator = traffic
        await bench.cycles(rng.randrange(150, 500))
        bench.generator = None
        opened = (len(bench.reads), len(bench.memory.outstanding()), len(bench.victims))
        row_line = 40 + round_number + sets * 50
        first = {}

        def first_cycle():
            first["write"] = bench.slc_access(SlcRequest(
                SLC_WRITE, row_line, 6, entry=1, data=rng.getrandbits(512), strb=FULL_STRB))
            first["read"] = bench.read(ReadRequest(0, 0xE000 + round_number))
            first["tracker"] = bench.write(WriteRequest(
                kind=KIND_PERSIST, entry=2, line=0xE100 + round_number,
                data=rng.getrandbits(512)))

        await bench.reset(rng.randrange(1, 4), first_requests=first_cycle)
        start = bench.cycle
        dut._log.info(f"reset {round_number} with {opened[0]} reads, {opened[1]} queued writes "
                      f"and {opened[2]} victims open")

        # First-cycle requests
        await bench.cycles(1)
        for name, request in first.items():
            assert request.accepted == start, \
                f"{name} in the first cycle after reset accepted in cycle {request.accepted}"
        bench.slc_access(SlcRequest(SLC_READ_TO_ENTRY, row_line, 6, entry=3))
        bench.slc_access(SlcRequest(SLC_READ_TO_VICTIM, row_line, 6, entry=4))
        bench.read(ReadRequest(5, 0xE100 + round_number, at=bench.cycle + 2))
        await bench.drain()

    bench.report()
    readies = ", ".join(f"{name} {value}" for name, value in sorted(bench.reset_readies.items()))
    dut._log.info(f"ready outputs seen high during reset: {readies}")
