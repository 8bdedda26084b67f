"""Time-critical AXI pieces stay in their port's own entry on the hn build."""

import cocotb

from lib.registers import ALL_REQUESTERS, RegionSetting
from lib.steps import expect_equal, final_image, start
from model.encodings import FIRST_IO_REQUESTER, LINE_BYTES, NUM_IO_PORTS, address_of, line_of
from test_adm_entries import POOL_ENTRIES, ReadLog, admission_regions

IO_TC_BASE = 0x0080_0000
IO_TC_LIMIT = 0x008F_FFFF
IO_BE_BASE = 0x00A0_0000
IO_BE_LIMIT = 0x00AF_FFFF
READS = 8


def io_regions():
    return admission_regions() + [
        RegionSetting(3, IO_TC_BASE, IO_TC_LIMIT, ALL_REQUESTERS, shareable=False, time_critical=True),
        RegionSetting(4, IO_BE_BASE, IO_BE_LIMIT, ALL_REQUESTERS, shareable=False, time_critical=False),
    ]


async def concurrent_reads(read, lines):
    """One single-line burst per line, each on its own ID, all in flight together."""
    tasks = [cocotb.start_soon(read(address_of(line), ident)) for ident, line in enumerate(lines)]
    return [await task for task in tasks]


def check_pieces(env, log, port_name, own, pool, pieces):
    """pieces is a list of (line, time critical) in AR order. Time-critical
    pieces run in the port's own entry, one after another: each one's AR
    comes after the DRAM data of the one before. Best-effort pieces take the
    own entry or the pool. Returns the number of best-effort pieces seen in
    the pool."""
    in_pool = 0
    previous = None
    for line, time_critical in pieces:
        arvalid, entry = log.first(env, line)
        if time_critical:
            if entry != own:
                env.fail(f"{port_name} time-critical piece of {line:#x} in entry {entry}, not {own}")
            if previous is not None and arvalid <= log.done[previous][0]:
                env.fail(f"{port_name} time-critical piece of {line:#x} went to DRAM in cycle {arvalid}, before "
                         f"the piece of {previous:#x} had its data in cycle {log.done[previous][0]}")
            previous = line
        elif entry in pool:
            in_pool += 1
        elif entry != own:
            env.fail(f"{port_name} best-effort piece of {line:#x} in entry {entry}")
    return in_pool


@cocotb.test()
async def test_adm_io_entries(dut):
    env = await start(dut, regions=io_regions(), seed=431, watchdog=40_000)
    env.dram.slowest = True
    log = ReadLog(env)
    tc_next, be_next = line_of(IO_TC_BASE), line_of(IO_BE_BASE)

    for port in range(NUM_IO_PORTS):
        own = 8 + port
        master = env.ports[port]
        requester = FIRST_IO_REQUESTER + port

        async def read(address, ident):
            result = await master.read(address, LINE_BYTES, snoop=False, arid=ident)
            expect_equal(env, f"requester {requester} read at {address:#x}", int(result.resp), 0)
            return result

        # Best-effort fills the own entry, then the pool in order
        lines = [be_next + index for index in range(4)]
        be_next += 4
        await concurrent_reads(read, lines)
        expect_equal(env, f"{master.name} entries of four best-effort reads",
                     [log.first(env, line)[1] for line in lines], [own, *POOL_ENTRIES])

        # Time-critical reads share the own entry
        lines = [tc_next + index for index in range(READS)]
        tc_next += READS
        await concurrent_reads(read, lines)
        order = sorted(lines, key=lambda line: log.first(env, line)[0])
        check_pieces(env, log, master.name, own, POOL_ENTRIES, [(line, True) for line in order])

        # Interleaved classes: best-effort goes around the time-critical piece
        lines = []
        for index in range(READS // 2):
            lines += [(tc_next + index, True), (be_next + index, False)]
        tc_next += READS // 2
        be_next += READS // 2
        await concurrent_reads(read, [line for line, _ in lines])
        order = sorted(lines, key=lambda item: log.first(env, item[0])[0])
        if not check_pieces(env, log, master.name, own, POOL_ENTRIES, order):
            env.fail(f"{master.name}: no best-effort piece used the pool beside the time-critical ones")

    await final_image(env)
