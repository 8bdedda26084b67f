"""One line read and two line writes every 8 cycles, the memory slot budget."""

import cocotb

from units.memory.bench import MemoryBench, ReadRequest, SlcRequest, WriteRequest
from units.memory.dram import DramConfig
from units.memory.memory_model import (FULL_STRB, KIND_BACK_INVAL, KIND_NO_ALLOC,
                                       SLC_READ_TO_VICTIM, SLC_WRITE, WAYS)

SLOT = 8
CYCLES = 2000
ROWS = 16


async def slot_budget(dut, config):
    bench = MemoryBench(dut, config, limit=CYCLES + 3000)
    rng = bench.rng
    sets = bench.slc.sets
    await bench.start()

    # Sixteen rows over both banks, rewritten and evicted in turn
    rows = [(set_index, way) for set_index in (30, 31) for way in range(WAYS)]
    start = bench.cycle + 4
    slots = CYCLES // SLOT
    requests = []
    for slot in range(slots):
        base = start + SLOT * slot
        set_index, way = rows[slot % ROWS]
        requests.append(bench.slc_access(SlcRequest(
            SLC_WRITE, set_index + sets * (2000 + slot), way, data=rng.getrandbits(512),
            strb=FULL_STRB, at=base)))
        requests.append(bench.read(ReadRequest(slot % 16, 0x200000 + slot, at=base + 1)))
        requests.append(bench.write(WriteRequest(
            kind=rng.choice([KIND_BACK_INVAL, KIND_NO_ALLOC]),
            entry=rng.randrange(16), line=0x100000 + slot, data=rng.getrandbits(512),
            at=base + 2)))
        requests.append(bench.slc_access(SlcRequest(
            SLC_READ_TO_VICTIM, set_index + sets * (3000 + slot), way,
            entry=rng.randrange(16), at=base + 4)))

    await bench.until(lambda: bench.cycle > start + CYCLES, CYCLES + 100, "the slot schedule")
    await bench.drain()
    bench.report()

    late = [r for r in requests if r.accepted != r.at]
    reads = [r.record for r in requests if isinstance(r, ReadRequest)]
    dut._log.info(f"{slots} slots: {len(reads)} reads, {2 * slots} line writes, write queue "
                  f"occupancy max {bench.occupancy_max} of {bench.write_depth}, read latency "
                  f"max {bench.read_latency_max} cycles")
    assert not bench.ready_drops, f"ready dropped: {dict(bench.ready_drops)}"
    assert not late, f"{len(late)} requests not taken in their cycle, first {late[0]}"
    assert all(r.done is not None for r in reads)
    assert bench.stats["victims_drained"] == slots and bench.stats["tracker_writes"] == slots


@cocotb.test()
async def slot_budget_random_latency(dut):
    await slot_budget(dut, DramConfig(max_latency=40, interleave=False))


@cocotb.test()
async def slot_budget_worst_latency(dut):
    await slot_budget(dut, DramConfig(max_latency=40, worst=True, interleave=False))
