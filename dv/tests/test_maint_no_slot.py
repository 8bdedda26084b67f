"""A maintenance command while the engine owns no slot."""

import cocotb

from lib.bounds import HN, TERMS, class_waits, hold_paths, retire_allowance
from lib.maint import BUSY, DONE, MAINT_LINES, UNTIL_STOPPED, BusyOwners, Maintenance, by_address, cluster_table, \
    wait_for_slot
from lib.registers import IDLE_SLOTS, MAX_LATENCY, MONITOR_STRIDE, RECLAIMED_SLOTS
from lib.steps import best_effort_line, cluster_step, expect_equal, final_image, own_snoops, shared_line, start
from lib.traffic import IoTraffic
from model.encodings import FRAME_CYCLES, MAINT_REQUESTER, NUM_CLUSTERS, NUM_IO_PORTS, NUM_REQUESTERS, NUM_SLOTS, \
    SLOT_CYCLES, Req, tagged_line
from model.maint_model import MaintOp
from test_counters_update import find_slot_clock
from test_monitors import ApbAccesses

COMMAND_LINES = 8
FROZEN_FRAMES = 6
OWN_SLOT_FRAMES = 3
SAMPLE_SLOT = NUM_SLOTS // 2
ENGINE_SLOT = NUM_SLOTS - 1


def engine_hold(regions):
    return max(hold_paths(class_waits(urgent, regions, HN), HN.entries(MAINT_REQUESTER)).maintenance_hold
               for urgent in (True, False))


def idle_line_bound(regions):
    """With nobody else eligible every slot is reclaimed for the engine, so
    one line operation waits at most for the next slot start, then
    admission, its hold on the line and the retire allowance of its tracker
    entry."""
    return SLOT_CYCLES - 1 + TERMS.admission + engine_hold(regions) + retire_allowance(MAINT_REQUESTER, regions)


# The first line is offered, and eligible, two cycles after the start write
OFFER_DELAY = 2


def owner_lines(cluster):
    """Eight lines of each cluster, in SLC and filter sets no command line uses."""
    return [shared_line(128 + 16 * cluster + index) for index in range(8)]


async def prepare(env, lines):
    """Dirty in each cluster, dirty in the SLC only, shared, clean and absent."""
    for index in range(NUM_CLUSTERS):
        await cluster_step(env, index, Req.READ_UNIQUE, lines[index], store=tagged_line(0x80, index, lines[index]))
    await cluster_step(env, 0, Req.READ_UNIQUE, lines[4], store=tagged_line(0x80, 4, lines[4]))
    await cluster_step(env, 0, Req.WRITE_BACK_FULL, lines[4])
    await cluster_step(env, 1, Req.READ_SHARED, lines[5])
    await cluster_step(env, 2, Req.READ_SHARED, lines[5])
    await cluster_step(env, 3, Req.READ_SHARED, lines[6])
    await cluster_step(env, 3, Req.EVICT, lines[6])


async def expect_quiet_slots(env, what):
    """Every owner was eligible at every slot start since the counters were cleared."""
    idle = await env.regs.read(IDLE_SLOTS)
    reclaimed = await env.regs.read(RECLAIMED_SLOTS)
    if idle or reclaimed:
        env.fail(f"{what}: {idle} idle and {reclaimed} reclaimed slots, so the owners did not keep every slot")


@cocotb.test()
async def test_maint_no_slot(dut):
    """Clusters own every slot and are eligible at each one. A command then
    waits with nothing done, runs exactly one line operation per frame once
    a table gives the engine slot 31, waits again when the next table takes
    that slot away, and finishes in reclaimed slots once the clusters stop."""
    env = await start(dut, seed=80, watchdog=80_000)
    regs = env.regs
    accesses = ApbAccesses(env)
    clock = await find_slot_clock(env, accesses)
    accesses.running = False
    maint = Maintenance(env)
    await maint.enable_done_irq()
    lines = [shared_line(index) for index in range(COMMAND_LINES)]
    env.watch_lines(lines)
    await prepare(env, lines)
    command = by_address(MaintOp.CLEAN_POC, lines[0], lines[-1])

    # Owners busy in every slot of a table without the engine
    env.track_model = False
    owners = BusyOwners(env, [owner_lines(cluster) for cluster in range(NUM_CLUSTERS)], seed=800)
    await regs.set_shadow_table(cluster_table())
    await regs.swap()
    owners.start()
    await env.cycles(2 * FRAME_CYCLES)
    await regs.write(IDLE_SLOTS, 0)
    await regs.write(RECLAIMED_SLOTS, 0)

    # No slot of its own and none to reclaim: nothing runs
    started = env.cycle
    await maint.start(command)
    eligible = maint.start_cycle + OFFER_DELAY
    for frame in range(FROZEN_FRAMES):
        await env.cycles(FRAME_CYCLES)
        expect_equal(env, f"MAINT_LINES after {frame + 1} frames without a slot", await regs.read(MAINT_LINES), 0)
    expect_equal(env, "MAINT_STATUS without a slot", await maint.status(), BUSY)
    await expect_quiet_slots(env, "without an engine slot")
    for line in lines:
        expect_equal(env, f"snoops of {line:#x} without an engine slot", own_snoops(env, started, env.cycle, line),
                     {})

    # Slot 31 for the engine: one line operation in each frame, counted in
    # the middle of the frame
    await regs.set_shadow_table(cluster_table(engine_slots=(ENGINE_SLOT,)))
    await regs.swap()
    first_slot = env.cycle - (env.cycle - clock.frame_start) % FRAME_CYCLES + ENGINE_SLOT * SLOT_CYCLES
    await wait_for_slot(env, SAMPLE_SLOT)
    middle = env.cycle
    expect_equal(env, "MAINT_LINES in the first frame with slot 31", await regs.read(MAINT_LINES), 0)
    await regs.set_shadow_table(cluster_table())
    for frame in range(1, OWN_SLOT_FRAMES + 1):
        await env.cycles(middle + frame * FRAME_CYCLES - env.cycle)
        expect_equal(env, f"MAINT_LINES in frame {frame} with slot 31", await regs.read(MAINT_LINES), frame)

    # Slot 31 taken away in mid-command. The running frame keeps it, then
    # nothing more runs.
    await regs.swap()
    held = OWN_SLOT_FRAMES + 1
    for frame in range(held, held + FROZEN_FRAMES):
        await env.cycles(middle + frame * FRAME_CYCLES - env.cycle)
        expect_equal(env, f"MAINT_LINES in frame {frame} without slot 31", await regs.read(MAINT_LINES), held)
    await expect_quiet_slots(env, "with and without slot 31")
    expect_equal(env, "MAINT_STATUS after slot 31 was taken", await maint.status(), BUSY)

    # The owners stop: every slot is reclaimed and the rest of the command runs
    await owners.stop()
    freed = env.cycle
    limit = 2 * SLOT_CYCLES + (COMMAND_LINES - held) * idle_line_bound(env.model.regions)
    await maint.wait_done(limit=limit)
    env.log.info(f"{owners.requests} owner requests, command done {maint.watch.cycle - freed} cycles after "
                 f"the owners stopped")

    # Result against the model
    result = maint.model.run(command)
    expect_equal(env, "MAINT_STATUS", await maint.status(), DONE)
    count, errors, _, _ = await maint.counters()
    expect_equal(env, "MAINT_LINES and MAINT_ERRORS", (count, errors), (COMMAND_LINES, 0))
    for line_result in result.results:
        line = line_result.line
        expect_equal(env, f"snoops of {line:#x}", own_snoops(env, started, env.cycle, line),
                     line_result.outcome.snoops)
    env.check_copies_against_model(lines)

    # The first line waited from its offer to the first slot 31, and no
    # later line waited as long
    longest = await regs.read(MAX_LATENCY + MONITOR_STRIDE * MAINT_REQUESTER)
    low = first_slot + 1 - eligible
    high = first_slot + TERMS.admission + engine_hold(env.model.regions) - eligible
    if not low <= longest <= high:
        env.fail(f"MAX_LATENCY[8] is {longest}, outside {low} to {high} for the first line's wait")
    env.log.info(f"MAX_LATENCY[8] {longest}, first line admitted {first_slot - eligible} cycles after its offer")
    env.track_model = True
    await maint.probe(0, [line for line in lines if not maint.model.dirty_in_cluster(line)])
    await final_image(env)


SHARE_LINES = 64
SHARE_FRAMES = 8
BUSY_CLUSTERS = 2
# Line operations that can be admitted and not yet completed: the engine's
# reserved tracker entry and the three of the shared pool
IN_FLIGHT = 4


@cocotb.test()
async def test_maint_reclaimed_share(dut):
    """Clusters 0 and 1 keep their slots, clusters 2 and 3 send nothing, so
    their slots are reclaimed, and the four AXI ports are backlogged. The
    engine owns no slot and runs only in reclaimed slots, where the
    round-robin arbiter gives it at least one of every nine."""
    env = await start(dut, seed=81, watchdog=60_000)
    env.track_model = False
    regs = env.regs
    maint = Maintenance(env)
    await maint.enable_done_irq()
    lines = [shared_line(1024 + index) for index in range(SHARE_LINES)]

    owners = BusyOwners(env, [owner_lines(cluster) for cluster in range(BUSY_CLUSTERS)], seed=810)
    ports = [IoTraffic(env, port, [best_effort_line(64 * port + index) for index in range(24)], 820 + port,
                       workers=16) for port in range(NUM_IO_PORTS)]
    await regs.set_shadow_table(cluster_table())
    await regs.swap()
    owners.start()
    tasks = [cocotb.start_soon(port.run(UNTIL_STOPPED)) for port in ports]
    await env.cycles(2 * FRAME_CYCLES)

    await regs.write(IDLE_SLOTS, 0)
    await regs.write(RECLAIMED_SLOTS, 0)
    await maint.start(by_address(MaintOp.CLEAN_POC, lines[0], lines[-1]))
    await env.cycles(SHARE_FRAMES * FRAME_CYCLES)
    done = await regs.read(MAINT_LINES)
    reclaimed = await regs.read(RECLAIMED_SLOTS)
    idle = await regs.read(IDLE_SLOTS)
    env.log.info(f"{SHARE_FRAMES} frames: {idle} idle and {reclaimed} reclaimed slots, {done} lines done")

    idle_owned = (NUM_CLUSTERS - BUSY_CLUSTERS) * NUM_SLOTS // NUM_CLUSTERS * SHARE_FRAMES
    if idle < idle_owned:
        env.fail(f"only {idle} idle slots, but clusters 2 and 3 alone leave {idle_owned}")
    if done > reclaimed:
        env.fail(f"{done} lines done in {reclaimed} reclaimed slots, and the engine owns no slot")
    fair = reclaimed // NUM_REQUESTERS - IN_FLIGHT
    if done < fair:
        env.fail(f"{done} lines done in {reclaimed} reclaimed slots, under the round-robin share of {fair}")

    for port in ports:
        port.stopped = True
    for task in tasks:
        await task
    await owners.stop()
    await maint.wait_done()
    expect_equal(env, "MAINT_LINES and MAINT_ERRORS", (await maint.counters())[:2], (SHARE_LINES, 0))
    await final_image(env, sample=64, rng=env.rng)
