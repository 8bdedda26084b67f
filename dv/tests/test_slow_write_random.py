"""Random AXI writes of one to three lines while DRAM answers every write 150 to 400 cycles late."""

import random
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles

from lib.axi_bursts import attach, weighted
from lib.burst_traffic import BurstTraffic
from lib.claims import ClaimWatch
from lib.registers import IO_PORTS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, final_image, start
from model.axi_burst import INCR, PAGE_BYTES, Burst
from model.encodings import LINE_BYTES, address_of, line_of

GRANULES = 16
REGION_LIMIT = BEST_EFFORT_BASE + GRANULES * PAGE_BYTES - 1
REGION_LINES = GRANULES * PAGE_BYTES // LINE_BYTES
WAY_MASK = 0x03
HOT_LINES = 8
TRAFFIC_CYCLES = 8_000
WORKERS = 12
WRITE_SHARE = 0.7
LINE_COUNTS = [(1, 50), (2, 30), (3, 20)]
# Outside the DRAM write contract of 40 cycles on purpose, so the write
# queue fills. Results must stay correct, the latency bounds do not hold.
WRITE_DELAY = (150, 400)
# Guard against a lost write response only. A write offered while 16 are
# outstanding and one behind an older write of its ID both wait longer
# than their own delay.
WRITE_GUARD = 4_000
WRITE_QUEUE_LINES = 64
QUIET_CYCLES = 500


def regions():
    """One shareable best-effort region of the four ports that fills only
    SLC ways 0 and 1, so most writes bring a dirty SLC victim."""
    return [RegionSetting(0, BEST_EFFORT_BASE, REGION_LIMIT, IO_PORTS, shareable=True, time_critical=False,
                          way_mask=WAY_MASK)]


def line_burst(rng, line, kinds):
    """INCR of whole lines from the start of line, clipped to the page."""
    room = (PAGE_BYTES - address_of(line) % PAGE_BYTES) // LINE_BYTES
    return Burst(address_of(line), 4 * min(weighted(rng, LINE_COUNTS), room), 4, INCR)


def answer_late(env, rng):
    """Every write response is due a random 150 to 400 cycles after the
    first cycle of the write's AWVALID. The model's own pairing moves that
    start to the first W beat, so it is taken before the pairing."""
    dram = env.dram
    offered = {}
    pair = dram.pair
    apply_write = dram.apply_write
    delays = []

    def paired():
        for write in dram.addresses:
            offered.setdefault(id(write), write.valid_since)
        pair()

    def applied(write, cycle):
        apply_write(write, cycle)
        delay = rng.randint(*WRITE_DELAY)
        delays.append(delay)
        write.due = max(cycle + 1, offered.pop(id(write), write.valid_since) + delay)

    dram.pair = paired
    dram.apply_write = applied
    dram.write_limit = WRITE_GUARD
    return delays


async def drain(env, limit=30_000):
    """Wait until DRAM has had no write outstanding for a while."""
    dram = env.dram
    quiet = 0
    for _ in range(limit):
        await ClockCycles(env.clock, 1)
        busy = dram.addresses or dram.responses or dram.bursts or dram.beats
        quiet = 0 if busy else quiet + 1
        if quiet == QUIET_CYCLES:
            return
    env.fail(f"DRAM writes still outstanding {limit} cycles after the traffic")


@cocotb.test()
async def test_slow_write_random(dut):
    """The four AXI ports write bursts of one to three whole lines, with some
    reads of the same shapes, snoopable and non-snoopable, over 16 granules
    of one region, half of them from eight hot lines, and DRAM answers every
    write 150 to 400 cycles after AWVALID. Dirty SLC victims and the writes that miss the SLC fill the
    memory write queue. Every read is checked by the scoreboard and the
    final image must hold the newest writes."""
    env = await start(dut, regions=regions(), seed=1411, watchdog=120_000)
    env.track_model = False
    delays = answer_late(env, random.Random(env.seed * 16 + 9))
    queue = dut.u_dut.u_core.u_mem_port
    drivers = attach(env)

    # Random bursts with the queue level sampled every cycle
    base = line_of(BEST_EFFORT_BASE)
    everywhere = [base + index for index in range(REGION_LINES)]
    hot = [base + index * (REGION_LINES // HOT_LINES) + index % 3 for index in range(HOT_LINES)]
    groups = [(everywhere, 50), (hot, 50)]
    ports = [BurstTraffic(env, drivers[port], groups, 1411 * 10 + port, workers=WORKERS,
                          write_share=WRITE_SHARE, shape=line_burst) for port in range(4)]
    watch = ClaimWatch(dut)
    watcher = cocotb.start_soon(watch.run())
    end = env.cycle + TRAFFIC_CYCLES
    tasks = [cocotb.start_soon(agent.run(end)) for agent in ports]
    full_cycles = 0
    while not all(task.done() for task in tasks):
        await ClockCycles(env.clock, 1)
        full_cycles += int(queue.wq_count_q.value) == WRITE_QUEUE_LINES
    for task in tasks:
        await task
    await env.quiesce(limit=20_000)
    await drain(env)
    watch.running = False
    await watcher

    dram = env.dram
    responses = sum((agent.responses for agent in ports), Counter())
    env.log.info(f"bursts per port {[agent.done for agent in ports]}, responses {dict(responses)}, "
                 f"{env.scoreboard.writes} line writes and {env.scoreboard.reads} checked reads, "
                 f"{dram.writes_done} DRAM writes, write delays drawn "
                 f"{min(delays, default=None)} to {max(delays, default=None)}, DRAM write latency up to "
                 f"{dram.max_write_latency}, write queue full in {full_cycles} cycles, {len(watch.admissions)} "
                 f"admissions behind a live claim, {len(watch.reuses)} reuses of an entry while a claim it "
                 f"waited for lived on, {sum(reuse[5] for reuse in watch.reuses)} of them after taking a passed "
                 f"line")
    if min(agent.done for agent in ports) < 50 or not env.scoreboard.reads:
        env.fail("too little traffic")
    if not full_cycles:
        env.fail("the memory write queue never filled")

    written = [line for line in env.scoreboard.lines() if len(env.scoreboard.versions(line)) > 1]
    await final_image(env, lines=everywhere, sample=len(written) + 64, rng=random.Random(env.seed))
