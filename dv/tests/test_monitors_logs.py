"""Snoop timeout, CompAck timeout and DRAM error logs."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.registers import (
    ALL_REQUESTERS, COMPACK_LOG, DRAM_READ_LOG, DRAM_WRITE_LOG, IRQ_COMPACK_TIMEOUT, IRQ_DRAM_READ_ERROR,
    IRQ_DRAM_WRITE_ERROR, IRQ_SNOOP_TIMEOUT, IRQ_STATUS, LOG_LINE_HI, LOG_LINE_LO, LOG_OVERFLOW, LOG_VALID,
    SNOOP_LOG, RegionSetting,
)
from lib.setstress import FILTER_SETS
from lib.steps import expect_equal, final_image, shared_line, standard_regions, start
from model.encodings import LINE_BYTES, AxiResp, Err, Req, State, address_of, line_of, tagged_line

LATE = 40
CLEARS = 200
SLVERR = int(AxiResp.SLVERR)
NO_FILL_BASE = 0x0060_0000
NO_FILL_LIMIT = 0x0060_FFFF
LOGS = {"SNOOP_LOG": SNOOP_LOG, "COMPACK_LOG": COMPACK_LOG, "DRAM_READ_LOG": DRAM_READ_LOG,
        "DRAM_WRITE_LOG": DRAM_WRITE_LOG}


def regions():
    """Writes to the no-fill region go straight to DRAM."""
    return standard_regions() + [RegionSetting(5, NO_FILL_BASE, NO_FILL_LIMIT, ALL_REQUESTERS, shareable=False,
                                               time_critical=True, way_mask=0)]


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


async def expect_log(env, name, fields, line, overflow):
    """fields are (low bit, width, value) of the log's first register."""
    first, logged = await env.regs.read_log(LOGS[name])
    expect_equal(env, f"{name} valid and overflow", first & (LOG_VALID | LOG_OVERFLOW),
                 LOG_VALID | (LOG_OVERFLOW if overflow else 0))
    for low, width, value in fields:
        expect_equal(env, f"{name}[{low + width - 1}:{low}]", field(first, low, width), value)
    expect_equal(env, f"{name} line", logged, line)


async def clear_log(env, name, line):
    """Clearing drops valid and overflow and keeps the line."""
    await env.regs.write(LOGS[name], LOG_VALID)
    first, logged = await env.regs.read_log(LOGS[name])
    expect_equal(env, f"{name} after clearing", first & (LOG_VALID | LOG_OVERFLOW), 0)
    expect_equal(env, f"{name} line after clearing", logged, line)


async def late_snoop(env, owner, reader, line, back_invalidation=False):
    """owner holds line dirty and answers the reader's snoop late. Returns
    the snoop identifier seen at the pins."""
    agent = env.clusters[owner]
    await agent.read_unique(line, store=tagged_line(0x60 + owner, 1, line))
    late = []

    def hook(agent, snoop):
        if snoop.line != line or late:
            return None
        late.append(snoop)
        return SnoopPlan(delay=LATE, late=True)

    agent.snoop_hooks = [hook]
    txn = await env.clusters[reader].run_request(Req.READ_SHARED, line)
    expect_equal(env, "reader of a late owner", txn.err, Err.NON_DATA)
    await env.wait_until(lambda: late and late[0].response_cycle is not None, 200, "late snoop answer")
    agent.snoop_hooks = []
    await env.cycles(20)
    return late[0].snoop_id


async def late_compack(env, cluster, line):
    agent = env.clusters[cluster]
    agent.compack_hook = lambda agent, txn: LATE if txn.line == line else None
    txn = await agent.run_request(Req.READ_SHARED, line)
    agent.compack_hook = None
    await env.cycles(20)
    return txn.txn_id


async def errors_while_clearing(env):
    """AXI reads keep failing in DRAM while software keeps clearing the read
    log, so events meet clearing writes. Whatever the log holds is one of
    those reads."""
    regs = env.regs
    lines = [line_of(NO_FILL_BASE) + 16 + index for index in range(16)]
    env.dram.read_errors |= set(lines)
    running = [True]

    async def reader(port, index):
        while running[0]:
            line = lines[(4 * index + port) % len(lines)]
            result = await env.ports[port].read(address_of(line), LINE_BYTES, snoop=False, check=False)
            expect_equal(env, "read of a failing DRAM line", int(result.resp), SLVERR)

    tasks = [cocotb.start_soon(reader(port, index)) for port in range(4) for index in range(4)]
    logged = 0
    for _ in range(CLEARS):
        await regs.write(DRAM_READ_LOG, LOG_VALID)
        first, line = await regs.read_log(DRAM_READ_LOG)
        if first & LOG_VALID:
            logged += 1
            if line not in lines or field(first, 4, 2) != SLVERR:
                env.fail(f"DRAM_READ_LOG holds {first:#x} for line {line:#x}, not one of the failing reads")
    running[0] = False
    for task in tasks:
        await task
    env.dram.read_errors.clear()
    env.log.info(f"{CLEARS} clearing writes of DRAM_READ_LOG, {logged} reads found an event logged")
    if not logged:
        env.fail("no DRAM read error was logged while the log was being cleared")
    await regs.write(DRAM_READ_LOG, LOG_VALID)


@cocotb.test()
async def test_monitors_logs(dut):
    env = await start(dut, regions=regions(), seed=62, watchdog=60_000)
    env.track_model = False
    regs = env.regs
    for name, base in LOGS.items():
        for offset in (0, LOG_LINE_LO, LOG_LINE_HI):
            expect_equal(env, f"{name} + {offset:#x} after reset", await regs.read(base + offset), 0)
    for address in (0xA0C, 0xA1C, 0xA2C, 0xA3C, 0xA40, 0xAFC):
        await regs.read(address, error=True)

    # Snoop timeouts: the first is kept, the second sets overflow
    first_line, second_line = shared_line(1500), shared_line(1501)
    env.watch_lines([first_line, second_line])
    ident = await late_snoop(env, 1, 0, first_line)
    await expect_log(env, "SNOOP_LOG", [(4, 4, 1 << 1), (8, 5, ident)], first_line, overflow=False)
    await late_snoop(env, 2, 3, second_line)
    await expect_log(env, "SNOOP_LOG", [(4, 4, 1 << 1), (8, 5, ident)], first_line, overflow=True)
    expect_equal(env, "IRQ_STATUS[0]", await regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT, IRQ_SNOOP_TIMEOUT)
    await clear_log(env, "SNOOP_LOG", first_line)

    # A back-invalidation that times out is logged with identifier bit 0 set
    lines = [shared_line(1600 + FILTER_SETS * index) for index in range(9)]
    for index, line in enumerate(lines[:8]):
        await env.clusters[index % 4].read_shared(line)
    late = []

    def hook(agent, snoop):
        if snoop.snoop_id & 1 and not late:
            late.append(snoop)
            return SnoopPlan(delay=LATE, late=True)
        return None

    for agent in env.clusters:
        agent.snoop_hooks = [hook]
    await env.clusters[0].read_shared(lines[8])
    await env.wait_until(lambda: late and late[0].response_cycle is not None, 200, "late back-invalidation answer")
    for agent in env.clusters:
        agent.snoop_hooks = []
    await env.cycles(20)
    victim = late[0].line
    owner = [agent.index for agent in env.clusters if any(snoop is late[0] for snoop in agent.snoop_log)][0]
    await expect_log(env, "SNOOP_LOG", [(4, 4, 1 << owner), (8, 5, late[0].snoop_id)], victim, overflow=False)
    if not field(await regs.read(SNOOP_LOG), 8, 1):
        env.fail("a back-invalidation timeout is logged without identifier bit 0")
    await clear_log(env, "SNOOP_LOG", victim)

    # CompAck timeouts
    first_line, second_line = shared_line(1700), shared_line(1701)
    tag = await late_compack(env, 2, first_line)
    await expect_log(env, "COMPACK_LOG", [(4, 4, 2), (8, 6, tag)], first_line, overflow=False)
    await late_compack(env, 3, second_line)
    await expect_log(env, "COMPACK_LOG", [(4, 4, 2), (8, 6, tag)], first_line, overflow=True)
    expect_equal(env, "IRQ_STATUS[1]", await regs.read(IRQ_STATUS) & IRQ_COMPACK_TIMEOUT, IRQ_COMPACK_TIMEOUT)
    await clear_log(env, "COMPACK_LOG", first_line)

    # DRAM read errors
    first_line, second_line = shared_line(1800), shared_line(1801)
    env.dram.read_errors |= {first_line, second_line}
    for cluster, line in ((3, first_line), (0, second_line)):
        txn = await env.clusters[cluster].run_request(Req.READ_SHARED, line)
        expect_equal(env, "read with a DRAM error", txn.err, Err.DATA)
        await expect_log(env, "DRAM_READ_LOG", [(4, 2, SLVERR)], first_line, overflow=line == second_line)
    env.dram.read_errors.clear()
    expect_equal(env, "IRQ_STATUS[3]", await regs.read(IRQ_STATUS) & IRQ_DRAM_READ_ERROR, IRQ_DRAM_READ_ERROR)
    await clear_log(env, "DRAM_READ_LOG", first_line)

    # DRAM write errors, from AXI writes that do not allocate in the SLC
    first_line, second_line = line_of(NO_FILL_BASE), line_of(NO_FILL_BASE) + 1
    env.dram.write_errors |= {first_line, second_line}
    for line in (first_line, second_line):
        env.unchecked.add(line)
        writes = env.dram.writes_by_line.get(line, 0)
        result = await env.ports[0].write(address_of(line), tagged_line(0x70, 1, line), snoop=False, check=False)
        expect_equal(env, "AXI write answered from the write queue", int(result.resp), 0)
        await env.wait_until(lambda: env.dram.writes_by_line.get(line, 0) > writes, 200, "DRAM write")
        await env.cycles(60)
        await expect_log(env, "DRAM_WRITE_LOG", [(4, 2, SLVERR)], first_line, overflow=line == second_line)
    env.dram.write_errors.clear()
    expect_equal(env, "IRQ_STATUS[2]", await regs.read(IRQ_STATUS) & IRQ_DRAM_WRITE_ERROR, IRQ_DRAM_WRITE_ERROR)
    await clear_log(env, "DRAM_WRITE_LOG", first_line)

    await errors_while_clearing(env)

    await regs.write(IRQ_STATUS, 0xFF)
    expect_equal(env, "IRQ_STATUS cleared", await regs.read(IRQ_STATUS), 0)
    for agent in env.clusters:
        for line in list(agent.cache.lines):
            if agent.state(line) in (State.UC, State.SC, State.UCE) and not agent.line_busy(line):
                agent.silent_evict(line)
    await final_image(env, sample=64, rng=env.rng)
