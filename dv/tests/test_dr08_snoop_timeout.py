"""Review finding DR-8: snoop contract timeout."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS
from lib.steps import cluster_step, expect_equal, final_image, shared_line, start
from model.encodings import Err, Req, Snp, State, tagged_line

LATE = 64
SNOOP_TIMEOUT = 24


@cocotb.test()
async def test_dr08_snoop_timeout(dut):
    """A stalled owner misses the snoop contract. The requester gets an
    error and no data, the late owner stays owner, and its dirty line is
    read correctly once it answers."""
    env = await start(dut, seed=68, watchdog=40_000)
    line = shared_line(190)
    env.watch_lines([line])
    v1 = tagged_line(0x21, 1, line)
    owner = env.clusters[1]
    await cluster_step(env, 1, Req.READ_UNIQUE, line, store=v1)

    # Only the first snoop stalls, and the cluster keeps UD until it answers
    stalled = []

    def hook(agent, snoop):
        if snoop.line != line or stalled:
            return None
        stalled.append(snoop)
        return SnoopPlan(delay=LATE, late=True, hold_state=True)

    owner.snoop_hooks = [hook]
    txn = await env.clusters[0].run_request(Req.READ_SHARED, line)
    expect_equal(env, "timed-out ReadShared", (txn.err, txn.state, txn.with_data),
                 (Err.NON_DATA, State.I, False))
    waited = txn.end_cycle - stalled[0].cycle
    if waited >= LATE:
        env.fail(f"the requester waited {waited} cycles for the stalled owner")
    expect_equal(env, "owner still holds its dirty line", owner.state(line), State.UD)
    expect_equal(env, "snoop timeout raised", await env.regs.read(IRQ_STATUS) & IRQ_SNOOP_TIMEOUT,
                 IRQ_SNOOP_TIMEOUT)

    # While the owner is late, a second reader gets an error or the owner's data
    second = await env.clusters[2].run_request(Req.READ_SHARED, line)
    if second.err == Err.OKAY:
        expect_equal(env, "second reader", (second.data == v1, second.state), (True, State.SC))
    else:
        expect_equal(env, "second reader error", (second.err, second.with_data), (Err.NON_DATA, False))

    # After the late answer the owner is still snooped and supplies v1
    await env.wait_until(lambda: stalled[0].response_cycle is not None, 200, "late answer")
    owner.snoop_hooks = []
    await env.cycles(8)
    expect_equal(env, "owner after its late SnpShared answer", owner.state(line), State.SD)
    start_cycle = env.cycle
    third = await env.clusters[3].run_request(Req.READ_SHARED, line)
    expect_equal(env, "reader after the late answer", (third.err, third.data == v1), (Err.OKAY, True))
    snooped = {cluster: Snp(snoop.opcode) for cluster, snoop in env.snoops_between(start_cycle, line=line)}
    expect_equal(env, "late owner snooped", snooped, {1: Snp.SHARED})
    env.model.set_copy(1, line, State.SD, v1)
    env.model.set_copy(2, line, env.clusters[2].state(line), env.clusters[2].data(line))
    env.model.set_copy(3, line, State.SC, v1)
    await env.regs.write(IRQ_STATUS, IRQ_SNOOP_TIMEOUT)
    await final_image(env)
