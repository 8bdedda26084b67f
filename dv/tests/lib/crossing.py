"""Keep a write-back in its port's buffer while other requests run."""

from model.encodings import Req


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
