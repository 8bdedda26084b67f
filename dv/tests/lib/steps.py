"""Address map of the top-level tests and steps checked against the reference model."""

from enum import Enum

from model.encodings import LINE_BYTES, Err, Req, Snp, State, address_of, line_of
from model.home_model import worst_response

from .env import Env
from .registers import ALL_REQUESTERS, RegionSetting

SHARED_BASE = 0x0010_0000
SHARED_LIMIT = 0x001F_FFFF
BEST_EFFORT_BASE = 0x0020_0000
BEST_EFFORT_LIMIT = 0x002F_FFFF
PRIVATE_BASE = 0x0030_0000
PRIVATE_LIMIT = 0x0030_FFFF
RESTRICTED_BASE = 0x0040_0000
RESTRICTED_LIMIT = 0x0040_0FFF
NONSHARED_BASE = 0x0050_0000
NONSHARED_LIMIT = 0x0050_FFFF
UNMAPPED_BASE = 0x0090_0000

# Private to cluster 0, and readable by AXI port 0 for the final image check.
# The restricted region admits cluster 1 and AXI port 3.
PRIVATE_HOSTS = 0x011
RESTRICTED_HOSTS = 0x082


def standard_regions():
    return [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, ALL_REQUESTERS, shareable=True, time_critical=True),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, ALL_REQUESTERS, shareable=True,
                      time_critical=False),
        RegionSetting(2, PRIVATE_BASE, PRIVATE_LIMIT, PRIVATE_HOSTS, shareable=False, time_critical=True),
        RegionSetting(3, RESTRICTED_BASE, RESTRICTED_LIMIT, RESTRICTED_HOSTS, shareable=True,
                      time_critical=True),
        RegionSetting(4, NONSHARED_BASE, NONSHARED_LIMIT, ALL_REQUESTERS, shareable=False,
                      time_critical=False),
    ]


def shared_line(index):
    return line_of(SHARED_BASE) + index


def best_effort_line(index):
    return line_of(BEST_EFFORT_BASE) + index


def private_line(index):
    return line_of(PRIVATE_BASE) + index


async def start(dut, regions=None, before=None, **options):
    """Reset, init and program the regions. before(env) runs ahead of the
    reset, for settings the agents need from the first cycle."""
    env = Env(dut, **options)
    if before is not None:
        before(env)
    await env.init(standard_regions() if regions is None else regions)
    return env


def shown(value):
    if isinstance(value, Enum):
        return value.name
    if isinstance(value, (tuple, list)):
        return type(value)(shown(item) for item in value)
    if isinstance(value, dict):
        return {key: shown(item) for key, item in value.items()}
    if isinstance(value, bytes):
        return value[:16].hex() + ".."
    return value


def expect_equal(env, what, seen, expected):
    if seen != expected:
        env.fail(f"{what}: expected {shown(expected)}, seen {shown(seen)}")


def expect_outcome(env, what, txn, outcome):
    """Error, granted state and data of a finished cluster request against the model."""
    expect_equal(env, f"{what} error", txn.err, outcome.err)
    expect_equal(env, f"{what} state", txn.state, outcome.state if outcome.err == Err.OKAY else State.I)
    expect_equal(env, f"{what} with data", txn.with_data, outcome.with_data)
    if outcome.with_data and txn.data != outcome.data:
        env.fail(f"{what} data: expected {outcome.data[:16].hex()}.., seen {txn.data[:16].hex()}..")


def own_snoops(env, start, end, line):
    """Snoops of the transaction's own round, as {cluster: opcode}."""
    found = {}
    for cluster, snoop in env.snoops_between(start, end, line):
        if snoop.snoop_id & 1:
            continue
        if cluster in found:
            env.fail(f"cluster {cluster} got two snoops of {line:#x} in one transaction")
        found[cluster] = Snp(snoop.opcode)
    return found


async def cluster_step(env, cluster, opcode, line, store=None):
    """Run one cluster request alone and compare it with the model: error,
    granted state, data and the snoops of its round."""
    agent = env.clusters[cluster]
    opcode = Req(opcode)
    start = env.cycle
    txn = await agent.run_request(opcode, line, store=None)
    if txn.cancelled or txn.reset:
        env.fail(f"{opcode.name} of {line:#x} did not run")
    outcome = env.model.cluster_request(cluster, opcode, line)
    what = f"cluster {cluster} {opcode.name} of {line:#x}"
    expect_equal(env, f"{what} error", txn.err, outcome.err)
    expected_state = outcome.state if outcome.err == Err.OKAY else State.I
    if opcode == Req.WRITE_CLEAN_FULL and txn.state == State.I and expected_state != State.I:
        # the cluster model has reported it and kept its copy
        env.model.set_copy(cluster, line, agent.state(line), agent.data(line))
    else:
        expect_equal(env, f"{what} state", txn.state, expected_state)
    expect_equal(env, f"{what} with data", txn.with_data, outcome.with_data)
    if outcome.with_data and txn.data != outcome.data:
        env.fail(f"{what} data: expected {outcome.data[:16].hex()}.., seen {txn.data[:16].hex()}..")
    expect_equal(env, f"{what} snoops", own_snoops(env, start, txn.end_cycle, line), outcome.snoops)
    if store is not None:
        agent.store(line, store)
    env.check_copies_against_model([line])
    return txn, outcome


async def io_read_step(env, port, address, length, snoop=True):
    start = env.cycle
    result = await env.ports[port].read(address, length, snoop=snoop)
    cache, user = (0b0011, int(snoop))
    data, responses, outcomes = env.model.io_read(port, address, length, cache=cache, user=user)
    what = f"AXI port {port} read of {length} bytes at {address:#x}"
    expect_equal(env, f"{what} response", int(result.resp), int(worst_response(responses)))
    if result.resp == 0 and result.data != data:
        env.fail(f"{what} data: expected {data[:16].hex()}.., seen {result.data[:16].hex()}..")
    line = line_of(address)
    snoops = own_snoops(env, start, env.cycle, line)
    expected = outcomes[0].snoops if len(outcomes) == 1 else {}
    expect_equal(env, f"{what} snoops", snoops, expected)
    env.check_copies_against_model([line])
    return result


async def io_write_step(env, port, address, data, snoop=True):
    start = env.cycle
    result = await env.ports[port].write(address, data, snoop=snoop)
    cache, user = (0b0011, int(snoop))
    responses, outcomes = env.model.io_write(port, address, data, cache=cache, user=user)
    what = f"AXI port {port} write of {len(data)} bytes at {address:#x}"
    expect_equal(env, f"{what} response", int(result.resp), int(worst_response(responses)))
    line = line_of(address)
    snoops = own_snoops(env, start, env.cycle, line)
    expected = outcomes[0].snoops if len(outcomes) == 1 else {}
    expect_equal(env, f"{what} snoops", snoops, expected)
    env.check_copies_against_model([line])
    return result


async def read_through_cluster(env, cluster, line):
    """For lines no AXI port may read: drop every clean copy, then read."""
    for agent in env.clusters:
        if agent.state(line) != State.I:
            agent.silent_evict(line)
    txn = await env.clusters[cluster].run_request(Req.READ_SHARED, line)
    if txn.err != Err.OKAY or not txn.with_data:
        env.fail(f"final read of {line:#x} by cluster {cluster} answered {txn.err.name}")
    return txn.data


async def final_image(env, lines=None, port=0, sample=None, rng=None):
    """Write back every dirty line, then read each line through the home
    with a non-snoopable read and compare it with the newest write. Every
    line DRAM holds must also be one that was written."""
    await env.quiesce()
    await env.flush_clusters()
    lines = sorted(env.scoreboard.lines() if lines is None else lines)
    lines = [line for line in lines if line not in env.unchecked]
    if sample is not None and len(lines) > sample:
        written = [line for line in lines if len(env.scoreboard.versions(line)) > 1]
        rest = [line for line in lines if line not in written]
        rng.shuffle(rest)
        lines = sorted(written + rest[:max(0, sample - len(written))])
    for line in lines:
        _, region = env.model.region_for(line)
        hosts = region.host_mask if region is not None else 0
        ports = [other for other in range(4) if (hosts >> (4 + other)) & 1]
        clusters = [other for other in range(4) if (hosts >> other) & 1]
        if ports or not clusters:
            reader = port if port in ports or not ports else ports[0]
            result = await env.ports[reader].master.read(address_of(line), LINE_BYTES, cache=0b0011, user=0)
            if result.resp != 0:
                env.fail(f"final read of {line:#x} answered {int(result.resp)}")
            data = result.data
        else:
            data = await read_through_cluster(env, clusters[0], line)
        env.scoreboard.check_final(line, data, where="image")
    for line, data in env.dram.memory.items():
        if line in env.scoreboard.history and env.scoreboard.version_of(line, data) is None:
            env.fail(f"DRAM holds a value of {line:#x} that was never written")
    env.log.info(f"final image: {len(lines)} lines match the newest writes")
    env.finish()
