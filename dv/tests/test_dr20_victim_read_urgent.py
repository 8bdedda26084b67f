"""Review finding DR-20: a time-critical read of a line that a best-effort fill evicts."""

import random

import cocotb

from lib.bounds import line_bound, reset_table
from lib.chain_cases import at_cycle, expect_no_timeouts
from lib.registers import ALL_REQUESTERS, LOCKED_WAYS, MAX_LATENCY, RegionSetting
from lib.steps import NONSHARED_BASE, NONSHARED_LIMIT, SHARED_BASE, SHARED_LIMIT, expect_equal, final_image, \
    shared_line, start
from model.encodings import LINE_BYTES, Req, State, address_of, line_of, tagged_line

SLC_SETS = 256
LOCKED = 0xFE
READER, WRITER = 0, 1
BUSY_CLUSTERS = (2, 3)
BUSY_PORTS = (1, 2, 3)
FILL_PORT = 0
OFFSETS = range(-4, 24)
FIRST_SET = 64


def regions():
    """Time-critical lines fill way 0 only, and best-effort fills may use
    way 0 only, because the other ways are locked. So a best-effort fill of
    a set always evicts the time-critical line there."""
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True,
                      way_mask=0x01),
        RegionSetting(4, NONSHARED_BASE, NONSHARED_LIMIT, ALL_REQUESTERS, shareable=False, time_critical=False),
    ]


def best_effort_line(set_index, round_index):
    return line_of(NONSHARED_BASE) + set_index + SLC_SETS * (1 + round_index % 3)


@cocotb.test()
async def test_dr20_victim_read_urgent(dut):
    """L is dirty in the SLC only. AXI port 0's best-effort read of another
    line of L's set evicts it, and cluster 0's ReadShared of L is sent at
    offsets around that read, while clusters 2 and 3 and AXI ports 1 to 3
    read lines that hit the SLC, so the victim read meets time-critical and
    older best-effort SLC accesses. Cluster 0 must get L's dirty value
    within its bound."""
    env = await start(dut, regions=regions(), seed=220, watchdog=120_000)
    env.track_model = False
    await env.regs.write(LOCKED_WAYS, LOCKED)
    env.model.locked_ways = LOCKED
    table = reset_table()
    bound = line_bound(READER, regions()[0], table, regions(), write_data=False)
    clusters, ports = env.clusters, env.ports

    # Lines that hit the SLC, in sets of their own
    hits = {cluster: [shared_line(32 + cluster * 4 + index) for index in range(4)] for cluster in BUSY_CLUSTERS}
    io_hits = {port: [line_of(NONSHARED_BASE) + 8 * port + index for index in range(4)] for port in BUSY_PORTS}
    for cluster, lines in hits.items():
        for line in lines:
            await clusters[cluster].read_shared(line)
            clusters[cluster].silent_evict(line)
    for port, lines in io_hits.items():
        for line in lines:
            await ports[port].read(address_of(line), LINE_BYTES, snoop=False)

    evicted_first = 0
    from_victim = 0
    worst = 0
    await env.regs.write(MAX_LATENCY, 0)
    for number, offset in enumerate(OFFSETS):
        set_index = FIRST_SET + number
        line = shared_line(set_index)
        env.watch_lines([line])
        value = tagged_line(0x20, number, line)

        # L dirty in the SLC only
        await clusters[WRITER].read_unique(line, store=value)
        await clusters[WRITER].write_back(line)
        await env.quiesce()
        writes_before = env.dram.writes_by_line.get(line, 0)
        reads_before = env.dram.reads_by_line.get(line, 0)

        # Older best-effort hits, time-critical hits, the fill and the read
        begin = env.cycle + 6
        await at_cycle(env, begin - 4)
        busy = [cocotb.start_soon(ports[port].read(address_of(io_hits[port][number % 4]), LINE_BYTES, snoop=False))
                for port in BUSY_PORTS]
        fill = cocotb.start_soon(ports[FILL_PORT].read(address_of(best_effort_line(set_index, number)), LINE_BYTES,
                                                       snoop=False))
        requests = {}
        for when, cluster, target in sorted([(begin + offset, READER, line)] +
                                            [(begin + 2 * index, cluster, hits[cluster][number % 4])
                                             for index, cluster in enumerate(BUSY_CLUSTERS)]):
            await at_cycle(env, max(when, env.cycle + 1))
            requests[cluster] = clusters[cluster].request(Req.READ_SHARED, target)
        for txn in requests.values():
            await txn.finished.wait()
        for task in busy + [fill]:
            result = await task
            if result.resp != 0:
                env.fail(f"offset {offset}: AXI read answered {int(result.resp)}")
        await env.quiesce()
        for cluster in BUSY_CLUSTERS:
            clusters[cluster].silent_evict(hits[cluster][number % 4])

        txn = requests[READER]
        expect_equal(env, f"offset {offset}: reader error", txn.err.name, "OKAY")
        expect_equal(env, f"offset {offset}: reader gets L's dirty value", txn.data == value, True)
        expect_equal(env, f"offset {offset}: reader state", txn.state, State.UC)
        evicted = env.dram.writes_by_line.get(line, 0) > writes_before
        dram_read = env.dram.reads_by_line.get(line, 0) > reads_before
        if evicted:
            evicted_first += 1
        if evicted and not dram_read:
            from_victim += 1
        worst = max(worst, txn.pin_latency or 0)
        env.log.info(f"offset {offset:3}: reader request {txn.issue_cycle}, last beat {txn.end_cycle}, latency "
                     f"{txn.pin_latency}, L {'evicted' if evicted else 'kept in the SLC'}, "
                     f"{'a' if dram_read else 'no'} DRAM read of L")
        if txn.pin_latency is None or txn.pin_latency > bound:
            env.fail(f"offset {offset}: reader latency {txn.pin_latency}, bound {bound}")
        clusters[READER].silent_evict(line)

    monitored = await env.regs.read(MAX_LATENCY)
    env.log.info(f"reader: worst pin latency {worst}, MAX_LATENCY {monitored}, bound {bound}, "
                 f"L evicted in {evicted_first} of {len(OFFSETS)} trials, read without DRAM in {from_victim} of them")
    if from_victim == 0:
        env.fail("no trial had the reader wait for L on its way out of the SLC")
    if monitored > bound:
        env.fail(f"MAX_LATENCY[{READER}] is {monitored}, over the bound of {bound}")
    await expect_no_timeouts(env)
    await final_image(env, rng=random.Random(220))
