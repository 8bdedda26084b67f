"""Writes with byte strobes read back from both SLC data banks and every way."""

import cocotb

from units.memory.bench import MemoryBench, SlcRequest
from units.memory.memory_model import FULL_STRB, SLC_READ_TO_ENTRY, SLC_WRITE, WAYS

TAGS = 1 << 20


def line_of(bench, set_index, tag):
    return set_index + bench.slc.sets * tag


def random_strobe(rng):
    shape = rng.randrange(4)
    if shape == 0:
        return rng.getrandbits(64) or 1
    if shape == 1:
        return 1 << rng.randrange(64)
    if shape == 2:
        return FULL_STRB ^ (1 << rng.randrange(64))
    first = rng.randrange(64)
    last = rng.randrange(first, 64)
    return ((1 << (last + 1)) - 1) ^ ((1 << first) - 1)


@cocotb.test()
async def slc_write_read_back(dut):
    bench = MemoryBench(dut, limit=60000)
    rng = bench.rng
    sets = bench.slc.sets
    await bench.start()

    # Every row written whole and read back
    rows = [(s, w) for s in range(sets) for w in range(WAYS)]
    for set_index, way in rows:
        line = line_of(bench, set_index, rng.randrange(TAGS))
        bench.slc_access(SlcRequest(SLC_WRITE, line, way, entry=rng.randrange(16),
                                    data=rng.getrandbits(512), strb=FULL_STRB))
    for set_index, way in rows:
        line = line_of(bench, set_index, rng.randrange(TAGS))
        bench.slc_access(SlcRequest(SLC_READ_TO_ENTRY, line, way, entry=rng.randrange(16)))
    await bench.until(lambda: not bench.slc_queue and bench.slc_item is None, 3 * len(rows))
    await bench.cycles(3)
    assert bench.stats["slc_reads"] == len(rows)

    # Random strobes on a few sets
    edge_sets = sorted({0, 1, 2, 3, sets - 2, sets - 1} | {rng.randrange(sets) for _ in range(6)})
    for _ in range(600):
        set_index = rng.choice(edge_sets)
        way = rng.randrange(WAYS)
        line = line_of(bench, set_index, rng.randrange(TAGS))
        bench.slc_access(SlcRequest(SLC_WRITE, line, way, entry=rng.randrange(16),
                                    data=rng.getrandbits(512), strb=random_strobe(rng)))
        gap = rng.choice([0, 0, 0, 1, 2, 5])
        # Another tag of the same set reads the same row, as the row is set and way alone
        alias = line_of(bench, set_index, rng.randrange(TAGS))
        bench.slc_access(SlcRequest(SLC_READ_TO_ENTRY, alias, way, entry=rng.randrange(16),
                                    at=bench.cycle + gap))
        await bench.until(lambda: not bench.slc_queue and bench.slc_item is None, 20)

    # Random mix with idle cycles
    for _ in range(2000):
        set_index = rng.choice(edge_sets)
        way = rng.randrange(WAYS)
        line = line_of(bench, set_index, rng.randrange(TAGS))
        if rng.random() < 0.5:
            request = SlcRequest(SLC_WRITE, line, way, entry=rng.randrange(16),
                                 data=rng.getrandbits(512), strb=random_strobe(rng))
        else:
            request = SlcRequest(SLC_READ_TO_ENTRY, line, way, entry=rng.randrange(16))
        request.at = bench.cycle + rng.choice([0, 0, 0, 1, 3])
        bench.slc_access(request)
        await bench.until(lambda: not bench.slc_queue and bench.slc_item is None, 20)

    await bench.drain()
    bench.report()
    assert bench.stats["slc_reads"] >= len(rows) + 600
