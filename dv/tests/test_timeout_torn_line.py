"""Late snoop data dropped by a timed-out ReadUnique never reaches the next reader of the line."""

import cocotb
from cocotb.triggers import FallingEdge

from lib.chain_cases import admission_cycle, at_cycle, pin_log, round_of
from lib.cluster_agent import SnoopPlan
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS, SNOOP_LOG
from lib.steps import cluster_step, expect_equal, expect_outcome, final_image, shared_line, start
from model.encodings import BEAT_BYTES, BEATS_PER_LINE, LINE_BYTES, AxiResp, Err, Req, State, address_of, \
    tagged_line

OWNER, REQUESTER, FOLLOWER, PORT = 0, 2, 1, 0
SNOOPABLE = (0b0011, 1)
LOG_VALID = 1

# Cycles after the snoop of the late answer's response and last data beat.
# The reset contract takes an answer up to t + 27.
LATE_ENDS = (28, 29, 30)
GAPS = range(1, 7)

# The clusters' slots repeat every 64 cycles. A request of cluster 2 sent in
# this phase is eligible when its own slot starts, so it is admitted ahead
# of the follower whatever the gap.
SLOT_PERIOD = 64
REQUEST_PHASE = 36
FOLLOWERS = ("ReadUnique", "AXI read")


def beats(data):
    return [data[BEAT_BYTES * beat:BEAT_BYTES * (beat + 1)] for beat in range(BEATS_PER_LINE)]


def torn_beats(seen, expected, late):
    """Beats of the follower's line that differ from the model's, each with
    the value seen, the value expected and whether it is the dropped data."""
    found = []
    for beat, (got, want, dropped) in enumerate(zip(beats(seen), beats(expected), beats(late))):
        if got != want:
            found.append(f"beat {beat} seen {got.hex()} expected {want.hex()}"
                         f"{' (dropped late data)' if got == dropped else ''}")
    return found


class ReadAddressLog:
    """Cycles in which the port's AR handshake was on the pins."""

    def __init__(self, env, port):
        self.env = env
        self.valid = getattr(env.dut, f"io{port}_arvalid")
        self.ready = getattr(env.dut, f"io{port}_arready")
        self.cycles = []
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await FallingEdge(self.env.clock)
            if int(self.valid.value) and int(self.ready.value):
                self.cycles.append(self.env.cycle)

    def first_after(self, cycle):
        later = [when for when in self.cycles if when >= cycle]
        return later[0] if later else None


async def axi_launch_delay(env, log, line):
    """Cycles from calling the port's master to its AR on the pins, measured
    once on a line of its own so that each follower's AR can be placed."""
    call = env.cycle + 2
    await at_cycle(env, call)
    result = await env.ports[PORT].read(address_of(line), LINE_BYTES)
    if int(result.resp) != AxiResp.OKAY:
        env.fail(f"probe read of {line:#x} answered {int(result.resp)}")
    env.model.io_read(PORT, address_of(line), LINE_BYTES, *SNOOPABLE)
    seen = log.first_after(call)
    if seen is None:
        env.fail("no AR of the probe read seen on the pins")
    return seen - call


async def run_trial(env, log, launch, number, late_end, gap, follower):
    what = f"trial {number} (late answer ends in t+{late_end}, {follower} follows after {gap})"
    line = shared_line(600 + number)
    env.watch_lines([line])
    late_data = tagged_line(0x28, number, line)
    owner = env.clusters[OWNER]
    await cluster_step(env, OWNER, Req.READ_UNIQUE, line, store=late_data)

    # Cluster 0 answers the SnpUnique with its four beats ending in t + late_end
    placed = []

    def hook(agent, snoop):
        if snoop.line != line or placed:
            return None
        placed.append(snoop)
        return SnoopPlan(delay=late_end, late=True, data_delay=late_end - (BEATS_PER_LINE - 1))

    owner.snoop_hooks = [hook]

    # The line leaves the scoreboard while the late answer is dropped and
    # comes back with the model's value afterwards
    env.unchecked.add(line)
    begin = env.cycle - env.cycle % SLOT_PERIOD + SLOT_PERIOD + REQUEST_PHASE
    follow = begin + gap
    call = follow - launch if follower == "AXI read" else follow
    steps = sorted([(begin, "first"), (call, "follower")])
    first = second = read = None
    for cycle, step in steps:
        if env.cycle < cycle:
            await at_cycle(env, cycle)
        if step == "first":
            first = env.clusters[REQUESTER].request(Req.READ_UNIQUE, line)
        elif follower == "ReadUnique":
            second = env.clusters[FOLLOWER].request(Req.READ_UNIQUE, line)
        else:
            read = cocotb.start_soon(env.ports[PORT].master.read(address_of(line), LINE_BYTES,
                                                                  cache=SNOOPABLE[0], user=SNOOPABLE[1]))
    await first.finished.wait()
    if second is not None:
        await second.finished.wait()
        follower_request = second.issue_cycle
        follower_end = second.end_cycle
        seen = second.data
    else:
        result = await read
        follower_request = log.first_after(call)
        follower_end = env.cycle
        seen = result.data if int(result.resp) == AxiResp.OKAY else None
    owner.snoop_hooks = []
    pin_log(env, "requester", first)
    if second is not None:
        pin_log(env, "follower", second)

    # The case was built at the pins
    expect_equal(env, f"{what}: requester's request cycle", first.issue_cycle, begin)
    expect_equal(env, f"{what}: follower's request cycle", follower_request, follow)
    if not placed:
        env.fail(f"{what}: cluster {OWNER} was not snooped")
    snoop = placed[0]
    expect_equal(env, f"{what}: late response and last beat, cycles after the snoop",
                 (snoop.response_cycle - snoop.cycle, snoop.last_beat_cycle - snoop.cycle), (late_end, late_end))
    if second is not None:
        ahead = admission_cycle(env.clusters[REQUESTER], first)
        admitted = admission_cycle(env.clusters[FOLLOWER], second)
        env.log.info(f"  admitted in cycles {ahead} and {admitted}, snoop of cluster {OWNER} in cycle {snoop.cycle}")
        if admitted is None or not ahead < admitted < first.end_cycle:
            env.fail(f"{what}: the follower was admitted in cycle {admitted}, not behind the requester, "
                     f"which was admitted in cycle {ahead} and answered in cycle {first.end_cycle}")
    if follower_end <= first.end_cycle:
        env.fail(f"{what}: the follower finished in cycle {follower_end}, before the requester's "
                 f"answer in cycle {first.end_cycle}")

    # Requester, in admission order with the follower
    model = env.model
    outcome = model.cluster_request(REQUESTER, Req.READ_UNIQUE, line, late={OWNER})
    expect_equal(env, f"{what}: requester", (first.err, first.state, first.with_data), (Err.NON_DATA, State.I, False))
    expect_outcome(env, f"{what}: requester", first, outcome)
    status = await env.regs.read(IRQ_STATUS)
    snoop_log = await env.regs.read(SNOOP_LOG)
    expect_equal(env, f"{what}: snoop timeout raised", status & IRQ_SNOOP_TIMEOUT, IRQ_SNOOP_TIMEOUT)
    expect_equal(env, f"{what}: SNOOP_LOG valid, late clusters", (snoop_log & LOG_VALID, (snoop_log >> 4) & 0xF),
                 (LOG_VALID, 1 << OWNER))
    await env.regs.write(SNOOP_LOG, LOG_VALID)
    await env.regs.write(IRQ_STATUS, IRQ_SNOOP_TIMEOUT)

    # Follower: the dropped answer leaves the owner without data, so the
    # whole line comes from the SLC or DRAM
    if second is not None:
        outcome = model.cluster_request(FOLLOWER, Req.READ_UNIQUE, line)
        expect_equal(env, f"{what}: follower error and state", (second.err, second.state, second.with_data),
                     (outcome.err, outcome.state, outcome.with_data))
    else:
        response, outcome = model.io_read_line(PORT, line, snoopable=True)
        expect_equal(env, f"{what}: follower response", int(result.resp), int(response))
    expect_equal(env, f"{what}: follower's snoops", round_of(env, line, snoop.cycle + 1, follower_end),
                 outcome.snoops)
    torn = torn_beats(seen, outcome.data, late_data) if seen is not None else ["no data"]
    if torn:
        env.log.error(f"{what}: follower got a line that is not the model's: {'; '.join(torn)}")
        return what, torn

    # The dropped answer is the line's newest value from now on
    env.check_copies_against_model([line])
    env.track_again(line)
    return None


@cocotb.test()
async def test_timeout_torn_line(dut):
    """Cluster 0 holds L dirty, cluster 2 sends ReadUnique of L and cluster 0
    answers its SnpUnique with four data beats whose last one and the
    response come after the contract. One to six cycles after cluster 2's
    request, cluster 1 sends ReadUnique of L or AXI port 0 a snoopable read
    of the whole line. Cluster 2 gets ErrNonData, and the follower must get
    the line the model gives, with every beat from the SLC or DRAM."""
    env = await start(dut, seed=2801, watchdog=200_000)
    log = ReadAddressLog(env, PORT)
    launch = await axi_launch_delay(env, log, shared_line(599))
    env.log.info(f"AXI port {PORT} puts a read on the pins {launch} cycles after it is called")
    failures = []
    number = 0
    for follower in FOLLOWERS:
        for late_end in LATE_ENDS:
            for gap in GAPS:
                failure = await run_trial(env, log, launch, number, late_end, gap, follower)
                if failure is not None:
                    failures.append(failure)
                number += 1
    await final_image(env)
    if failures:
        what, torn = failures[0]
        env.fail(f"{len(failures)} of {number} followers got a line that is not the model's, first {what}: "
                 f"{'; '.join(torn)}")
