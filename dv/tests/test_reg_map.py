"""Register map of the hn build against the register file model."""

import cocotb

from lib.env import Env
from lib.register_checks import RegisterRun
from lib.registers import ID, LOCKED_WAYS

RANDOM_ACCESSES = 700


@cocotb.test()
async def test_reg_map(dut):
    """Reset values, access types, byte strobes, unmapped addresses, the
    table swap, and a reset that returns every register to its reset value,
    with an access in the first cycle after it."""
    env = Env(dut, seed=901, watchdog=60_000)
    sizes = {"slc_kib": int(cocotb.plusargs.get("slc_kib", 128)),
             "filter_entries": int(cocotb.plusargs.get("filter_entries", 4096))}
    await env.start()
    run = RegisterRun(env, env.seed, **sizes)
    await run.after_reset()
    await run.read_all("after reset")
    await run.check_holes()
    await run.random_accesses(RANDOM_ACCESSES)
    await run.read_all("after the random accesses")

    # Reset with every register changed, and an access in the first cycle after it
    await run.fill_writable()
    await env.reset()

    async def first_cycle():
        first = await run.apb.write(LOCKED_WAYS, 0xA5)
        if first.cycle != env.reset_cycle + 1 and first.cycle != env.reset_cycle + 2:
            env.fail(f"first-cycle write had its access phase in cycle {first.cycle}, reset at {env.reset_cycle}")
        check = await run.apb.read(LOCKED_WAYS)
        ident = await run.apb.read(ID)
        if first.error or check.error or check.data != 0xA5 or ident.data != 0x534C_4801:
            env.fail(f"APB access in the first cycle after reset: LOCKED_WAYS {check.data:#x}, ID {ident.data:#x}")
        await run.apb.write(LOCKED_WAYS, 0)

    await run.after_reset(first_cycle)
    await run.read_all("after a reset in mid-test")
    env.log.info(f"{run.checked} reads checked")
