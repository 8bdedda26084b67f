"""A DRAM read whose line is written again while the read is still open."""

import cocotb

from units.memory.bench import MemoryBench, done, hold_writes, read, tracker_write
from units.memory.dram import DramConfig
from units.memory.memory_model import BEATS

LINE = 0x4100


def beats_of(record):
    data = 0
    for beat, (value, _unknown) in enumerate(record.beats):
        data |= value << (128 * beat)
    return data


async def lost_read(bench, entry, line, gap, order):
    """Entry reads line at DRAM, the line is written gap cycles after the AR, and
    two later reads of the line follow: one while the write is queued, one after
    its B. With order "old" DRAM takes the write only after the first read is
    done, with "new" it sends no read data until the write's B, and otherwise it
    answers as it likes. Returns the old and new line, the records of the three
    reads and the write."""
    old = bench.dram.line(line)
    first = read(bench, entry, line)
    await bench.until(lambda: first.record is not None and first.record.ar_cycle is not None,
                      100, "AR of the first read")
    await bench.cycles(gap)
    hold_writes(bench, order == "old")
    write = tracker_write(bench, line)
    await bench.until(lambda: write.accepted is not None, 50, "the newer write")
    queued = read(bench, (entry + 1) % 16, line, at=bench.cycle + 1)
    if order == "new":
        bench.dram.config.r_valid = 0.0
        await bench.until(lambda: write.record.b_cycle is not None, 200, "B of the newer write")
        bench.dram.config.r_valid = 1.0
    lost = await done(bench, first, "the first read")
    hold_writes(bench, False)
    after_queue = await done(bench, queued, "the read of the queued line")
    await bench.until(lambda: write.record.b_cycle is not None, 200, "B of the newer write")
    later = read(bench, (entry + 2) % 16, line, at=bench.cycle + 3)
    after_b = await done(bench, later, "the read after the B")

    return old, write.data, lost, after_queue, after_b, write.record


@cocotb.test()
async def write_passes_open_read(dut):
    """The write goes to DRAM while the older read is still open. The older read
    gets four DRAM beats on its own ARID, never a queue line, and its data is either
    the old line or the new one, whole. The reads that follow get the new line."""
    bench = MemoryBench(dut, DramConfig(min_latency=30, max_latency=40, interleave=False))
    await bench.start()

    seen = {"old": 0, "new": 0}
    trials = [(gap, None) for gap in (0, 1, 2, 4, 8, 16)]
    trials += [(gap, order) for gap in (0, 4) for order in ("old", "new")]
    for trial, (gap, order) in enumerate(trials):
        line = LINE + trial
        old, new, lost, after_queue, after_b, write = await lost_read(bench, 3, line, gap, order)

        assert lost.stale, f"gap {gap}: the first read was not marked as having lost its line"
        assert lost.from_queue == [0] * BEATS, f"gap {gap}: the lost read got a queue line"
        assert lost.ar_cycle is not None and len(lost.beats) == BEATS
        if order != "old":
            assert write.aw_cycle is not None and write.aw_cycle < lost.done, \
                f"gap {gap}: the write waited for the open read (AW {write.aw_cycle}, " \
                f"read done {lost.done})"
        value = beats_of(lost)
        assert value in (old, new), \
            f"gap {gap}: the lost read returned a line that is neither the old nor the new one"
        seen["old" if value == old else "new"] += 1

        assert after_queue.from_queue == [1] * BEATS and after_queue.ar_cycle is None, \
            f"gap {gap}: the read of the queued line went to DRAM"
        assert beats_of(after_queue) == new, f"gap {gap}: the queued line was not the new one"
        assert beats_of(after_b) == new, f"gap {gap}: the read after the B missed the new line"
        assert bench.dram.line(line) == new

    await bench.drain()
    bench.report()
    dut._log.info(f"lost reads returned the old line {seen['old']} times and the new line "
                  f"{seen['new']} times")
    assert seen["new"] > 0 and seen["old"] > 0, "the lost reads did not see both orders"


@cocotb.test()
async def write_answers_read_before_ar(dut):
    """A read whose AR has not been offered when a newer line of it enters the queue
    is answered from the queue and never sent to DRAM."""
    bench = MemoryBench(dut, DramConfig(min_latency=30, max_latency=40))
    await bench.start()

    bench.dram.config.ar_ready = 0.0
    blocker = read(bench, 9, LINE + 0x40)
    await bench.until(lambda: blocker.record is not None and bench.get("ar_valid"), 50,
                      "the blocking AR")
    waiting = read(bench, 10, LINE + 0x41)
    await bench.cycles(3)
    write = tracker_write(bench, LINE + 0x41)
    await bench.until(lambda: write.accepted is not None, 50, "the newer write")
    record = await done(bench, waiting, "the read behind the held AR")
    assert record.ar_cycle is None and record.from_queue == [1] * BEATS
    assert beats_of(record) == write.data
    bench.dram.config.ar_ready = 1.0
    await done(bench, blocker, "the blocking read")
    await bench.drain()
    bench.report()
