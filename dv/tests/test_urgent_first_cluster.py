"""Urgent-first order of one cluster's read data, seen at the pins."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.registers import SNOOP_TIMEOUT
from lib.steps import best_effort_line, expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, State, tagged_line
from test_urgent_first_response import CONTRACT, HOLD, IDLE_BETWEEN, RELEASE_AFTER, regions


class TogetherAnswers:
    """Hold every snoop of lines until all of them have arrived, then answer
    them together, the urgent line skew cycles after the others."""

    def __init__(self, lines, urgent_line, skew):
        self.lines = set(lines)
        self.urgent_line = urgent_line
        self.skew = skew
        self.held = []
        self.release = None

    def hook(self, agent, snoop):
        if snoop.line not in self.lines:
            return None
        self.held.append((agent, snoop))
        if len(self.held) < len(self.lines):
            return SnoopPlan(delay=HOLD, late=True, exact=True)
        self.release = snoop.cycle + RELEASE_AFTER
        for holder, held in self.held[:-1]:
            holder.move_answer(held, self.release + (self.skew if held.line == self.urgent_line else 0))
        return SnoopPlan(delay=RELEASE_AFTER + (self.skew if snoop.line == self.urgent_line else 0), late=True,
                         exact=True)


async def cluster_round(env, best_effort, urgent_line, skew, round_index):
    """Cluster 0 sends a best-effort read, which takes reserved entry 0, a
    time-critical read, which takes entry 1, and a second best-effort read,
    which takes a pool entry in a reclaimed slot. The owners answer their
    snoops together. The urgent line has both the higher entry number and
    the youngest admission but one, so only the class can put it first."""
    reader = env.clusters[0]
    together = TogetherAnswers(best_effort + [urgent_line], urgent_line, skew)
    for agent in env.clusters[1:]:
        agent.snoop_hooks = [together.hook]
    order = [best_effort[0], urgent_line, best_effort[1]]
    txns = [reader.request(Req.READ_SHARED, line) for line in order]
    for txn in txns:
        await txn.finished.wait()
    for agent in env.clusters[1:]:
        agent.snoop_hooks = []
    for line, txn in zip(order, txns):
        expect_equal(env, f"cluster round {round_index}: ReadShared of {line:#x}", (txn.err, txn.with_data),
                     (Err.OKAY, True))
    early = [snoop for _, snoop in together.held if together.release is None or snoop.response_cycle < together.release]
    if len(together.held) != 3 or early:
        env.fail(f"cluster round {round_index}: {len(together.held)} snoops held, {len(early)} answered early, "
                 f"so the case was not reached")
    ends = sorted((txn.end_cycle, line) for line, txn in zip(order, txns))
    served = [line for _, line in ends]
    answers = [(agent.index, snoop.snoop_id >> 1, hex(snoop.line), snoop.response_cycle, snoop.last_beat_cycle)
               for agent, snoop in together.held]
    env.log.info(f"cluster round {round_index} (urgent answer {skew} cycles after the others): data order "
                 f"{[hex(line) for line in served]}, last beats {[cycle for cycle, _ in ends]}, answers (cluster, "
                 f"entry, line, response, last beat) {answers}")
    allowed = 0 if skew == 0 else 1
    if served.index(urgent_line) > allowed:
        env.deviation(f"cluster round {round_index}: the urgent line was sent after "
                      f"{served.index(urgent_line)} best-effort lines that were ready with it or earlier, at most "
                      f"{allowed} may go first")
    for line in order:
        reader.silent_evict(line)


@cocotb.test()
async def test_urgent_first_cluster(dut):
    """Cluster 0 has a best-effort read in reserved entry 0, a time-critical
    read in entry 1 and a best-effort read in a pool entry, and their owners
    answer together. The time-critical line must be sent first, or second
    when a best-effort line was ready one cycle earlier."""
    env = await start(dut, regions=regions(), seed=251, watchdog=40_000)
    env.track_model = False
    await env.regs.write(SNOOP_TIMEOUT, CONTRACT)
    for agent in env.clusters:
        agent.compack_delay = (1, 2)
    best_effort = [best_effort_line(6100), best_effort_line(6101)]
    urgent = shared_line(6100)
    env.watch_lines(best_effort + [urgent])
    for owner, line in zip((1, 2, 3), (best_effort[0], urgent, best_effort[1])):
        txn = await env.clusters[owner].read_unique(line, store=tagged_line(0x20 + owner, 2, line))
        expect_equal(env, f"owner {owner} of {line:#x}", (txn.err, env.clusters[owner].state(line)),
                     (Err.OKAY, State.UD))
    for round_index, skew in enumerate((0, 1, 0, 1)):
        await cluster_round(env, best_effort, urgent, skew, round_index)
        await env.cycles(IDLE_BETWEEN)
    await final_image(env)
