"""Protocol model case PM-8: a WriteCleanFull response overtaken by a snoop."""

import cocotb

from lib.steps import cluster_step, expect_equal, expect_outcome, final_image, own_snoops, shared_line, start
from model.encodings import Req, State, tagged_line

HOLD_LIMIT = 300
SNOOP_WAIT = 600

# writer, requester, request, where the request starts and how many cycles later
ROUNDS = [
    (2, 0, Req.READ_UNIQUE, "response", 0),
    (2, 0, Req.READ_SHARED, "response", 0),
    (1, 3, Req.READ_UNIQUE, "response", 3),
    (3, 1, Req.READ_SHARED, "response", 5),
    (0, 2, Req.READ_UNIQUE, "request", 0),
    (0, 2, Req.READ_SHARED, "request", 0),
    (2, 1, Req.READ_UNIQUE, "request", 8),
    (1, 0, Req.READ_SHARED, "request", 16),
    (3, 2, Req.READ_UNIQUE, "request", 24),
    (2, 3, Req.READ_SHARED, "request", 40),
]


async def run_round(env, number, writer_index, requester_index, opcode, anchor, offset):
    """The writer holds every WriteCleanFull response it gets until it has
    taken a snoop of the line, so a snoop sent after the response can still
    reach it first. Returns True when the case was reached: the write-clean
    was serialized first and its response was applied after the snoop."""
    line = shared_line(300 + number)
    env.watch_lines([line])
    writer, requester = env.clusters[writer_index], env.clusters[requester_index]
    v1 = tagged_line(0x80 + writer_index, number, line)
    await cluster_step(env, writer_index, Req.READ_UNIQUE, line, store=v1)

    seen = {}
    started = {}

    def start_request():
        started["cycle"] = env.cycle
        started["txn"] = requester.request(opcode, line)

    def response_hook(agent, txn, state):
        if txn.line != line or txn.opcode != Req.WRITE_CLEAN_FULL:
            return None
        if anchor == "response" and offset == 0:
            start_request()
        return None if "snoop" in seen else HOLD_LIMIT

    def snoop_hook(agent, snoop):
        if snoop.line == line and not snoop.snoop_id & 1 and "snoop" not in seen:
            seen["snoop"] = snoop
            agent.release_response(write_clean, snoop.cycle + 1 + number % 3)
        return None

    writer.response_hook = response_hook
    writer.snoop_hooks.insert(0, snoop_hook)
    start_cycle = env.cycle
    write_clean = writer.request(Req.WRITE_CLEAN_FULL, line)
    if anchor == "request":
        await env.cycles(offset)
        start_request()
    else:
        await env.wait_until(lambda: write_clean.response_pin_cycle is not None, 400, "the WriteCleanFull response")
        if offset:
            await env.cycles(offset)
            start_request()
    await env.wait_until(lambda: "txn" in started, 400, "the second request")
    read = started["txn"]
    await read.finished.wait()
    await write_clean.finished.wait()
    await env.wait_until(lambda: "snoop" in seen, SNOOP_WAIT, "a snoop of the writer")
    writer.response_hook = None
    writer.snoop_hooks.remove(snoop_hook)

    # The home starts the second transaction only after the first has sent
    # its response, so the pin order tells the order of serialization.
    snoop = seen["snoop"]
    write_clean_first = write_clean.response_pin_cycle < snoop.cycle
    order = [(writer_index, Req.WRITE_CLEAN_FULL, write_clean), (requester_index, opcode, read)]
    if not write_clean_first:
        order.reverse()
    for cluster, request, txn in order:
        outcome = env.model.cluster_request(cluster, request, line)
        expect_outcome(env, f"round {number} cluster {cluster} {request.name} of {line:#x}", txn, outcome)
        if request == opcode:
            expect_equal(env, f"round {number} snoops", own_snoops(env, start_cycle, txn.end_cycle, line),
                         outcome.snoops)
    env.check_copies_against_model([line])

    applied_late = write_clean_first and write_clean.end_cycle < snoop.cycle < env.cycle
    if write_clean_first:
        # The case itself: the writer answered without data and must not
        # have risen above the state the snoop left it in.
        expected = State.I if opcode == Req.READ_UNIQUE else State.SC
        expect_equal(env, f"round {number} writer after the late response", writer.state(line), expected)
        expect_equal(env, f"round {number} writer's snoop answer", snoop.answer.data, None)
        expect_equal(env, f"round {number} requester gets the written line", read.data, v1)
    env.log.info(f"round {number}: {opcode.name} after {anchor} +{offset}, write-clean "
                 f"{'first' if write_clean_first else 'second'}, response at {write_clean.response_pin_cycle}, "
                 f"snoop at {snoop.cycle}, writer {writer.state(line).name}, requester {read.state.name}")
    return applied_late


@cocotb.test()
async def test_pm8_writeclean_response_overtaken(dut):
    """The writer takes the snoop of the next transaction before its
    WriteCleanFull response, and then keeps the lower state. At the pins the
    home always sends the response first, so the overtaking is made by the
    cluster model, which holds the response on a slow path. The test also
    lets the second request start early, where it may be serialized first."""
    env = await start(dut, seed=108, watchdog=60_000)
    reached = 0
    for number, round_setting in enumerate(ROUNDS):
        reached += await run_round(env, number, *round_setting)
    env.log.info(f"{reached} of {len(ROUNDS)} rounds applied the WriteCleanFull response after the snoop")
    if reached == 0:
        env.fail("no round reached the overtaken WriteCleanFull response")
    await final_image(env)
