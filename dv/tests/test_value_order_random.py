"""Random traffic of every kind on a few crowded sets, checked for per-line coherence order."""

import random
from collections import Counter

import cocotb

from lib.setstress import FILTER_SETS
from lib.steps import final_image, shared_line, start
from lib.value_order import EngineCommands, HomeValues, OrderIo, OrderTraffic, Stall, read_home
from model.encodings import NUM_CLUSTERS, NUM_IO_PORTS, Err

ROUNDS = 6
ROUND_CYCLES = 7_000
LATE_SHARE = 0.4
SHARED_REGION = 0

# Three consecutive lines a row, so that engine ranges cover several of
# them, and rows one filter set apart, so that each column shares a filter
# set and an SLC set. The first column overfills both.
COLUMNS = 3
ROWS = (10, 5, 5)
IO_ROWS = 2
BASE = 600


def grid():
    """Cluster lines by row, and the lines only the AXI ports use."""
    rows = [[shared_line(BASE + FILTER_SETS * row + column) for column in range(COLUMNS) if row < ROWS[column]]
            for row in range(max(ROWS))]
    io_rows = [[shared_line(BASE + FILTER_SETS * (max(ROWS) + row) + column) for column in range(COLUMNS)]
               for row in range(IO_ROWS)]
    return rows, io_rows


@cocotb.test()
async def test_value_order_random(dut):
    """The four clusters send every request class, stores and silent drops
    in between, on 20 lines of three filter and SLC sets. The AXI ports read
    them snoopable and non-snoopable and write them snoopable, and read and
    write six more lines of the same sets both ways. The engine runs
    line-range cleans and invalidates and SLC walks at random times. In
    every other round one cluster answers a share of its snoops late. Every
    read of every observer goes through the scoreboard, which knows where
    the specification drops a dirty copy: a late answer, a MakeInvalid and
    an engine invalidate. The line's value is then what the home holds, and
    from there on it must not go back. Every round ends with a
    non-snoopable read of each cluster line, and the test with the final
    image."""
    env = await start(dut, seed=2701, watchdog=ROUNDS * ROUND_CYCLES + 150_000)
    env.track_model = False
    rng = random.Random(env.seed)
    rows, io_rows = grid()
    cluster_lines = [line for row in rows for line in row]
    io_lines = [line for row in io_rows for line in row]
    env.watch_lines(cluster_lines + io_lines)

    values = HomeValues(env)
    engine = EngineCommands(env, values, rows + io_rows, SHARED_REGION, env.seed + 5)
    breaking = [None]
    errors = Counter()

    def answered(cluster, txn):
        if txn.err == Err.OKAY:
            return
        errors[txn.err.name] += 1
        if breaking[0] is None or txn.err != Err.NON_DATA:
            env.fail(f"cluster {cluster} {txn.opcode.name} of {txn.line:#x} answered {txn.err.name} "
                     f"{'with every snoop contract kept' if breaking[0] is None else 'in a round with late answers'}")
    env.response_listeners.append(answered)

    sent = Counter()
    io_done = Counter()
    stalls = []
    for round_index in range(ROUNDS):
        breaker = (env.seed + round_index // 2) % NUM_CLUSTERS if round_index % 2 else None
        breaking[0] = breaker
        stall = None
        if breaker is not None:
            stall = Stall(env, env.clusters[breaker], LATE_SHARE, env.seed * 31 + round_index)
            stall.start()
            stalls.append(stall)
        seed = env.seed * 100 + round_index * 10
        end = env.cycle + ROUND_CYCLES
        clusters = [OrderTraffic(env, cluster, cluster_lines, values, seed + cluster,
                                 stall=stall if cluster == breaker else None, workers=2, gap=(0, 10))
                    for cluster in range(NUM_CLUSTERS)]
        ports = [OrderIo(env, port, cluster_lines, io_lines, values, seed + 4 + port, workers=2)
                 for port in range(NUM_IO_PORTS)]
        for port in ports:
            port.errors_allowed = breaker is not None
        tasks = [cocotb.start_soon(traffic.run(end)) for traffic in clusters + ports]
        tasks.append(cocotb.start_soon(engine.run(end, invalidate=breaker is None,
                                                  errors_allowed=breaker is not None)))
        for task in tasks:
            await task
        if stall is not None:
            await stall.stop()
        await env.quiesce(limit=20_000)
        breaking[0] = None
        for traffic in clusters:
            sent.update(traffic.sent)
        for port in ports:
            io_done.update(port.done)

        # The home's copy of every cluster line, which must not have gone back
        for line in cluster_lines:
            await read_home(env, rng.randrange(NUM_IO_PORTS), line)
        env.log.info(f"round {round_index}: late cluster {breaker}, drops {dict(values.drops)}, "
                     f"errors {dict(errors)}, {env.scoreboard.reads} checked reads")

    back = sum(1 for _, snoop in env.snoops if snoop.snoop_id & 1)
    late = sum(stall.late for stall in stalls)
    env.log.info(f"cluster requests {dict((opcode.name, count) for opcode, count in sent.items())}")
    env.log.info(f"AXI accesses {dict(io_done)}, engine commands {dict(engine.done)} with {engine.errors} "
                 f"failed line operations, {late} late answers, {back} back-invalidation snoops")
    env.log.info(f"dirty copies dropped {dict(values.drops)}, {env.scoreboard.writes} writes, "
                 f"{env.scoreboard.reads} checked reads")
    if not values.drops["late answer"] or not values.drops["MakeInvalid"]:
        env.fail(f"too few dropped dirty copies: {dict(values.drops)}")
    if not errors["NON_DATA"] or not back:
        env.fail(f"no timed-out request ({dict(errors)}) or no back-invalidation ({back})")
    if len(engine.done) < 6 or min(sent.values()) < 5 or len(sent) < 12:
        env.fail(f"too little traffic: {dict((opcode.name, count) for opcode, count in sent.items())}, "
                 f"engine {dict(engine.done)}")
    await final_image(env, rng=rng)
