"""A back-invalidation passes the dirty data of its round to the entry behind it."""

import cocotb

from lib.back_inval_pass import (PHASES, behind_back_invalidation, expect_initial, fill_value, run_chain,
                                 set_lines, start_no_fill)
from lib.steps import expect_equal, final_image
from model.encodings import Req, tagged_line


@cocotb.test()
async def test_back_inval_pass_dirty(dut):
    """Two kinds of trial. In the first, cluster 0 holds the eight lines of a
    filter set dirty, cluster 2 evicts V and cluster 3 reads V behind the
    back-invalidation, which gets cluster 0's data and passes it on, so
    nobody reads V from the SLC or DRAM. In the second, cluster 1 takes V
    with ReadUnique from DRAM and stores v1 before the back-invalidation
    snoops it. The back-invalidation took the DRAM line from cluster 1's
    entry, and its own dirty v1 must replace it, so cluster 3 gets v1 and the
    chain reads DRAM once."""
    env, reads = await start_no_fill(dut, seed=602)
    through = {False: 0, True: 0}
    for number, phase in enumerate(PHASES):
        for with_ahead in (False, True):
            base = 400 + 2 * number + int(with_ahead)
            victim = set_lines(base)[0]
            if with_ahead:
                newest = tagged_line(0x61, number, victim)
                _, ahead, reader, counts, back = await run_chain(
                    env, reads, base, phase, Req.READ_UNIQUE, newest, dirty_fill=False)
            else:
                newest = fill_value(base, victim)
                _, ahead, reader, counts, back = await run_chain(
                    env, reads, base, phase, None, None, dirty_fill=True)
            what = f"phase {phase}, {'with' if with_ahead else 'without'} an entry ahead"
            behind = behind_back_invalidation(reader, back)
            if with_ahead:
                expect_initial(env, f"{what}: cluster 1", ahead, victim)
                if reader.end_cycle < ahead.end_cycle:
                    # Serialized first, the reader read DRAM and passed the
                    # line to cluster 1's entry
                    expect_initial(env, f"{what}: cluster 3 ahead of cluster 1", reader, victim)
                else:
                    expect_equal(env, f"{what}: cluster 3 gets v1", reader.data == newest, True)
                counts.check(what, 1)
                if behind and back.cycle > ahead.compack_cycle:
                    through[True] += 1
            else:
                expect_equal(env, f"{what}: cluster 3 gets the dirty line", reader.data == newest, True)
                # A reader alone on V reads DRAM beside its snoop, and one
                # behind the back-invalidation takes the line
                counts.check(what, 0 if behind else 1)
                if behind:
                    through[False] += 1
            env.log.info(f"{what}: back-invalidation {back.cycle if back else None}, "
                         f"cluster 3 end {reader.end_cycle}")
    for with_ahead, count in through.items():
        if count == 0:
            env.fail(f"no trial {'with' if with_ahead else 'without'} an entry ahead read V behind "
                     "the back-invalidation")
    await final_image(env)
