"""Requests to no region, outside the host mask and with illegal opcodes, at every port kind."""

import cocotb

from lib.apb_access import ApbPins
from lib.axi_bursts import BurstPort
from lib.env import Env
from lib.maint import MAINT_CMD, MAINT_END_HI, MAINT_END_LO, MAINT_ERRORS, MAINT_ERROR_HI, MAINT_ERROR_LO, \
    MAINT_LINES, MAINT_OP, MAINT_START_HI, MAINT_START_LO, MAINT_STATUS
from lib.registers import IRQ_STATUS, RegionSetting
from lib.steps import cluster_step, expect_equal
from model.axi_burst import INCR, Burst
from model.encodings import AxiResp, Err, Req, State, address_of, line_of, tagged_line

OPEN_BASE = 0x0010_0000
OPEN_LIMIT = 0x0010_FFFF
# Cluster 1, AXI port 3 (requester 7) and no maintenance engine
CLOSED_BASE = 0x0020_0000
CLOSED_LIMIT = 0x0020_0FFF
CLOSED_HOSTS = 0x082
DISABLED_BASE = 0x0030_0000
DISABLED_LIMIT = 0x0030_0FFF
NOWHERE_BASE = 0x0090_0000

# Requests a cluster may send from I
FROM_INVALID = (Req.READ_SHARED, Req.READ_UNIQUE, Req.MAKE_UNIQUE, Req.CLEAN_SHARED, Req.CLEAN_INVALID,
                Req.MAKE_INVALID, Req.CLEAN_OUTER, Req.CLEAN_PHYSICAL, Req.EVICT)
ILLEGAL_OPCODES = (12, 13, 14, 15)

STATUS_DONE = 1 << 1
STATUS_ERROR = 1 << 4
IRQ_MAINT = (1 << 5) | (1 << 6)


def regions():
    return [
        RegionSetting(0, OPEN_BASE, OPEN_LIMIT),
        RegionSetting(1, CLOSED_BASE, CLOSED_LIMIT, CLOSED_HOSTS),
        RegionSetting(2, DISABLED_BASE, DISABLED_LIMIT),
        # Region 3 sits right above region 1, so a command can walk from one into the other
        RegionSetting(3, CLOSED_LIMIT + 1, CLOSED_LIMIT + 0x1000),
    ]


def dram_touched(env, lines, before_reads):
    return [line for line in lines
            if env.dram.reads_by_line.get(line, 0) != before_reads.get(line, 0) or line in env.dram.writes_by_line]


async def illegal_request(env, cluster, opcode, line):
    """An Evict on the wires with its opcode replaced, so the agent still
    takes the one dataless response that the home owes it."""
    agent = env.clusters[cluster]
    original = agent.pins.write

    def write(name, value):
        original(name, opcode if name == "req_opcode" and value == int(Req.EVICT) else value)

    agent.pins.write = write
    env.track_model = False
    try:
        txn = await agent.run_request(Req.EVICT, line)
    finally:
        agent.pins.write = original
        env.track_model = True
    return txn


@cocotb.test()
async def test_err_regions(dut):
    env = Env(dut, seed=931, watchdog=80_000)
    await env.init(regions())
    regs = env.regs
    nowhere = line_of(NOWHERE_BASE)
    closed = line_of(CLOSED_BASE)
    quiet_lines = [nowhere + index for index in range(64)] + [closed + index for index in range(32, 64)]
    reads_before = dict(env.dram.reads_by_line)

    # Cluster requests: ErrDecode in no region, ErrNonData outside the host mask
    count = 0
    for cluster in range(4):
        for index, opcode in enumerate(FROM_INVALID):
            line = nowhere + (cluster * len(FROM_INVALID) + index) % 64
            txn, _ = await cluster_step(env, cluster, opcode, line)
            expect_equal(env, f"cluster {cluster} {opcode.name} in no region",
                         (txn.err, txn.state, txn.with_data), (Err.DECODE, State.I, False))
            count += 1
            if cluster == 1:
                continue
            line = closed + 32 + (cluster * len(FROM_INVALID) + index) % 32
            txn, _ = await cluster_step(env, cluster, opcode, line)
            expect_equal(env, f"cluster {cluster} {opcode.name} outside the host mask",
                         (txn.err, txn.state, txn.with_data), (Err.NON_DATA, State.I, False))
            count += 1
    env.log.info(f"{count} refused cluster requests answered with the right error")

    # Illegal opcodes in a region open to everyone: ErrNonData and no snoop
    open_line = line_of(OPEN_BASE) + 5
    await cluster_step(env, 2, Req.READ_UNIQUE, open_line, store=tagged_line(2, 1, open_line))
    for cluster in (0, 1, 3):
        for opcode in ILLEGAL_OPCODES:
            start = env.cycle
            txn = await illegal_request(env, cluster, opcode, open_line)
            expect_equal(env, f"cluster {cluster} opcode {opcode}", (txn.err, txn.state, txn.with_data),
                         (Err.NON_DATA, State.I, False))
            if env.snoops_between(start, env.cycle, open_line):
                env.fail(f"illegal opcode {opcode} of cluster {cluster} snooped the holder")
    expect_equal(env, "holder after illegal requests", env.clusters[2].state(open_line), State.UD)

    # A dirty line whose region is disabled: its write-back is refused and writes nothing
    disabled = line_of(DISABLED_BASE)
    await cluster_step(env, 0, Req.READ_UNIQUE, disabled, store=tagged_line(0, 1, disabled))
    await cluster_step(env, 3, Req.READ_UNIQUE, disabled + 1, store=tagged_line(3, 1, disabled + 1))
    await regs.disable_region(2)
    env.unchecked.update({disabled, disabled + 1})
    for cluster, line, opcode in ((0, disabled, Req.WRITE_BACK_FULL), (3, disabled + 1, Req.WRITE_CLEAN_FULL)):
        txn = await env.clusters[cluster].run_request(opcode, line)
        expect_equal(env, f"{opcode.name} of a disabled region", (txn.err, txn.state), (Err.DECODE, State.I))
        env.model.cluster_request(cluster, opcode, line)
        if line in env.dram.writes_by_line:
            env.fail(f"refused {opcode.name} of {line:#x} reached DRAM")

    # AXI: DECERR and SLVERR on every beat with zero data, one B per burst
    drivers = [BurstPort(env, port) for port in env.ports]
    for port in range(4):
        requester_in_mask = (CLOSED_HOSTS >> (4 + port)) & 1
        for base, expected in ((NOWHERE_BASE + 0x800, AxiResp.DECERR),
                               (CLOSED_BASE + 0x800, AxiResp.OKAY if requester_in_mask else AxiResp.SLVERR)):
            if expected == AxiResp.OKAY:
                continue
            address = base + 0x100 * port
            burst = Burst(address, 8, 4, INCR)
            record = await drivers[port].read(burst, ident=port)
            expect_equal(env, f"port {port} read at {address:#x} responses", record.responses,
                         [int(expected)] * 8)
            if any(any(data) for data, _ in record.beats):
                env.fail(f"port {port} error read at {address:#x} carried data")
            beats = [(bytes([port + 1] * 16), 0xFFFF) for _ in range(8)]
            record = await drivers[port].write(burst, beats, ident=port)
            expect_equal(env, f"port {port} write at {address:#x} B", record.bresp, int(expected))
    touched = dram_touched(env, quiet_lines, reads_before)
    if touched:
        env.fail(f"refused requests reached DRAM for lines {[hex(line) for line in touched]}")

    # Maintenance: a clean over lines in region 1 (engine excluded), region 3
    # and no region. Causes are 2 and 3, the first failure is logged.
    apb = ApbPins(env, env.seed)
    start_line = closed + 62
    end_line = start_line + 4
    await apb.write(MAINT_OP, 0)
    await apb.write(MAINT_START_LO, address_of(start_line) & 0xFFFF_FFFF)
    await apb.write(MAINT_START_HI, address_of(start_line) >> 32)
    await apb.write(MAINT_END_LO, address_of(end_line) & 0xFFFF_FFFF)
    await apb.write(MAINT_END_HI, address_of(end_line) >> 32)
    await apb.write(IRQ_STATUS, 0x7F)
    await apb.write(MAINT_CMD, 1)
    for _ in range(4000):
        status = (await apb.read(MAINT_STATUS)).data
        if status & STATUS_DONE:
            break
    else:
        env.fail("maintenance command over refused lines never ended")
    expect_equal(env, "MAINT_STATUS", status, STATUS_DONE | STATUS_ERROR)
    expect_equal(env, "MAINT_LINES", (await apb.read(MAINT_LINES)).data, 5)
    expect_equal(env, "MAINT_ERRORS", (await apb.read(MAINT_ERRORS)).data, 2)
    expect_equal(env, "MAINT_ERROR_LO", (await apb.read(MAINT_ERROR_LO)).data,
                 (address_of(start_line) & 0xFFFF_FFC0) | int(Err.NON_DATA))
    expect_equal(env, "MAINT_ERROR_HI", (await apb.read(MAINT_ERROR_HI)).data, address_of(start_line) >> 32)
    expect_equal(env, "IRQ_STATUS after the command", (await apb.read(IRQ_STATUS)).data & IRQ_MAINT, IRQ_MAINT)

    # A command over lines in no region fails with cause 3
    far = nowhere + 60
    await apb.write(MAINT_START_LO, address_of(far) & 0xFFFF_FFFF)
    await apb.write(MAINT_START_HI, address_of(far) >> 32)
    await apb.write(MAINT_END_LO, address_of(far + 3) & 0xFFFF_FFFF)
    await apb.write(MAINT_END_HI, address_of(far + 3) >> 32)
    await apb.write(MAINT_OP, 2)
    await apb.write(MAINT_CMD, 1)
    for _ in range(4000):
        status = (await apb.read(MAINT_STATUS)).data
        if status & STATUS_DONE:
            break
    else:
        env.fail("maintenance command over lines in no region never ended")
    expect_equal(env, "MAINT_ERRORS in no region", (await apb.read(MAINT_ERRORS)).data, 4)
    expect_equal(env, "MAINT_ERROR_LO in no region", (await apb.read(MAINT_ERROR_LO)).data,
                 (address_of(far) & 0xFFFF_FFC0) | int(Err.DECODE))
    touched = dram_touched(env, [far + index for index in range(4)], reads_before)
    if touched:
        env.fail(f"maintenance in no region reached DRAM for {[hex(line) for line in touched]}")
    env.finish()
