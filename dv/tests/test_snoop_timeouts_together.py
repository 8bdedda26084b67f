"""Snoop rounds that time out in the same cycle."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS, LOG_OVERFLOW, LOG_VALID, SNOOP_LOG, SNOOP_TIMEOUT
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, State, tagged_line

OWNER = 1
READERS = (0, 2, 3)
LONG_CONTRACT = 200
SHORT_CONTRACT = 8
# Cycles after the last snoop before the contract is lowered, so that every
# open round is already past the short contract
SETTLE = 30
LATE = 300


@cocotb.test()
async def test_snoop_timeouts_together(dut):
    """Cluster 1 holds three lines dirty and stalls every snoop of them.
    Clusters 0, 2 and 3 each read one of the lines under a long contract,
    and once the three rounds are open software lowers SNOOP_TIMEOUT below
    their age, so the three rounds time out in one cycle. Each reader gets
    an error without data, the snoop log holds a timeout of cluster 1 with
    overflow set by the other two, and the lines are read correctly once
    the late answers are in."""
    env = await start(dut, seed=651, watchdog=40_000)
    await env.regs.write(SNOOP_TIMEOUT, LONG_CONTRACT)
    lines = [shared_line(7300 + index) for index in range(len(READERS))]
    env.watch_lines(lines)
    owner = env.clusters[OWNER]
    values = {line: tagged_line(0x31, index, line) for index, line in enumerate(lines)}
    for line in lines:
        await cluster_step(env, OWNER, Req.READ_UNIQUE, line, store=values[line])

    stalled = []

    def hook(agent, snoop):
        if snoop.line not in lines:
            return None
        stalled.append(snoop)
        return SnoopPlan(delay=LATE, late=True, hold_state=True)

    owner.snoop_hooks = [hook]
    txns = [env.clusters[reader].request(Req.READ_SHARED, line) for reader, line in zip(READERS, lines)]
    await env.wait_until(lambda: len(stalled) == len(lines), 400, "a snoop of every line")
    await env.cycles(SETTLE)
    if any(txn.answered.is_set() for txn in txns):
        env.fail("a read was answered before the contract was lowered")
    await env.regs.write(SNOOP_TIMEOUT, SHORT_CONTRACT)
    for txn in txns:
        await txn.finished.wait()
        expect_equal(env, f"timed-out ReadShared of {txn.line:#x}", (txn.err, txn.state, txn.with_data),
                     (Err.NON_DATA, State.I, False))

    status = await env.regs.read(IRQ_STATUS)
    expect_equal(env, "snoop timeout raised", status & IRQ_SNOOP_TIMEOUT, IRQ_SNOOP_TIMEOUT)
    snoop_log = await env.regs.read(SNOOP_LOG)
    expect_equal(env, "SNOOP_LOG valid and overflowed, late cluster 1",
                 (snoop_log & (LOG_VALID | LOG_OVERFLOW), (snoop_log >> 4) & 0xF),
                 (LOG_VALID | LOG_OVERFLOW, 1 << OWNER))
    for line in lines:
        expect_equal(env, f"owner still holds {line:#x} dirty", owner.state(line), State.UD)

    # The late answers end the quarantine, and the owner then supplies its data
    await env.wait_until(lambda: all(snoop.response_cycle is not None for snoop in stalled), LATE + 100,
                         "late answers")
    owner.snoop_hooks = []
    await env.cycles(8)
    await env.regs.write(SNOOP_TIMEOUT, 24)
    for reader, line in zip(READERS, lines):
        expect_equal(env, f"owner after its late answer for {line:#x}", owner.state(line), State.SD)
        txn = await env.clusters[reader].run_request(Req.READ_SHARED, line)
        expect_equal(env, f"read of {line:#x} after the late answer", (txn.err, txn.data == values[line]),
                     (Err.OKAY, True))
        env.model.set_copy(OWNER, line, State.SD, values[line])
        env.model.set_copy(reader, line, txn.state, values[line])
    await env.regs.write(IRQ_STATUS, IRQ_SNOOP_TIMEOUT)
    await final_image(env)
