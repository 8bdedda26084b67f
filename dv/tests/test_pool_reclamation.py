"""Pool build: slot reclamation with two lightly loaded ports and six backlogged ones."""

import cocotb

from lib.pool_env import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, NUM_PORTS, SHARED_BASE, SHARED_LIMIT, PoolEnv, \
    line_at, pool_reset_table
from lib.pool_traffic import PoolTraffic
from lib.registers import RegionSetting
from model.encodings import FRAME_CYCLES, NUM_ENTRIES, NUM_SLOTS

SLC_KIB = 128
LIGHT_PORTS = (2, 5)
WARMUP_FRAMES = 4
FRAMES = 48
TARGET = 0.90


@cocotb.test()
async def test_pool_reclamation(dut):
    """The light ports send about one burst a frame, a quarter of their four
    slots, and the other ports keep twelve bursts queued each. At least 90%
    of the slots that their owners leave idle must carry best-effort work.

    Admissions are not visible at the pins, so we count bursts by their
    last response beat over whole frames. Each backlogged port is taken to
    use all of its own slots and each light burst one light slot. The true
    owner admissions can only be fewer, which only raises the share. The
    count can also differ from the admissions in the window by the
    transactions in the tracker at its ends, so we judge the lower bound
    that takes 16 from the admissions and adds one light burst per light
    port to the owner admissions."""
    env = PoolEnv(dut, seed=204, watchdog=(WARMUP_FRAMES + FRAMES + 60) * FRAME_CYCLES, slc_kib=SLC_KIB)
    light_hosts = sum(1 << port for port in LIGHT_PORTS)
    busy_ports = [port for port in range(NUM_PORTS) if port not in LIGHT_PORTS]
    regions = [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, light_hosts, time_critical=True),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, 0xFF & ~light_hosts, time_critical=False),
    ]
    await env.init(regions)
    since = env.cycle

    light = [PoolTraffic(env, port, [([line_at(SHARED_BASE, 64 * port + index) for index in range(32)], 1)],
                         2040 + port, workers=1, gap=(FRAME_CYCLES - 60, FRAME_CYCLES - 20)) for port in LIGHT_PORTS]
    busy = [PoolTraffic(env, port, [([line_at(BEST_EFFORT_BASE, 512 * port + index) for index in range(64)], 1)],
                        2040 + port, workers=12) for port in busy_ports]
    end = env.cycle + (WARMUP_FRAMES + FRAMES) * FRAME_CYCLES
    tasks = [cocotb.start_soon(agent.run(end)) for agent in light + busy]

    await env.cycles(WARMUP_FRAMES * FRAME_CYCLES)
    start = env.cycle
    await env.cycles(FRAMES * FRAME_CYCLES)
    stop = env.cycle
    for task in tasks:
        await task
    await env.quiesce()

    table = pool_reset_table()
    busy_owned = sum(1 for owner in table if owner in busy_ports)
    ended = {port: len(env.monitor.ended_between(port, start - 1, stop - 1)) for port in range(NUM_PORTS)}
    light_done = sum(ended[port] for port in LIGHT_PORTS)
    busy_done = sum(ended[port] for port in busy_ports)
    slots = NUM_SLOTS * FRAMES
    owned = busy_owned * FRAMES + light_done
    share = (busy_done + light_done - owned) / (slots - owned)
    lowest_owned = owned + len(LIGHT_PORTS)
    lowest = (busy_done + light_done - NUM_ENTRIES - lowest_owned) / (slots - lowest_owned)
    env.log.info(f"{FRAMES} frames: light ports {[ended[port] for port in LIGHT_PORTS]} bursts, backlogged ports "
                 f"{[ended[port] for port in busy_ports]} bursts against {busy_owned} owned slots a frame, "
                 f"{(light_done + busy_done) / FRAMES:.2f} bursts a frame")
    env.log.info(f"reclamation: {busy_done + light_done - owned} of {slots - owned} idle slots carried best-effort "
                 f"work by the count ({100 * share:.1f}%), at least {100 * lowest:.1f}%")

    env.check_latency(since)
    if lowest < TARGET:
        env.fail(f"only {100 * lowest:.1f}% of idle slots reclaimed, target {100 * TARGET:.0f}%")
    if light_done < FRAMES:
        env.fail(f"light ports finished only {light_done} bursts in {FRAMES} frames")
    env.finish()
