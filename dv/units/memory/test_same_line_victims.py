"""A line evicted twice while a write of it is queued, with a read of that line waiting."""

import cocotb

from units.memory.bench import MemoryBench, SlcRequest, done, read, tracker_write
from units.memory.memory_model import FULL_STRB, SLC_READ_TO_VICTIM, SLC_WRITE


@cocotb.test()
async def read_waits_for_younger_victim(dut):
    bench = MemoryBench(dut)
    sets = bench.slc.sets
    config = bench.dram.config
    await bench.start()

    # Write queue full with a write of the line, all at DRAM waiting for their B
    line = 21 + sets * 1100
    config.b_valid = 0.0
    tracker_write(bench, line)
    for index in range(bench.write_depth - 1):
        tracker_write(bench, 0xA000 + index)
    await bench.until(lambda: not bench.wr_queue and bench.wr_item is None, 100)

    # The line leaves way 1, comes back whole into way 0 and leaves again
    for way in (1, 0):
        bench.slc_access(SlcRequest(SLC_WRITE, line, way, data=bench.rng.getrandbits(512),
                                    strb=FULL_STRB))
    victims = [bench.slc_access(SlcRequest(SLC_READ_TO_VICTIM, line, way, entry=way))
               for way in (1, 0)]
    await bench.until(lambda: not bench.slc_queue and bench.slc_item is None, 50)

    # A read of the line waits for the younger victim
    request = read(bench, 7, line, at=bench.cycle + 1)
    await bench.cycles(40)
    config.b_valid = 1.0
    record = await done(bench, request, "read of the twice evicted line")
    dut._log.info(f"victims accepted in cycles {victims[0].accepted} and "
                  f"{victims[1].accepted}, read answered in cycle {record.done}")
    await bench.drain()
    bench.report()
