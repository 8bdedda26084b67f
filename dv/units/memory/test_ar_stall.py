"""Read address channel held by DRAM while further reads arrive."""

import cocotb

from units.memory.bench import MemoryBench, ReadRequest


@cocotb.test()
async def ar_held_while_stalled(dut):
    bench = MemoryBench(dut)
    config = bench.dram.config
    await bench.start()

    # High entry stalled, then a lower one
    config.ar_ready = 0.0
    first = bench.read(ReadRequest(9, 0xC000))
    await bench.cycles(4)
    second = bench.read(ReadRequest(2, 0xC001))
    await bench.cycles(6)
    config.ar_ready = 1.0
    for request in (first, second):
        await bench.until(lambda: request.record is not None and request.record.done is not None,
                          200, f"read entry {request.entry}")
    dut._log.info(f"AR of entry 9 in cycle {first.record.ar_cycle}, entry 2 in cycle "
                  f"{second.record.ar_cycle}")
    await bench.drain()
    bench.report()
