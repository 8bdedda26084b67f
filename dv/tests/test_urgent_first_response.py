"""Urgent-first order of one AXI port's read data, seen at the pins."""

import cocotb
from cocotb.triggers import FallingEdge

from lib.cluster_agent import SnoopPlan
from lib.registers import SNOOP_TIMEOUT, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, SHARED_BASE, SHARED_LIMIT, best_effort_line, \
    expect_equal, final_image, shared_line, start
from model.encodings import LINE_BYTES, Err, State, address_of, tagged_line

PORT = 0
HOSTS = 0x01F
# A longer snoop contract lets the owners hold their answers until the
# time-critical read has been admitted behind the best-effort ones
CONTRACT = 200
HOLD = CONTRACT - 20
RELEASE_AFTER = 4
IDLE_BETWEEN = 400
URGENT_ID = 5
FIRST_ID = 1
# AXI port in a time-critical host mask: E = 4 entries and uC = 1, so a
# best-effort line waits at most 8 * (E + uC + 1) cycles for the channel
BEST_EFFORT_CHANNEL = 8 * (4 + 1 + 1)
# Last snoop data beat on the cluster pins to the last R beat on the AXI
# pins, without any wait: two port stages in, the response's two cycles,
# the line's four beats and d + 2 + n at the AXI pins
PATH = 2 + 2 + 4 + 2 + 4


def regions():
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, HOSTS, shareable=True, time_critical=True),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, HOSTS, shareable=True, time_critical=False),
    ]


class RWatch:
    """R handshakes of one AXI port: (cycle, RID, RLAST)."""

    def __init__(self, env, port):
        self.env = env
        self.beats = []
        dut = env.dut
        self.valid = getattr(dut, f"io{port}_rvalid")
        self.ready = getattr(dut, f"io{port}_rready")
        self.ident = getattr(dut, f"io{port}_rid")
        self.last = getattr(dut, f"io{port}_rlast")
        self.ar = [getattr(dut, f"io{port}_{name}") for name in ("arvalid", "arready", "arid")]
        self.addresses = []
        cocotb.start_soon(self.loop())

    async def loop(self):
        while True:
            await FallingEdge(self.env.clock)
            if int(self.valid.value) and int(self.ready.value):
                self.beats.append((self.env.cycle, int(self.ident.value), int(self.last.value)))
            valid, ready, ident = self.ar
            if int(valid.value) and int(ready.value):
                self.addresses.append((self.env.cycle, int(ident.value)))

    def order(self, since):
        """RIDs in the order of their first R beat."""
        seen = []
        for cycle, ident, _ in self.beats:
            if cycle >= since and ident not in seen:
                seen.append(ident)
        return seen

    def last_beat(self, ident, since):
        return max(cycle for cycle, beat_id, last in self.beats if beat_id == ident and last and cycle >= since)


class HeldAnswers:
    """The owners hold their snoop answers until the urgent read's snoop has
    arrived, then answer together, the urgent owner skew cycles after the
    others."""

    def __init__(self, env, first_line, lines, urgent_line, skew):
        self.env = env
        self.first_line = first_line
        self.first = None
        self.lines = set(lines)
        self.urgent_line = urgent_line
        self.skew = skew
        self.held = []
        self.release = None

    def hook(self, agent, snoop):
        if snoop.line == self.first_line:
            # The first read holds the port's own entry until the others are
            # in the pool, then frees it for the urgent read
            self.first = (agent, snoop)
            return SnoopPlan(delay=HOLD, late=True, exact=True)
        if snoop.line not in self.lines:
            return None
        self.held.append((agent, snoop))
        if snoop.line == self.urgent_line:
            self.release = snoop.cycle + RELEASE_AFTER
            for holder, held in self.held:
                at = self.release + (self.skew if held.line == self.urgent_line else 0)
                holder.move_answer(held, at)
            return SnoopPlan(delay=RELEASE_AFTER + self.skew, late=True, exact=True)
        if len(self.held) == len(self.lines) - 1 and self.first is not None:
            first_agent, first_snoop = self.first
            first_agent.move_answer(first_snoop, snoop.cycle + RELEASE_AFTER)
        return SnoopPlan(delay=HOLD, late=True, exact=True)

    def data_end(self, line):
        return max(snoop.last_beat_cycle for _, snoop in self.held if snoop.line == line)


async def round_of_reads(env, watch, lines, urgent_line, skew, round_index):
    """One best-effort read admitted into the port's own entry, three more
    in the pool, then the urgent read, which waits for the own entry. The
    owners of the last four answer together."""
    owners = [0, 1, 2, 3]
    held = HeldAnswers(env, lines[0], lines[1:] + [urgent_line], urgent_line, skew)
    for owner in owners:
        env.clusters[owner].snoop_hooks = [held.hook]
    since = env.cycle
    port = env.ports[PORT]
    idents = list(range(FIRST_ID, FIRST_ID + len(lines))) + [URGENT_ID]
    tasks = [cocotb.start_soon(port.read(address_of(line), LINE_BYTES, snoop=True, arid=ident))
             for line, ident in zip(lines + [urgent_line], idents)]
    results = [await task for task in tasks]
    for owner in owners:
        env.clusters[owner].snoop_hooks = []
    for line, ident, result in zip(lines + [urgent_line], idents, results):
        expect_equal(env, f"round {round_index}: read ID {ident} of {line:#x}", int(result.resp), 0)
    env.log.info(f"round {round_index}: AR {[item for item in watch.addresses if item[0] >= since]}, snoops "
                 f"{[(snoop.cycle, agent.index, snoop.snoop_id) for agent, snoop in held.held]}")
    early = [snoop for _, snoop in held.held if held.release is None or snoop.response_cycle < held.release]
    if held.release is None or len(held.held) != 4 or early:
        env.fail(f"round {round_index}: {len(held.held)} snoops held, {len(early)} answered before the urgent "
                 f"snoop came, so the case was not reached")

    order = watch.order(since)
    answers = sorted((snoop.response_cycle, snoop.last_beat_cycle, agent.index) for agent, snoop in held.held)
    beats = [(cycle, ident) for cycle, ident, _ in watch.beats if cycle >= since]
    env.log.info(f"round {round_index} (urgent answer {skew} cycles after the others): R order {order}, answers "
                 f"(response, last data beat, cluster) {answers}, R beats {beats}")
    # With the answers together no held line has started, so none may go
    # first. One cycle earlier, one of them has started and finishes.
    allowed = 0 if skew == 0 else 1
    passed = [ident for ident in order[:order.index(URGENT_ID)] if ident in idents[1:-1]]
    if len(passed) > allowed:
        env.deviation(f"round {round_index}: the urgent read's data left after {len(passed)} best-effort lines "
                      f"that were ready with it or earlier (R order {order}), at most {allowed} may go first")

    # Best-effort work still gets its turn
    for line, ident in zip(lines[1:], idents[1:-1]):
        limit = held.data_end(line) + PATH + BEST_EFFORT_CHANNEL
        end = watch.last_beat(ident, since)
        if end > limit:
            env.fail(f"round {round_index}: best-effort read ID {ident} ended on R in {end}, later than {limit}")
    return order


@cocotb.test()
async def test_urgent_first_response(dut):
    """Four best-effort reads and one time-critical read of one AXI port
    wait on snoops that their owners answer together. The time-critical
    line must go out first, or second when a best-effort line started one
    cycle earlier, and every best-effort line must follow within the
    best-effort channel wait."""
    env = await start(dut, regions=regions(), seed=241, watchdog=40_000)
    env.track_model = False
    await env.regs.write(SNOOP_TIMEOUT, CONTRACT)
    watch = RWatch(env, PORT)
    for agent in env.clusters:
        agent.compack_delay = (1, 2)
    lines = [best_effort_line(6000 + index) for index in range(4)]
    urgent_line = shared_line(6000)
    env.watch_lines(lines + [urgent_line])

    # Owners: cluster 0 for the first two lines, clusters 1 and 2 for the
    # others, and cluster 3 for the urgent line
    for owner, line in zip((0, 0, 1, 2, 3), lines + [urgent_line]):
        txn = await env.clusters[owner].read_unique(line, store=tagged_line(0x20 + owner, 1, line))
        expect_equal(env, f"owner {owner} of {line:#x}", (txn.err, env.clusters[owner].state(line)),
                     (Err.OKAY, State.UD))

    orders = []
    for round_index, skew in enumerate((0, 1, 0, 1)):
        orders.append(await round_of_reads(env, watch, lines, urgent_line, skew, round_index))
        # Every entry of the port retires before the next round, so that its
        # first read takes the port's own entry again
        await env.cycles(IDLE_BETWEEN)
    env.log.info(f"R orders {orders}")

    await final_image(env)
