"""REGION_BUSY for transactions answered with an error."""

import cocotb

from lib.admission import REGION_BUSY
from lib.latency import CLUSTER_ELIGIBLE, PIN_DELAY
from lib.registers import ALL_REQUESTERS, RegionSetting
from lib.steps import UNMAPPED_BASE, expect_equal, start
from model.encodings import LINE_BYTES, Err, Req, address_of, line_of
from test_counters_update import access, find_slot_clock
from test_latency_worst_case import at_cycle
from test_monitors import ApbAccesses

OPEN_BASE = 0x0010_0000
OPEN_LIMIT = 0x001F_FFFF
CLOSED_BASE = 0x0030_0000
CLOSED_LIMIT = 0x0030_FFFF
CLOSED_REGION = 3
# Cluster 0 and AXI port 0 only
CLOSED_HOSTS = 0x011
TRIALS = 8


def regions():
    return [
        RegionSetting(0, OPEN_BASE, OPEN_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True),
        RegionSetting(CLOSED_REGION, CLOSED_BASE, CLOSED_LIMIT, CLOSED_HOSTS, shareable=True, time_critical=True),
    ]


async def busy_reads(env, accesses, until):
    reads = []
    while not until():
        value, cycle = await access(env, accesses, env.regs.read(REGION_BUSY))
        reads.append((cycle, value))
    for _ in range(4):
        value, cycle = await access(env, accesses, env.regs.read(REGION_BUSY))
        reads.append((cycle, value))
    return reads


@cocotb.test()
async def test_adm_busy_errors(dut):
    """A cluster outside the host mask of region 3 is answered ErrNonData,
    and its transaction holds REGION_BUSY bit 3 from the cycle after its
    admission at least until it hands over its response. A request to no
    region sets no bit. Neither reads DRAM. On an idle home the admission
    is the first slot start at or after eligibility."""
    env = await start(dut, regions=regions(), seed=511, watchdog=40_000)
    env.track_model = False
    accesses = ApbAccesses(env)
    clock = await find_slot_clock(env, accesses)
    seen_set = 0
    for trial in range(TRIALS):
        cluster = 1 + trial % 3
        agent = env.clusters[cluster]
        decode = trial % 4 == 3
        line = line_of(UNMAPPED_BASE if decode else CLOSED_BASE) + trial
        await env.quiesce()
        await at_cycle(env, env.cycle + 10 + trial)
        txn = agent.request(Req.READ_SHARED, line)
        reads = await busy_reads(env, accesses, lambda: txn.finished.is_set())
        expect_equal(env, f"cluster {cluster} read of {address_of(line):#x}", txn.err,
                     Err.DECODE if decode else Err.NON_DATA)
        admitted = clock.next_start(txn.issue_cycle + CLUSTER_ELIGIBLE)
        handed = txn.end_cycle - PIN_DELAY
        for cycle, value in reads:
            if decode:
                if value:
                    env.fail(f"REGION_BUSY reads {value:#x} in cycle {cycle} for a request in no region")
                continue
            expected = admitted < cycle <= handed
            if cycle > admitted and not expected:
                continue
            if bool(value >> CLOSED_REGION & 1) != expected or value & ~(1 << CLOSED_REGION):
                env.fail(f"REGION_BUSY reads {value:#x} in cycle {cycle}, for an error transaction admitted in "
                         f"cycle {admitted} that handed over its response in cycle {handed}")
            seen_set += expected
        await env.cycles(8)
        expect_equal(env, "REGION_BUSY after the error transactions", await env.regs.read(REGION_BUSY), 0)
    if not seen_set:
        env.fail("no read fell inside an error transaction's life")
    lines = [line_of(UNMAPPED_BASE if trial % 4 == 3 else CLOSED_BASE) + trial for trial in range(TRIALS)]
    if any(env.dram.reads_by_line.get(line) for line in lines):
        env.fail("a transaction answered with an error read DRAM")
    accesses.running = False
    env.finish()


@cocotb.test()
async def test_adm_busy_axi_error(dut):
    """The same for a read piece of AXI port 2, outside the host mask."""
    env = await start(dut, regions=regions(), seed=512, watchdog=40_000)
    env.track_model = False
    accesses = ApbAccesses(env)
    done = []
    seen_set = 0
    for trial in range(TRIALS // 2):
        line = line_of(CLOSED_BASE) + 0x40 + trial
        await env.quiesce()
        done.clear()

        async def reader():
            result = await env.ports[2].master.read(address_of(line), LINE_BYTES, arid=trial)
            done.append(int(result.resp))

        task = cocotb.start_soon(reader())
        reads = await busy_reads(env, accesses, lambda: bool(done))
        await task
        expect_equal(env, "response of an AXI read outside the host mask", done[0], 2)
        bits = [value for _, value in reads if value]
        if any(value != 1 << CLOSED_REGION for value in bits):
            env.fail(f"REGION_BUSY reads {bits} for an AXI error piece in region {CLOSED_REGION}")
        seen_set += len(bits)
        await env.cycles(8)
        expect_equal(env, "REGION_BUSY after the AXI error piece", await env.regs.read(REGION_BUSY), 0)
    if not seen_set:
        env.fail("REGION_BUSY never showed an AXI piece answered with an error")
    accesses.running = False
    env.finish()
