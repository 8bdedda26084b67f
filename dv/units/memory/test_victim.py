"""Victim reads from the SLC rows through the victim buffer and the write queue to DRAM."""

import cocotb

from units.memory.bench import MemoryBench, SlcRequest, WriteRequest
from units.memory.memory_model import (FULL_STRB, SLC_READ_TO_ENTRY, SLC_READ_TO_VICTIM,
                                       SLC_WRITE, WAYS)


def fill_row(bench, line, way):
    rng = bench.rng
    return bench.slc_access(SlcRequest(SLC_WRITE, line, way, entry=rng.randrange(16),
                                       data=rng.getrandbits(512), strb=FULL_STRB))


def victim(bench, line, way, at=0):
    return bench.slc_access(SlcRequest(SLC_READ_TO_VICTIM, line, way,
                                       entry=bench.rng.randrange(16), at=at))


async def settle(bench):
    await bench.until(lambda: not bench.slc_queue and bench.slc_item is None, 200)


@cocotb.test()
async def victim_to_dram(dut):
    bench = MemoryBench(dut, limit=20000)
    rng = bench.rng
    sets = bench.slc.sets
    await bench.start()

    # One victim at a time
    lines = []
    for index in range(16):
        set_index = (index * 5) % sets
        way = index % WAYS
        line = set_index + sets * (100 + index)
        fill_row(bench, line, way)
        await settle(bench)
        await bench.cycles(rng.randrange(3))
        victim(bench, line, way)
        await settle(bench)
        await bench.until(bench.idle, 300, "the victim to reach DRAM")
        lines.append(line)
    assert bench.stats["victims_drained"] == 16

    # Writes around a victim read
    line = 7 + sets * 300
    fill_row(bench, line, 3)
    victim(bench, line, 3)
    bench.slc_access(SlcRequest(SLC_WRITE, line, 3, data=rng.getrandbits(512),
                                strb=rng.getrandbits(64)))
    victim(bench, line + sets, 3)
    bench.slc_access(SlcRequest(SLC_READ_TO_ENTRY, line, 3, entry=9))
    await bench.drain()

    # More victims than buffer slots
    rows = [(set_index + sets * 400, way) for set_index in (10, 11) for way in range(WAYS)]
    for line, way in rows:
        fill_row(bench, line, way)
    for line, way in rows:
        victim(bench, line, way)
    await bench.drain()
    bench.report()


@cocotb.test()
async def victim_buffer_full(dut):
    bench = MemoryBench(dut, limit=20000)
    rng = bench.rng
    sets = bench.slc.sets
    depth = bench.victim_depth
    config = bench.dram.config
    await bench.start()

    rows = [(set_index + sets * 500, way) for set_index in (20, 21) for way in range(WAYS)]
    for line, way in rows:
        fill_row(bench, line, way)
    await settle(bench)

    # Write queue filled with DRAM stalled
    config.aw_ready = 0.0
    config.w_ready = 0.0
    writes = [bench.write(WriteRequest(kind=rng.randrange(3), entry=rng.randrange(16),
                                       line=0x1000 + index, data=rng.getrandbits(512)))
              for index in range(bench.write_depth + 2)]
    await bench.cycles(bench.write_depth + 30)
    accepted = sum(w.accepted is not None for w in writes)
    dut._log.info(f"write queue took {accepted} lines with DRAM stalled")
    assert accepted == bench.write_depth, \
        f"write queue took {accepted} lines, expected {bench.write_depth}"
    assert not int(dut.wr_ready.value) and not int(dut.victim_ready.value)

    # Victim buffer filled
    for line, way in rows[:depth]:
        victim(bench, line, way)
    await settle(bench)
    await bench.cycles(10)
    assert len(bench.victims) == depth and int(dut.victim_valid.value)

    # Other accesses still accepted
    fill_row(bench, rows[depth][0], rows[depth][1])
    read = bench.slc_access(SlcRequest(SLC_READ_TO_ENTRY, rows[0][0], rows[0][1], entry=3))
    await settle(bench)
    assert read.accepted is not None

    # Victim read stalled until a drain
    blocked = victim(bench, rows[depth][0], rows[depth][1])
    await bench.cycles(20)
    assert blocked.accepted is None, "victim read accepted with the victim buffer full"
    assert not int(dut.slc_req_ready.value)
    stalled_from = bench.cycle
    config.aw_ready = 1.0
    config.w_ready = 1.0
    await bench.until(lambda: blocked.accepted is not None, 500, "the blocked victim read")
    dut._log.info(f"blocked victim read accepted {blocked.accepted - stalled_from} cycles "
                  "after DRAM resumed")
    for line, way in rows[depth + 1:]:
        victim(bench, line, way)
    await bench.drain()
    bench.report()
