"""Write-back crossings on the contract's last cycle while the data channel is busy."""

import cocotb

from lib.cluster_agent import SNOOP_CONTRACT, SnoopPlan
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS, SNOOP_LOG
from lib.steps import expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, State, tagged_line

# The second crossing needs its write-back beats buffered before its answer,
# so its snoop must come this many cycles before that answer or earlier.
WRITE_BACK_LEAD = 6


def second_plan(mode, first, snoop):
    """How the writer answers the second snoop, given the first one, or None
    when the two snoops are too far apart for the case."""
    if mode == "own data":
        # Beats on the pins from t + 23 to t + 26, so one is there in the
        # cycle of the crossing answer at t + 24 and the transfer is open
        delay = first.cycle + SNOOP_CONTRACT - 1 - snoop.cycle
        if 1 <= delay <= SNOOP_CONTRACT - 3:
            return SnoopPlan(delay=delay, exact=True)
        return None
    # A crossing answered at t + 22, so its replay is still running when the
    # edge crossing reaches the port
    delay = first.cycle + SNOOP_CONTRACT - 2 - snoop.cycle
    if WRITE_BACK_LEAD <= delay <= SNOOP_CONTRACT:
        return SnoopPlan(delay=delay, exact=True, write_back_first=True)
    return None


async def run_crossing_pairs(dut, seed, mode, cases):
    """Each case is (writer, first reader, second reader). The writer holds
    two dirty lines, and the readers send ReadUnique of one line each in the
    same cycle. The writer sends WriteBackFull of the line whose snoop comes
    first and answers it without data in cycle t + 24, the contract's last
    cycle. The other snoop is answered so that the port's data channel is
    busy in that cycle, with the writer's own snoop data or with the replay
    of a second crossing. Every answer is in time, so no round may time out
    and each reader must get the written-back line."""
    env = await start(dut, seed=seed, watchdog=60_000)
    env.track_model = False
    for index, (writer, *readers) in enumerate(cases):
        lines = [shared_line(2200 + 16 * seed + 2 * index), shared_line(2201 + 16 * seed + 2 * index)]
        values = {line: tagged_line(0x60 + writer, 1 + k, line) for k, line in enumerate(lines)}
        env.watch_lines(lines)
        owner = env.clusters[writer]
        for line in lines:
            txn = await owner.read_unique(line, store=values[line])
            expect_equal(env, f"case {index}: writer {writer} takes {line:#x}", (txn.err, owner.state(line)),
                         (Err.OKAY, State.UD))

        snoops = []
        refused = []

        def hook(agent, snoop, lines=lines):
            if snoop.line not in lines or len(snoops) == 2:
                return None
            snoops.append(snoop)
            if len(snoops) == 1:
                return SnoopPlan(delay=SNOOP_CONTRACT, exact=True, write_back_first=True)
            plan = second_plan(mode, snoops[0], snoop)
            if plan is None:
                refused.append(snoop.cycle - snoops[0].cycle)
            return plan

        owner.snoop_hooks = [hook]
        txns = [env.clusters[reader].request(Req.READ_UNIQUE, line) for reader, line in zip(readers, lines)]
        for txn in txns:
            await txn.finished.wait()
        owner.snoop_hooks = []

        what = f"case {index} ({mode}, writer {writer})"
        if len(snoops) != 2 or refused:
            env.fail(f"{what}: {len(snoops)} snoops seen, second {refused} cycles after the first, "
                     f"so the case was not reached")
        first, second = snoops
        edge = first.cycle + SNOOP_CONTRACT
        expect_equal(env, f"{what}: edge crossing answered at t + {SNOOP_CONTRACT}",
                     (first.response_cycle, first.answer.data), (edge, None))
        if mode == "own data":
            expect_equal(env, f"{what}: own snoop data on the pins around the edge",
                         (second.answer.data is not None, second.last_beat_cycle - 3 <= edge <= second.last_beat_cycle),
                         (True, True))
        else:
            expect_equal(env, f"{what}: second crossing answered two cycles ahead",
                         (second.answer.data, second.response_cycle), (None, edge - 2))

        for reader, line, txn in zip(readers, lines, txns):
            expect_equal(env, f"{what}: ReadUnique of {line:#x} by cluster {reader}",
                         (txn.err, txn.state, txn.with_data, txn.data == values[line]),
                         (Err.OKAY, State.UD, True, True))
        expect_equal(env, f"{what}: snoop timeout", await env.regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT, 0)
        expect_equal(env, f"{what}: SNOOP_LOG", await env.regs.read(SNOOP_LOG), 0)

        crossed = [first.line] if mode == "own data" else lines
        for line in crossed:
            write_backs = [txn for txn in owner.history if txn.opcode == Req.WRITE_BACK_FULL and txn.line == line]
            if not write_backs:
                env.fail(f"{what}: no write-back of {line:#x}")
            await write_backs[-1].finished.wait()
            expect_equal(env, f"{what}: write-back of {line:#x}", write_backs[-1].err, Err.OKAY)
        await env.cycles(16)
    await final_image(env)


@cocotb.test()
async def test_crossing_beside_snoop_data(dut):
    """The edge crossing meets the writer's own snoop data transfer, whose
    beats are on the pins from one cycle before the crossing answer to two
    after it."""
    await run_crossing_pairs(dut, 271, "own data", [(2, 0, 1), (0, 3, 1), (1, 2, 3), (3, 0, 2)])
