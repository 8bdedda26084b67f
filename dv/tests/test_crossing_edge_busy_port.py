"""Write-back crossings answered on the contract's last cycle while the port is busy."""

import cocotb

from lib.cluster_agent import SNOOP_CONTRACT, SnoopPlan
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS, LOG_VALID, SNOOP_LOG
from lib.steps import cluster_step, expect_equal, expect_outcome, final_image, shared_line, start
from model.encodings import BEATS_PER_LINE, Err, Req, State, tagged_line

WRITER, READER, OTHER_READER = 0, 1, 2
SPACING = 9
TRIAL_LIMIT = 2000
# Where the busy cycle lies, counted back from the crossing answer on t + 24:
# the first beat of the writer's own snoop data, or the other crossing's answer
OWN_DATA_STARTS = (3, 2, 1, 0)
REPLAY_ANSWERS = (3, 2, 1)
# Delays of the answer to M when nothing else is on the port at t + 24
ALONE_DELAYS = (1, 4)
OPCODES = (Req.READ_UNIQUE, Req.READ_SHARED)


class Trial:
    """The writer holds L (v1) and M (v2) dirty. The reader's snoop of L
    reaches it in cycle t. It sends WriteBackFull of L in that cycle and
    answers without data in t + 24. The other reader's snoop of M, which
    comes a slot later, is answered so that the port is busy in t + 24:
    with the writer's own snoop data of M, or with a second crossing whose
    answer the port is still replaying."""

    def __init__(self, env, case, line, other, back):
        self.env = env
        self.case = case
        self.line = line
        self.other = other
        self.back = back
        self.crossing = None
        self.busy = None
        self.write_backs = {}
        self.missed = None

    def send_write_back(self, agent, snoop):
        txn = agent.request(Req.WRITE_BACK_FULL, snoop.line)
        if not agent.send_request(snoop.cycle, txn):
            self.env.fail(f"the write-back of {snoop.line:#x} could not go out with its snoop")
        self.write_backs[snoop.line] = txn

    def hook(self, agent, snoop):
        if snoop.snoop_id & 1:
            return None
        if snoop.line == self.line and self.crossing is None:
            self.crossing = snoop
            self.send_write_back(agent, snoop)
            return SnoopPlan(delay=SNOOP_CONTRACT, exact=True)
        if snoop.line != self.other or self.busy is not None or self.crossing is None:
            return None
        self.busy = snoop
        edge = self.crossing.cycle + SNOOP_CONTRACT
        at = edge - self.back
        if self.case == "alone":
            # The writer's snoop data of M is over well before the answer
            return SnoopPlan(delay=self.back, exact=True)
        if self.case == "own_data":
            # Four beats from at, so one is on the pins in the answer's cycle,
            # and the last within this snoop's own contract
            if at <= snoop.cycle or at + BEATS_PER_LINE - 1 > snoop.cycle + SNOOP_CONTRACT:
                self.missed = f"snoop of M in {snoop.cycle}, crossing snoop in {self.crossing.cycle}"
                return None
            return SnoopPlan(delay=at - snoop.cycle, exact=True)
        if at <= snoop.cycle or at > snoop.cycle + SNOOP_CONTRACT:
            self.missed = f"snoop of M in {snoop.cycle}, crossing snoop in {self.crossing.cycle}"
            return None
        self.send_write_back(agent, snoop)
        return SnoopPlan(delay=at - snoop.cycle, exact=True)


async def run_trial(env, case, number, back, opcode, failures):
    line, other = shared_line(2300 + 2 * number), shared_line(2301 + 2 * number)
    env.watch_lines([line, other])
    v1, v2 = tagged_line(0x60, 2 * number + 1, line), tagged_line(0x60, 2 * number + 2, other)
    await cluster_step(env, WRITER, Req.READ_UNIQUE, line, store=v1)
    await cluster_step(env, WRITER, Req.READ_UNIQUE, other, store=v2)

    trial = Trial(env, case, line, other, back)
    writer = env.clusters[WRITER]
    writer.snoop_hooks.insert(0, trial.hook)
    other_opcode = opcode if case == "replay" else Req.READ_SHARED
    first = env.clusters[READER].request(opcode, line)
    await env.cycles(SPACING)
    second = env.clusters[OTHER_READER].request(other_opcode, other)
    await env.wait_until(lambda: first.finished.is_set() and second.finished.is_set() and
                         all(txn.finished.is_set() for txn in trial.write_backs.values()), TRIAL_LIMIT,
                         f"{case} trial {number}: both reads and the write-backs")
    writer.snoop_hooks.remove(trial.hook)
    if trial.missed is not None or trial.busy is None:
        env.fail(f"{case} trial {number}: the busy port was not arranged ({trial.missed})")

    # The case must be the one we built
    crossing, busy = trial.crossing, trial.busy
    edge = crossing.cycle + SNOOP_CONTRACT
    expect_equal(env, f"{case} trial {number} crossing answer cycle", crossing.response_cycle, edge)
    if case in ("own_data", "alone"):
        opened = busy.last_beat_cycle - (BEATS_PER_LINE - 1)
        reached = (opened <= edge <= busy.last_beat_cycle) == (case == "own_data")
        shape = f"own snoop data of M on beats {opened} to {busy.last_beat_cycle}"
    else:
        reached = edge - 3 <= busy.response_cycle < edge
        shape = f"crossing answer of M in {busy.response_cycle}"
    if not reached:
        env.fail(f"{case} trial {number}: {shape}, which does not fit the case at the answer cycle {edge}")

    status = await env.regs.read(IRQ_STATUS)
    log = await env.regs.read(SNOOP_LOG)
    stimulus = (f"{opcode.name} of L by cluster {READER} snoops cluster {WRITER} in cycle {crossing.cycle}; "
                f"WriteBackFull of L sent in that cycle, answer 'I, no data' in {crossing.response_cycle} "
                f"(t + {SNOOP_CONTRACT}); {other_opcode.name} of M by cluster {OTHER_READER}, snoop in "
                f"{busy.cycle}, {shape}")
    seen = (f"L: {first.err.name} {first.state.name} data {'v1' if first.data == v1 else first.data is not None}; "
            f"M: {second.err.name} {second.state.name} data {'v2' if second.data == v2 else second.data is not None}; "
            f"IRQ_STATUS {status:#x}, SNOOP_LOG {log:#x}")
    env.log.info(f"{case} trial {number}: {stimulus}. Seen {seen}")
    good = first.err == Err.OKAY and first.data == v1 and second.err == Err.OKAY and second.data == v2 and \
        not status & IRQ_SNOOP_TIMEOUT and not log & LOG_VALID
    if not good:
        failures.append(f"{case} trial {number}: {stimulus}. Expected both reads OKAY with v1 and v2 and no "
                        f"timeout logged. Seen {seen}")
        env.deviation(failures[-1])

    # Grants, data and the write-backs against the model, both lines in
    # their own order. A round that timed out anyway is applied as late, so
    # that the model follows the lines into the next trials.
    model = env.model
    for cluster, txn, target in ((READER, first, line), (OTHER_READER, second, other)):
        late = (WRITER,) if txn.err == Err.NON_DATA else ()
        outcome = model.cluster_request(cluster, txn.opcode, target, late=late)
        expect_outcome(env, f"{case} trial {number} {txn.opcode.name} of {target:#x}", txn, outcome)
    for target, txn in trial.write_backs.items():
        outcome = model.cluster_request(WRITER, Req.WRITE_BACK_FULL, target)
        expect_outcome(env, f"{case} trial {number} write-back of {target:#x}", txn, outcome)
    env.check_copies_against_model([line, other])
    for agent in env.clusters:
        for target in (line, other):
            if agent.state(target) in (State.SC, State.UC):
                agent.silent_evict(target)
    return good


@cocotb.test()
async def test_crossing_edge_busy_port(dut):
    """A crossing answered on t + 24 keeps the contract, so its round must
    not time out and the reader must get the written-back line, also when
    the writer's own snoop data holds its data channel in that cycle
    (+case=own_data) or the port is replaying another crossing of the
    writer (+case=replay). With +case=alone the writer's answer to the
    other snoop is over long before t + 24."""
    case = cocotb.plusargs.get("case", "own_data")
    seeds = {"own_data": 611, "replay": 621, "alone": 681}
    if case not in seeds:
        raise ValueError(f"unknown case {case}")
    env = await start(dut, seed=seeds[case], watchdog=80_000)
    backs = {"own_data": OWN_DATA_STARTS, "replay": REPLAY_ANSWERS, "alone": ALONE_DELAYS}[case]
    failures = []
    number = 0
    for opcode in OPCODES:
        for back in backs:
            await run_trial(env, case, number, back, opcode, failures)
            number += 1
    env.log.info(f"{case}: {number} trials, {len(failures)} failed")
    await final_image(env)
