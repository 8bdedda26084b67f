"""Reads answered from the write queue while their writes finish at DRAM."""

import cocotb

from units.memory.bench import MemoryBench, done, read, tracker_write
from units.memory.dram import DramConfig


@cocotb.test()
async def reads_from_queue_back_to_back(dut):
    bench = MemoryBench(dut, DramConfig(max_latency=12, worst=True))
    await bench.start()

    # Full writes, then one read a cycle
    lines = [0x9000 + index for index in range(4)]
    for line in lines:
        tracker_write(bench, line)
    await bench.until(lambda: not bench.wr_queue and bench.wr_item is None, 50)
    requests = [read(bench, index, line, at=bench.cycle + 1 + index)
                for index, line in enumerate(lines)]
    for request in requests:
        record = await done(bench, request, f"read entry {request.entry}")
        write = bench.memory.by_line[record.line][-1]
        dut._log.info(f"read entry {record.entry} in cycle {record.cycle}: from_queue "
                      f"{record.from_queue[0]}, done in cycle {record.done}, write B in cycle "
                      f"{write.b_cycle}")
    await bench.drain()
    bench.report()
