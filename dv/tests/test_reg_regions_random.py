"""Random region tables against the match rule of the specification."""

import random

import cocotb

from lib.apb_access import ApbPins
from lib.axi_bursts import BurstPort
from lib.env import Env
from model.axi_burst import INCR, Burst
from model.encodings import AxiResp, Err, Req, line_of
from test_reg_regions import GRANULE, HIGH_BASE, LOW_BASE, program


def expected_error(table, requester, address):
    """Lowest-numbered enabled region with base <= addr[39:12] <= limit, then its host mask."""
    granule = address >> 12
    for index in sorted(table):
        enable, base, limit, hosts = table[index]
        if enable and base <= granule <= limit:
            return Err.OKAY if (hosts >> requester) & 1 else Err.NON_DATA
    return Err.DECODE


@cocotb.test()
async def test_reg_regions_random(dut):
    """Random region tables over a window of 64 granules, rewritten between
    rounds of random probes from clusters and AXI ports."""
    env = Env(dut, seed=1031, watchdog=150_000)
    rng = random.Random(env.seed)
    await env.init()
    apb = ApbPins(env, env.seed)
    env.track_model = False
    drivers = [BurstPort(env, port) for port in env.ports]
    window = rng.choice([LOW_BASE, HIGH_BASE, 0xFF_FFF0_0000 - 64 * GRANULE])
    first_granule = window >> 12
    table = {}
    counts = {}
    for round_index in range(int(cocotb.plusargs.get("rounds", 24))):
        for _ in range(rng.randint(1, 3)):
            index = rng.randrange(16)
            base = first_granule + rng.randrange(64)
            limit = base + rng.randrange(-2, 24)
            hosts = rng.getrandbits(9) | rng.choice([0, 0x1FF])
            enable = rng.random() < 0.8
            table[index] = (enable, base, limit, hosts)
            await program(apb, index, base << 12, (limit << 12) & ((1 << 40) - 1), hosts, enable)
        for _ in range(8):
            address = (first_granule << 12) + rng.randrange(-2, 66) * GRANULE + 64 * rng.randrange(64)
            requester = rng.randrange(8)
            expected = expected_error(table, requester, address)
            counts[expected.name] = counts.get(expected.name, 0) + 1
            if requester < 4:
                line = line_of(address)
                txn = await env.clusters[requester].run_request(Req.READ_SHARED, line)
                if txn.err != expected:
                    env.fail(f"round {round_index}: cluster {requester} read of {address:#x} answered "
                             f"{txn.err.name}, expected {expected.name}, table {table}")
                if txn.err == Err.OKAY:
                    env.clusters[requester].silent_evict(line)
            else:
                wanted = {Err.OKAY: AxiResp.OKAY, Err.NON_DATA: AxiResp.SLVERR, Err.DECODE: AxiResp.DECERR}[expected]
                record = await drivers[requester - 4].read(Burst(address, 4, 4, INCR))
                if record.responses != [int(wanted)] * 4:
                    env.fail(f"round {round_index}: AXI port {requester - 4} read of {address:#x} answered "
                             f"{record.responses}, expected {int(wanted)}, table {table}")
    env.log.info(f"probes by expected answer: {counts}")
    if len(counts) < 3:
        env.fail(f"the random tables gave only {sorted(counts)} answers")
    env.finish()
