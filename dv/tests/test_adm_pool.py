"""Time-critical pieces and REGION_BUSY on the pool build."""

import cocotb
from cocotb.triggers import RisingEdge

from lib.pool_env import NUM_PORTS, PORT_HOSTS, PoolEnv, expect_equal
from lib.registers import REGION, REGION_STRIDE, RegionSetting
from model.encodings import LINE_BYTES, AxiResp, address_of, initial_line, line_of
from test_adm_entries import REGION_BUSY, ReadLog
from test_adm_io import READS, check_pieces, concurrent_reads

POOL_ENTRIES = tuple(range(9, 16))
TC_BASE = 0x0010_0000
TC_LIMIT = 0x001F_FFFF
BE_BASE = 0x0020_0000
BE_LIMIT = 0x002F_FFFF
BUSY_POLL_LIMIT = 400


def regions():
    return [
        RegionSetting(0, TC_BASE, TC_LIMIT, PORT_HOSTS, shareable=False, time_critical=True),
        RegionSetting(1, BE_BASE, BE_LIMIT, PORT_HOSTS, shareable=False, time_critical=False),
    ]


@cocotb.test()
async def test_adm_pool_entries(dut):
    env = PoolEnv(dut, seed=441, watchdog=60_000, slc_kib=32)
    await env.init(regions())
    env.dram.slowest = True
    log = ReadLog(env)
    tc_next, be_next = line_of(TC_BASE), line_of(BE_BASE)

    for port in range(NUM_PORTS):
        master = env.ports[port]

        async def read(address, ident):
            return await master.read_burst(address, LINE_BYTES, ident=ident)

        # A port keeps only a few reads in its line buffers, so four reads
        # are what is sure to be admitted side by side
        lines = [be_next + index for index in range(4)]
        be_next += len(lines)
        await concurrent_reads(read, lines)
        expect_equal(env, f"{master.name} entries of {len(lines)} best-effort reads",
                     [log.first(env, line)[1] for line in lines], [port, *POOL_ENTRIES[:3]])

        lines = [tc_next + index for index in range(READS)]
        tc_next += READS
        await concurrent_reads(read, lines)
        order = sorted(lines, key=lambda line: log.first(env, line)[0])
        check_pieces(env, log, master.name, port, POOL_ENTRIES, [(line, True) for line in order])

        lines = []
        for index in range(READS // 2):
            lines += [(tc_next + index, True), (be_next + index, False)]
        tc_next += READS // 2
        be_next += READS // 2
        await concurrent_reads(read, [line for line, _ in lines])
        order = sorted(lines, key=lambda item: log.first(env, item[0])[0])
        if not check_pieces(env, log, master.name, port, POOL_ENTRIES, order):
            env.fail(f"{master.name}: no best-effort piece used the pool beside the time-critical ones")

    await env.quiesce()


@cocotb.test()
async def test_adm_pool_region_busy(dut):
    """Region 1 goes from best-effort to time-critical with reads live on
    every port. REGION_BUSY must hold its bit until the last DRAM data of
    those reads is in."""
    env = PoolEnv(dut, seed=442, watchdog=60_000, slc_kib=32)
    await env.init(regions())
    env.dram.slowest = True
    log = ReadLog(env)
    lines = [line_of(BE_BASE) + 0x100 * port + index for port in range(NUM_PORTS) for index in range(4)]

    async def read(port, line, ident, check=True):
        return await env.ports[port].read_burst(address_of(line), LINE_BYTES, ident=ident, check=check)

    tasks = [cocotb.start_soon(read(index // 4, line, index % 4, check=False)) for index, line in enumerate(lines)]
    await env.wait_until(lambda: len(log.reads) >= NUM_PORTS, 2000, "DRAM reads of the region")

    # Step 1, then poll
    control = REGION + REGION_STRIDE * 1
    await env.regs.write(control, 0)
    env.model.regions[1].enable = False
    polls = 0
    seen_busy = False
    while True:
        begin = env.cycle
        value = (await env.regs.read(REGION_BUSY) >> 1) & 1
        polls += 1
        live = [line for line in log.reads if log.first(env, line)[0] < begin and line not in log.done]
        if value:
            seen_busy = True
        elif live:
            env.fail(f"REGION_BUSY bit 1 read 0 in cycle {begin} with the DRAM read of {live[0]:#x} open")
        else:
            break
        if polls > BUSY_POLL_LIMIT:
            env.fail("REGION_BUSY bit 1 never cleared")
        await RisingEdge(env.clock)
    if not seen_busy:
        env.fail("REGION_BUSY bit 1 never read 1 while its reads were live")

    # Pieces admitted before the disable read DRAM and return their data,
    # the ones that waited get DECERR
    results = [await task for task in tasks]
    for line, result in zip(lines, results):
        if result.resp == AxiResp.OKAY and line in log.reads:
            expect_equal(env, f"data of {line:#x}", result.data, initial_line(line))
        elif result.resp != AxiResp.DECERR or line in log.reads:
            env.fail(f"read of {line:#x} answered {result.resp} with{'' if line in log.reads else 'out'} a DRAM read")
    refused = sum(1 for result in results if result.resp == AxiResp.DECERR)
    env.log.info(f"{polls} REGION_BUSY reads, {refused} of {len(lines)} reads refused while the region was off")

    setting = RegionSetting(1, BE_BASE, BE_LIMIT, PORT_HOSTS, shareable=False, time_critical=True)
    await env.program([setting])
    fresh = [line + 8 for line in lines]
    tasks = [cocotb.start_soon(read(index // 4, line, index % 4)) for index, line in enumerate(fresh)]
    for task in tasks:
        await task
    for port in range(NUM_PORTS):
        pieces = sorted(fresh[4 * port:4 * port + 4], key=lambda line: log.first(env, line)[0])
        check_pieces(env, log, env.ports[port].name, port, POOL_ENTRIES, [(line, True) for line in pieces])
    await env.quiesce()
