"""Pipeline model case LP-2: a request admitted in the cycle its line is freed."""

import cocotb

from lib.cluster_agent import COMPACK_CONTRACT
from lib.steps import expect_equal, expect_outcome, final_image, own_snoops, shared_line, start
from model.encodings import Req

COMPACK_DELAYS = range(1, COMPACK_CONTRACT + 1)
SEND_OFFSETS = range(0, 8)
TRIAL_LIMIT = 800


async def trial(env, number, compack_delay, send_offset):
    """The first reader delays its CompAck, which frees the line, and the
    second reader's request goes out a few cycles after the first one's
    last data beat, so that over the trials its admission falls before, in
    and after the cycle the line is freed."""
    line = shared_line(800 + number)
    env.watch_lines([line])
    first_index, second_index = number % 4, (number + 1 + number // 4) % 4
    if second_index == first_index:
        second_index = (second_index + 1) % 4
    first, second = env.clusters[first_index], env.clusters[second_index]
    opcode = Req.READ_UNIQUE if number % 3 == 2 else Req.READ_SHARED

    first.compack_hook = lambda agent, txn: compack_delay if txn.line == line else None
    early = first.request(Req.READ_SHARED, line)
    await env.wait_until(lambda: early.end_cycle is not None, TRIAL_LIMIT, "the first read's data")
    await env.cycles(max(0, early.end_cycle + send_offset - env.cycle))
    late = second.request(opcode, line)
    await env.wait_until(lambda: early.finished.is_set() and late.finished.is_set(), TRIAL_LIMIT,
                         f"trial {number}: the second read with CompAck delay {compack_delay} and offset {send_offset}")
    first.compack_hook = None

    for cluster, request, txn in ((first_index, Req.READ_SHARED, early), (second_index, opcode, late)):
        outcome = env.model.cluster_request(cluster, request, line)
        what = f"trial {number} cluster {cluster} {request.name} of {line:#x}"
        expect_outcome(env, what, txn, outcome)
        expect_equal(env, f"{what} snoops", own_snoops(env, txn.issue_cycle, txn.end_cycle, line), outcome.snoops)
    expect_equal(env, f"trial {number} second snoop after the CompAck",
                 all(snoop.cycle > early.compack_cycle for _, snoop in env.snoops_between(late.issue_cycle, None, line)),
                 True)
    env.check_copies_against_model([line])
    return late.end_cycle - early.compack_cycle


@cocotb.test()
async def test_lp2_admit_as_line_frees(dut):
    """A read is admitted around the cycle the read ahead of it on the same
    line is freed by its CompAck. Every pair of CompAck delay and send
    offset is tried, which moves the admission over a whole slot on each
    side of the freeing cycle. The pins do not show the admission cycle
    itself, so the test cannot tell which trial hit it. Every second read
    must complete with the model's result, and none may be snooped before
    the first read's CompAck."""
    env = await start(dut, seed=112, watchdog=200_000)
    gaps = []
    number = 0
    for compack_delay in COMPACK_DELAYS:
        for send_offset in SEND_OFFSETS:
            gaps.append(await trial(env, number, compack_delay, send_offset))
            number += 1
    env.log.info(f"{number} trials, second read done {min(gaps)} to {max(gaps)} cycles after the first CompAck")
    await final_image(env)
