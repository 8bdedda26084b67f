"""Slot and frame parity in STATUS."""

import cocotb

from lib.registers import STATUS
from lib.steps import start
from model.encodings import FRAME_CYCLES, NUM_SLOTS, SLOT_CYCLES

FRAMES = 5
PARITY = 1 << 16


def fields(status):
    return (status >> 8) & 0x1F, (status >> 16) & 1


@cocotb.test()
async def test_schedule_status(dut):
    """STATUS.current_slot moves on every 8 cycles and the frame parity is 0
    in the first frame after reset and toggles at every wrap from slot 31
    to slot 0, and nowhere else."""
    env = await start(dut, seed=317, watchdog=20_000)
    regs = env.regs

    # Poll STATUS back to back, so that every slot is seen
    samples = []
    end = env.cycle + FRAMES * FRAME_CYCLES
    while env.cycle < end:
        before = env.cycle
        status = await regs.read(STATUS)
        samples.append((before, env.cycle, *fields(status)))
    spacing = max(after - before for before, after, _, _ in samples)
    if spacing >= SLOT_CYCLES:
        env.fail(f"STATUS reads took {spacing} cycles, too slow to see every slot")

    # Slots only move forward, one at a time, and parity changes exactly at a wrap
    wraps = 0
    for (_, _, slot, parity), (_, _, next_slot, next_parity) in zip(samples, samples[1:]):
        step = (next_slot - slot) % NUM_SLOTS
        if step > 1:
            env.fail(f"STATUS jumped from slot {slot} to slot {next_slot}")
        wrapped = step == 1 and next_slot == 0
        wraps += wrapped
        if next_parity != (parity ^ wrapped):
            env.fail(f"frame parity went from {parity} to {next_parity} between slots {slot} and {next_slot}")
    if wraps < FRAMES - 1:
        env.fail(f"only {wraps} frame boundaries seen in {FRAMES} frames")

    # The first frame starts at reset, so the frames before the first sample
    # follow from its slot and cycle
    first_cycle, _, first_slot, first_parity = samples[0]
    frames_before = round((first_cycle - env.reset_cycle - first_slot * SLOT_CYCLES) / FRAME_CYCLES)
    if first_parity != frames_before % 2:
        env.fail(f"frame parity {first_parity} in slot {first_slot}, cycle {first_cycle - env.reset_cycle} "
                 f"after reset, which is frame {frames_before}")
    env.log.info(f"{len(samples)} STATUS reads over {wraps} frame boundaries, frame {frames_before} at the "
                 f"first read")
    env.finish()
