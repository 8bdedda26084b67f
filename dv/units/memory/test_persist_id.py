"""Clean to physical storage on its own write ID, behind a full write queue."""

import cocotb

from units.memory.bench import MemoryBench, done, hold_writes, persist_token, tracker_write
from units.memory.dram import DramConfig
from units.memory.memory_model import KIND_PERSIST

LINE = 0x7000
OTHERS = 0x7100
QUEUED = 12


async def fill_queue(bench, count):
    """Queue count writes of other lines while DRAM takes no write."""
    hold_writes(bench, True)
    writes = [tracker_write(bench, OTHERS + index) for index in range(count)]
    await bench.until(lambda: all(w.accepted is not None for w in writes), 200, "queued writes")
    return writes


def b_cycles(writes):
    return [w.record.b_cycle for w in writes]


@cocotb.test()
async def persist_write_passes_queue(dut):
    """An unsent older write of the line is dropped, the persist write goes out on
    AWID 1 ahead of the queued writes of other lines, and the clean completes
    long before the queue has drained."""
    bench = MemoryBench(dut, DramConfig(min_latency=40, max_latency=40))
    await bench.start()

    queued = await fill_queue(bench, QUEUED)
    older = tracker_write(bench, LINE)
    persist = tracker_write(bench, LINE, kind=KIND_PERSIST, entry=2)
    await bench.until(lambda: persist.accepted is not None, 50, "the persist write")
    hold_writes(bench, False)
    clean = await done(bench, persist, "the persist write")
    await bench.drain()
    bench.report()

    assert older.record.dropped and older.record.aw_cycle is None
    assert persist.record.ident == 1
    assert clean.b_cycle is not None
    answered = [cycle for cycle in b_cycles(queued) if cycle < bench.persists[-1].done]
    dut._log.info(f"clean done in cycle {bench.persists[-1].done}, after {len(answered)} of "
                  f"{QUEUED} older writes of other lines had their B")
    assert len(answered) <= 2, "the clean waited for the queue"
    assert bench.dram.line(LINE) == persist.data


@cocotb.test()
async def persist_write_waits_for_sent_write(dut):
    """An older write of the line already at DRAM is waited for: the persist write's
    AW on AWID 1 comes only after that write's B, and both reach DRAM in order.
    A later write of the line waits for the persist write's B and goes on AWID 0."""
    bench = MemoryBench(dut, DramConfig(min_latency=40, max_latency=40))
    await bench.start()

    for trial in range(4):
        line = LINE + 0x10 * trial
        first = tracker_write(bench, line)
        await bench.until(lambda: first.record is not None and first.record.aw_cycle is not None,
                          100, "AW of the first write")
        await bench.cycles(trial * 3)
        persist = tracker_write(bench, line, kind=KIND_PERSIST, entry=4)
        await bench.until(lambda: persist.accepted is not None, 50, "the persist write")
        later = tracker_write(bench, line)
        await done(bench, persist, "the persist write")
        await bench.drain()

        assert first.record.ident == 0 and persist.record.ident == 1 and later.record.ident == 0
        assert first.record.b_cycle < persist.record.aw_cycle, "persist write passed the older one"
        assert persist.record.b_cycle < later.record.aw_cycle, "later write passed the persist write"
        assert bench.dram.line(line) == later.data
    bench.report()


@cocotb.test()
async def token_hands_line_to_lane(dut):
    """A token finds an unsent write of its line behind a full queue. That write goes
    out on AWID 1 ahead of the queue, and the token completes at its B."""
    bench = MemoryBench(dut, DramConfig(min_latency=40, max_latency=40))
    await bench.start()

    queued = await fill_queue(bench, QUEUED)
    write = tracker_write(bench, LINE)
    await bench.until(lambda: write.accepted is not None, 50, "the write of the line")
    token = persist_token(bench, LINE, entry=6)
    await bench.until(lambda: token.accepted is not None, 50, "the token")
    hold_writes(bench, False)
    record = await done(bench, token, "the token")
    await bench.drain()
    bench.report()

    assert write.record.ident == 1, "the token's line did not go on the persist write ID"
    assert record.done == write.record.b_cycle + 1
    answered = [cycle for cycle in b_cycles(queued) if cycle < record.done]
    assert len(answered) <= 2, "the token waited for the queue"
