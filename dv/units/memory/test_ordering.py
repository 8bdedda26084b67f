"""Reads and writes of one line meeting in the memory port."""

import cocotb

from units.memory.bench import (MemoryBench, SlcRequest, done, hold_writes, persist_token,
                                read, tracker_write)
from units.memory.memory_model import (FULL_STRB, KIND_BACK_INVAL, KIND_PERSIST,
                                       SLC_READ_TO_VICTIM, SLC_WRITE)


@cocotb.test()
async def read_from_queue(dut):
    bench = MemoryBench(dut)
    await bench.start()

    # Reads of queued full lines
    hold_writes(bench, True)
    tracker_write(bench, 0x2000)
    await bench.cycles(2)
    first = await done(bench, read(bench, 1, 0x2000), "read of a queued full line")
    tracker_write(bench, 0x2000, kind=KIND_PERSIST)
    await bench.cycles(2)
    second = await done(bench, read(bench, 2, 0x2000), "read of the younger full line")
    assert first.from_queue == [1] * 4 and second.from_queue == [1] * 4

    # Write one cycle ahead of the read
    write = tracker_write(bench, 0x2001)
    await bench.until(lambda: write.accepted is not None, 50)
    third = await done(bench, read(bench, 3, 0x2001, at=bench.cycle + 1), "read right behind")
    assert third.from_queue == [1] * 4
    hold_writes(bench, False)
    await bench.drain()
    bench.report()


@cocotb.test()
async def read_waits_for_victim(dut):
    bench = MemoryBench(dut)
    sets = bench.slc.sets
    await bench.start()

    # Victim held behind a full queue
    rows = [(5 + sets * 600, 2), (6 + sets * 600, 4)]
    for line, way in rows:
        bench.slc_access(SlcRequest(SLC_WRITE, line, way, data=bench.rng.getrandbits(512),
                                    strb=FULL_STRB))
    hold_writes(bench, True)
    for index in range(bench.write_depth):
        tracker_write(bench, 0x3000 + index)
    await bench.until(lambda: not bench.wr_queue and bench.wr_item is None, 100)
    line, way = rows[0]
    held = bench.slc_access(SlcRequest(SLC_READ_TO_VICTIM, line, way, entry=4))
    await bench.until(lambda: held.accepted is not None, 50)
    request = read(bench, 5, line, at=bench.cycle + 5)
    await bench.cycles(60)
    assert request.record is not None and not request.record.beats, \
        "read of a line in the victim buffer answered while the victim was held"
    hold_writes(bench, False)
    record = await done(bench, request, "read of the victim line")
    dut._log.info(f"read of the held victim answered in cycle {record.done}, "
                  f"from_queue {record.from_queue[0]}")

    # Reads right behind the victim read
    for gap in (1, 2, 3, 6):
        await bench.drain()
        line, way = rows[1]
        bench.slc_access(SlcRequest(SLC_WRITE, line, way, data=bench.rng.getrandbits(512),
                                    strb=FULL_STRB))
        victim = bench.slc_access(SlcRequest(SLC_READ_TO_VICTIM, line, way, entry=6))
        await bench.until(lambda: victim.accepted is not None, 50)
        request = read(bench, 7, line, at=victim.accepted + gap)
        record = await done(bench, request, f"read {gap} cycles after the victim read")
        dut._log.info(f"read {gap} cycles after the victim read: from_queue "
                      f"{record.from_queue[0]}, {record.done - record.cycle} cycles")
    await bench.drain()
    bench.report()


@cocotb.test()
async def persist_token_behind_writes(dut):
    bench = MemoryBench(dut)
    config = bench.dram.config
    await bench.start()

    # Token behind held writes, one of its own line
    hold_writes(bench, True)
    tracker_write(bench, 0x4000)
    tracker_write(bench, 0x4100)
    await bench.until(lambda: not bench.wr_queue and bench.wr_item is None, 50)
    token = persist_token(bench, 0x4000, entry=3)
    await bench.cycles(30)
    assert token.record is not None and token.record.done is None
    request = read(bench, 8, 0x4000)
    record = await done(bench, request, "read of a line with a token behind its write")
    assert record.from_queue == [1] * 4
    hold_writes(bench, False)
    await done(bench, token, "token behind two writes")
    await bench.drain()

    # Token with an empty queue completes at once
    token = persist_token(bench, 0x4200, entry=4)
    await done(bench, token, "token with nothing queued", limit=10)
    assert token.record.done == token.record.cycle + 1

    # An older write of its line fails, another line's failure does not count
    hold_writes(bench, True)
    config.write_errors = 1.0
    tracker_write(bench, 0x4300)
    await bench.until(lambda: not bench.wr_queue and bench.wr_item is None, 50)
    failed = persist_token(bench, 0x4300, entry=5)
    clean = persist_token(bench, 0x4301, entry=6)
    await bench.until(lambda: not bench.wr_queue and bench.wr_item is None, 50)
    hold_writes(bench, False)
    await done(bench, failed, "token behind a failing write of its line")
    await done(bench, clean, "token behind a failing write of another line")
    config.write_errors = 0.0
    assert failed.record.error(bench.memory) and not clean.record.error(bench.memory)
    await bench.drain()

    # Persist write completes at its own B, after the one ahead
    hold_writes(bench, True)
    tracker_write(bench, 0x4400)
    own = tracker_write(bench, 0x4401, kind=KIND_PERSIST, entry=7)
    await bench.until(lambda: not bench.wr_queue and bench.wr_item is None, 50)
    hold_writes(bench, False)
    await bench.until(lambda: bench.persists and bench.persists[-1].done is not None, 300,
                      "persist write")
    assert own.record.b_cycle is not None
    await bench.drain()
    bench.report()


@cocotb.test()
async def write_behind_read(dut):
    bench = MemoryBench(dut)
    config = bench.dram.config
    await bench.start()

    # Read in flight at DRAM: the write does not wait for it
    config.min_latency = config.max_latency
    first = read(bench, 11, 0x5000)
    await bench.until(lambda: first.record is not None and first.record.ar_cycle is not None, 50)
    write = tracker_write(bench, 0x5000)
    other = tracker_write(bench, 0x5100)
    record = await done(bench, first, "read in flight")
    await bench.until(lambda: write.record is not None and write.record.aw_cycle is not None, 200)
    dut._log.info(f"read's last beat in cycle {record.done}, write AW in cycle "
                  f"{write.record.aw_cycle}")
    assert write.record.aw_cycle < record.done, "write held behind a read of its line"
    assert record.stale
    await bench.drain()

    # Read offered and held at AR keeps its AR, the write goes ahead
    config.ar_ready = 0.0
    second = read(bench, 12, 0x5001)
    await bench.cycles(3)
    write = tracker_write(bench, 0x5001)
    await bench.cycles(40)
    assert write.record.aw_cycle is not None, "write held behind an offered read of its line"
    config.ar_ready = 1.0
    record = await done(bench, second, "read held at AR")
    assert record.from_queue == [0] * 4
    await bench.drain()

    # Read not yet offered is answered by the line entering the queue
    config.ar_ready = 0.0
    held = read(bench, 12, 0x5003)
    waiting = read(bench, 13, 0x5004)
    await bench.cycles(3)
    write = tracker_write(bench, 0x5004)
    record = await done(bench, waiting, "read answered by a queued line")
    assert record.from_queue == [1] * 4 and record.ar_cycle is None
    config.ar_ready = 1.0
    await done(bench, held, "read held at AR")
    await bench.drain()

    # Read answered from the queue
    config.min_latency = 1
    hold_writes(bench, True)
    tracker_write(bench, 0x5002)
    await bench.cycles(2)
    third = read(bench, 13, 0x5002)
    await done(bench, third, "read from the queue")
    hold_writes(bench, False)
    await bench.drain()
    bench.report()


@cocotb.test()
async def two_reads_wait_for_victim(dut):
    bench = MemoryBench(dut)
    sets = bench.slc.sets
    await bench.start()

    # Two reads of a held victim
    line, way = 12 + sets * 700, 1
    bench.slc_access(SlcRequest(SLC_WRITE, line, way, data=bench.rng.getrandbits(512),
                                strb=FULL_STRB))
    hold_writes(bench, True)
    for index in range(bench.write_depth):
        tracker_write(bench, 0x6000 + index)
    await bench.until(lambda: not bench.wr_queue and bench.wr_item is None, 100)
    held = bench.slc_access(SlcRequest(SLC_READ_TO_VICTIM, line, way, entry=4))
    await bench.until(lambda: held.accepted is not None, 50)
    first = read(bench, 5, line, at=bench.cycle + 2)
    second = read(bench, 6, line, at=bench.cycle + 4)
    await bench.cycles(30)
    hold_writes(bench, False)
    for request in (first, second):
        record = await done(bench, request, f"read entry {request.entry} of the victim line")
        dut._log.info(f"read entry {record.entry}: from_queue {record.from_queue[0]}, "
                      f"answered {record.done - record.cycle} cycles after acceptance")
    await bench.drain()
    bench.report()


@cocotb.test()
async def reads_wait_for_two_victims(dut):
    bench = MemoryBench(dut)
    sets = bench.slc.sets
    await bench.start()

    # Held victims of two lines
    rows = [(14 + sets * 800, 2), (15 + sets * 800, 3)]
    for line, way in rows:
        bench.slc_access(SlcRequest(SLC_WRITE, line, way, data=bench.rng.getrandbits(512),
                                    strb=FULL_STRB))
    hold_writes(bench, True)
    for index in range(bench.write_depth):
        tracker_write(bench, 0x7000 + index)
    await bench.until(lambda: not bench.wr_queue and bench.wr_item is None, 100)
    for number, (line, way) in enumerate(rows):
        bench.slc_access(SlcRequest(SLC_READ_TO_VICTIM, line, way, entry=number))
    await bench.until(lambda: not bench.slc_queue and bench.slc_item is None, 50)
    requests = [read(bench, 8 + number, line, at=bench.cycle + 2 + number)
                for number, (line, _) in enumerate(rows)]
    await bench.cycles(30)
    hold_writes(bench, False)
    for request in requests:
        record = await done(bench, request, f"read entry {request.entry} of a victim line")
        dut._log.info(f"read entry {record.entry}: from_queue {record.from_queue[0]}, "
                      f"answered {record.done - record.cycle} cycles after acceptance")
    await bench.drain()
    bench.report()


@cocotb.test()
async def reads_wait_for_full_victim_buffer(dut):
    bench = MemoryBench(dut)
    sets = bench.slc.sets
    await bench.start()

    # A read on every held victim
    rows = [(16 + number + sets * 900, number) for number in range(bench.victim_depth)]
    for line, way in rows:
        bench.slc_access(SlcRequest(SLC_WRITE, line, way, data=bench.rng.getrandbits(512),
                                    strb=FULL_STRB))
    hold_writes(bench, True)
    for index in range(bench.write_depth):
        tracker_write(bench, 0x8000 + index)
    await bench.until(lambda: not bench.wr_queue and bench.wr_item is None, 100)
    for number, (line, way) in enumerate(rows):
        bench.slc_access(SlcRequest(SLC_READ_TO_VICTIM, line, way, entry=number))
    await bench.until(lambda: not bench.slc_queue and bench.slc_item is None, 50)
    requests = [read(bench, 8 + number, line, at=bench.cycle + 2 + number)
                for number, (line, _) in enumerate(rows)]
    await bench.cycles(30)
    hold_writes(bench, False)
    for request in requests:
        record = await done(bench, request, f"read entry {request.entry} of a victim line")
        dut._log.info(f"read entry {record.entry}: from_queue {record.from_queue[0]}, "
                      f"answered {record.done - record.cycle} cycles after acceptance")
    await bench.drain()
    bench.report()



@cocotb.test()
async def read_waits_for_two_victims_of_one_line(dut):
    bench = MemoryBench(dut)
    sets = bench.slc.sets
    config = bench.dram.config
    await bench.start()

    # Queue full and waiting for B, then the line leaves two ways in turn
    line = 22 + sets * 1100
    config.b_valid = 0.0
    for index in range(bench.write_depth):
        tracker_write(bench, 0xB000 + index)
    await bench.until(lambda: not bench.wr_queue and bench.wr_item is None, 100)
    for way in (1, 0):
        bench.slc_access(SlcRequest(SLC_WRITE, line, way, data=bench.rng.getrandbits(512),
                                    strb=FULL_STRB))
    for way in (1, 0):
        bench.slc_access(SlcRequest(SLC_READ_TO_VICTIM, line, way, entry=way))
    await bench.until(lambda: not bench.slc_queue and bench.slc_item is None, 50)
    request = read(bench, 7, line, at=bench.cycle + 1)
    await bench.cycles(40)
    config.b_valid = 1.0
    await done(bench, request, "read of the twice evicted line")
    await bench.drain()
    bench.report()
