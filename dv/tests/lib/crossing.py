"""Write-backs that cross a snoop, or wait in their port's buffer while other requests run."""

import cocotb

from model.encodings import Req

from .cluster_agent import SnoopPlan
from .steps import cluster_step


async def crossed_request(env, owner_index, reader_index, opcode, line, write_back_after, answer_after):
    """The reader's request snoops the owner, which keeps its state, sends
    WriteBackFull write_back_after cycles after the snoop and answers
    answer_after cycles after it. Returns the reader's transaction and
    model outcome, the snoop and the write-back."""
    owner = env.clusters[owner_index]
    crossing = {}

    async def send_write_back():
        await env.cycles(write_back_after)
        crossing["write_back"] = owner.request(Req.WRITE_BACK_FULL, line)

    def hook(agent, snoop):
        if snoop.line != line or snoop.snoop_id & 1:
            return None
        crossing["snoop"] = snoop
        cocotb.start_soon(send_write_back())
        return SnoopPlan(delay=answer_after, hold_state=True)

    owner.snoop_hooks.insert(0, hook)
    txn, outcome = await cluster_step(env, reader_index, opcode, line)
    owner.snoop_hooks.remove(hook)
    return txn, outcome, crossing["snoop"], crossing["write_back"]


async def hold_write_back(env, cluster, line, blocker_line):
    """The cluster has given the home one data credit, now used. A ReadShared
    of blocker_line waits at the head of its admission queue for a data
    credit, and the write-back of line waits behind it with its data in
    the port buffer."""
    agent = env.clusters[cluster]
    blocker = agent.request(Req.READ_SHARED, blocker_line)
    write_back = agent.request(Req.WRITE_BACK_FULL, line)
    await env.wait_until(lambda: write_back.data_done_cycle is not None, 200, "write-back data sent")
    await env.cycles(40)
    if write_back.answered.is_set() or blocker.answered.is_set():
        env.fail("held requests were answered without credits")
    return blocker, write_back


async def release_held(env, cluster, blocker, write_back, blocker_line, line):
    """Give the credits back and apply both requests to the model in order."""
    agent = env.clusters[cluster]
    agent.give_credits(response=1, data=1)
    await blocker.finished.wait()
    await write_back.finished.wait()
    env.model.cluster_request(cluster, Req.READ_SHARED, blocker_line)
    env.model.cluster_request(cluster, Req.WRITE_BACK_FULL, line)
    env.check_copies_against_model([line, blocker_line])
