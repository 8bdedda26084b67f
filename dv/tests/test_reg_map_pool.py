"""Register map of the pool build against the register file model."""

import cocotb

from lib.pool_env import PoolEnv
from lib.register_checks import RegisterRun

RANDOM_ACCESSES = 700


@cocotb.test()
async def test_reg_map_pool(dut):
    """Reset values, access types, byte strobes, unmapped addresses, the
    table swap and a reset in mid-test, in the pool build."""
    slc_kib = int(cocotb.plusargs.get("slc_kib", 128))
    env = PoolEnv(dut, seed=902, watchdog=60_000, slc_kib=slc_kib)
    await env.start()
    run = RegisterRun(env, env.seed, pool=True, slc_kib=slc_kib)
    await run.after_reset()
    await run.read_all("after reset")
    await run.check_holes()
    await run.random_accesses(RANDOM_ACCESSES)
    await run.read_all("after the random accesses")
    await run.fill_writable()
    await env.reset()
    await run.after_reset()
    await run.read_all("after a reset in mid-test")
    env.log.info(f"{run.checked} reads checked")
