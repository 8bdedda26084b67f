"""Bursts that break the AXI4 rules behind a long burst of the same ID, on the hn build."""

import cocotb

from lib.axi_bursts import PortWatch, attach, check_read_with_model, check_write_with_model, commit_write, \
    fill_beats, model_read, model_write
from lib.steps import final_image, shared_line, start
from model.axi_burst import FIXED, INCR, WRAP, Burst
from model.encodings import AxiResp, address_of

WATCHDOG = 60_000
PAGE_LINES = 64
LONG_ID = 5
OTHER_ID = 9


def page_line(page, index=0):
    return shared_line(PAGE_LINES * page + index)


def refused_bursts(page):
    """One burst for each AXI4 rule, on lines of the page of the long
    burst, so that a refused write taken by mistake would show."""
    last = address_of(page_line(page, PAGE_LINES - 1))
    middle = address_of(page_line(page, 20))
    return [
        Burst(last + 0x20, 8, 4, INCR),
        Burst(middle, 3, 4, WRAP),
        Burst(middle + 0x44, 4, 3, WRAP),
        Burst(middle + 0x80, 17, 4, FIXED),
        Burst(middle + 0xC0, 2, 5, INCR),
        Burst(middle + 0x100, 2, 4, 3),
    ]


def pin_burst(watch, record):
    return next(item for item in watch.bursts if item.kind == record.kind and item.ident == record.ident
                and item.burst == record.burst)


@cocotb.test()
async def test_axi_refused_write_behind_long(dut):
    """A 256-beat write, then on its ID a burst that breaks the AXI4 rules
    and a short legal write. The refused burst has all its beats taken
    while the long write still has pieces in the tracker, so it is done
    with nothing to send, and its SLVERR must wait for the long write's B.
    B order on the ID, the responses and the final image are checked
    against the model. Every rule is tried on each port."""
    env = await start(dut, seed=361, watchdog=WATCHDOG)
    drivers = attach(env)
    written = []
    for index in range(len(refused_bursts(0))):
        port = index % 4
        driver = drivers[port]
        watch = PortWatch(env, port)
        page = 40 + index
        refused = refused_bursts(page)[index]
        long = Burst(address_of(page_line(page)), 256, 4, INCR)
        short = Burst(address_of(page_line(page, 5)) + 0x18, 3, 3, INCR)
        entries = [(long, fill_beats(long, 400 + index)),
                   (refused, [(bytes([0xA0 + index] * 16), 0xFFFF)] * refused.beats),
                   (short, fill_beats(short, 500 + index))]
        records = [(await driver.start_write(burst, beats, LONG_ID), beats) for burst, beats in entries]
        for record, _ in records:
            await record.done.wait()
            if record.cut:
                env.fail(f"{driver.name} {record} was cut")
        watch.stop()

        for record, beats in records:
            expected = model_write(env, port, record.burst, beats)
            check_write_with_model(env, record, expected)
            commit_write(env, driver.name, record.burst, beats, expected)

        pins = [pin_burst(watch, record) for record, _ in records]
        ends = [pin.end for pin in pins]
        if ends != sorted(ends) or len(set(ends)) != len(ends):
            env.fail(f"{driver.name}: B on ID {LONG_ID} in cycles {ends}, not in AW order")
        if pins[1].w_cycles[-1] >= pins[0].end:
            env.fail(f"{driver.name}: the last beat of {refused} came in cycle {pins[1].w_cycles[-1]}, after the "
                     f"long write's B in cycle {pins[0].end}, so it never waited for it")
        env.log.info(f"{driver.name}: {refused.fault()}: beats in by cycle {pins[1].w_cycles[-1]}, B in cycle "
                     f"{pins[1].end} after the long write's B in cycle {pins[0].end}")
        written += long.lines() + refused.lines()
    await final_image(env, lines=sorted(set(written)))


@cocotb.test()
async def test_axi_refused_read_behind_long(dut):
    """A 256-beat read, then on its ID a burst that breaks the AXI4 rules
    and a short legal read, and a short read on another ID. The refused
    read gets SLVERR with zero data on every beat, and its beats come only
    after the last beat of the long read, while the read on the other ID
    is answered before the long read ends. Every beat is checked against
    the model. Every rule is tried on each port."""
    env = await start(dut, seed=362, watchdog=WATCHDOG)
    drivers = attach(env)
    for index in range(len(refused_bursts(0))):
        port = index % 4
        driver = drivers[port]
        watch = PortWatch(env, port)
        page = 50 + index
        refused = refused_bursts(page)[index]
        long = Burst(address_of(page_line(page)), 256, 4, INCR)
        short = Burst(address_of(page_line(page, 9)) + 0x30, 2, 4, INCR)
        other = Burst(address_of(page_line(page + 20, 3)), 4, 4, INCR)
        records = [await driver.start_read(long, LONG_ID),
                   await driver.start_read(refused, LONG_ID),
                   await driver.start_read(short, LONG_ID),
                   await driver.start_read(other, OTHER_ID)]
        for record in records:
            await record.done.wait()
            if record.cut:
                env.fail(f"{driver.name} {record} was cut")
        watch.stop()

        for record in records:
            check_read_with_model(env, record, model_read(env, port, record.burst), consecutive=False)
        long_record, refused_record, short_record, other_record = records
        if refused_record.responses != [int(AxiResp.SLVERR)] * refused.beats:
            env.fail(f"{driver.name} {refused_record} answered {refused_record.responses}")

        if not long_record.end_cycle < refused_record.first_cycle <= refused_record.end_cycle < \
                short_record.first_cycle:
            env.fail(f"{driver.name}: beats on ID {LONG_ID} out of AR order: long read to cycle "
                     f"{long_record.end_cycle}, refused read from {refused_record.first_cycle} to "
                     f"{refused_record.end_cycle}, short read from {short_record.first_cycle}")
        waited = long_record.end_cycle - pin_burst(watch, refused_record).start
        if other_record.end_cycle >= long_record.end_cycle:
            env.fail(f"{driver.name}: the read on ID {OTHER_ID} ended in cycle {other_record.end_cycle}, not "
                     f"before the long read on ID {LONG_ID} in cycle {long_record.end_cycle}")
        env.log.info(f"{driver.name}: {refused.fault()}: waited {waited} cycles after its AR for the long read")
    env.finish()
