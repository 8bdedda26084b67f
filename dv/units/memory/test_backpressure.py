"""Write channels held by DRAM while writes queue up behind them."""

import cocotb

from units.memory.bench import MemoryBench, WriteRequest
from units.memory.memory_model import FULL_STRB, KIND_PERSIST


@cocotb.test()
async def aw_and_w_held_while_stalled(dut):
    bench = MemoryBench(dut)
    config = bench.dram.config
    rng = bench.rng
    await bench.start()

    # Stalled AW, then stalled W
    config.aw_ready = 0.0
    for index in range(6):
        bench.write(WriteRequest(kind=KIND_PERSIST, entry=index, line=0xD000 + index,
                                 data=rng.getrandbits(512),
                                 strb=FULL_STRB if index % 2 else 0))
    await bench.cycles(12)
    config.aw_ready = 1.0
    config.w_ready = 0.0
    await bench.cycles(12)
    config.w_ready = 0.3
    config.b_valid = 0.3
    await bench.drain()
    bench.report()
