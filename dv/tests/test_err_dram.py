"""DRAM read and write errors seen by every kind of requester, in the logs and in IRQ_STATUS."""

import cocotb
from cocotb.triggers import Combine

from lib.apb_access import ApbPins
from lib.axi_bursts import BurstPort
from lib.env import Env
from lib.maint import MAINT_CMD, MAINT_END_HI, MAINT_END_LO, MAINT_ERRORS, MAINT_ERROR_LO, MAINT_OP, MAINT_START_HI, \
    MAINT_START_LO, MAINT_STATUS
from lib.registers import DRAM_READ_LOG, DRAM_WRITE_LOG, IRQ_ENABLE, IRQ_STATUS, RegionSetting
from model.axi_burst import INCR, Burst
from model.encodings import LINE_BYTES, AxiResp, Err, Req, State, address_of, initial_line, line_of, tagged_line

# Way mask 0, so every read of this region goes to DRAM and every write to the write queue
NO_SLC_BASE = 0x0010_0000
NO_SLC_LIMIT = 0x0010_FFFF
CACHED_BASE = 0x0020_0000
CACHED_LIMIT = 0x0020_FFFF

IRQ_WRITE_ERROR = 1 << 2
IRQ_READ_ERROR = 1 << 3
VALID = 1
OVERFLOW = 2


def no_slc_line(index):
    return line_of(NO_SLC_BASE) + index


def cached_line(index):
    return line_of(CACHED_BASE) + index


class Logs:
    def __init__(self, env, apb):
        self.env = env
        self.apb = apb

    async def read(self, base):
        first = (await self.apb.read(base)).data
        low = (await self.apb.read(base + 4)).data
        high = (await self.apb.read(base + 8)).data
        return first, ((high & 0xFF) << 32) | (low & 0xFFFF_FFC0)

    async def expect(self, base, what, valid, overflow, resp, line):
        first, address = await self.read(base)
        seen = (first & VALID, (first >> 1) & 1, (first >> 4) & 3, address)
        wanted = (valid, overflow, resp, address_of(line))
        if seen != wanted:
            self.env.fail(f"{what}: log (valid, overflow, resp, address) expected {wanted}, seen {seen}")

    async def clear(self, base):
        await self.apb.write(base, VALID)
        first = (await self.apb.read(base)).data
        if first & (VALID | OVERFLOW):
            self.env.fail(f"log at {base:#x} still {first:#x} after its clear")


async def irq_bits(apb):
    return (await apb.read(IRQ_STATUS)).data


@cocotb.test()
async def test_err_dram(dut):
    env = Env(dut, seed=951, watchdog=120_000)
    await env.init([RegionSetting(0, NO_SLC_BASE, NO_SLC_LIMIT, way_mask=0),
                    RegionSetting(1, CACHED_BASE, CACHED_LIMIT)])
    apb = ApbPins(env, env.seed)
    logs = Logs(env, apb)
    dram = env.dram
    drivers = [BurstPort(env, port) for port in env.ports]

    # Cluster reads of a failing line: ErrData, state I, no data, and the first event is logged
    first_line = no_slc_line(1)
    dram.read_errors.update({first_line, no_slc_line(2)})
    txn = await env.clusters[0].run_request(Req.READ_SHARED, first_line)
    env.model.cluster_request(0, Req.READ_SHARED, first_line, dram_error=True)
    if (txn.err, txn.state, txn.with_data) != (Err.DATA, State.I, False):
        env.fail(f"ReadShared with a DRAM read error answered {txn.err.name} {txn.state.name} data {txn.with_data}")
    if not await irq_bits(apb) & IRQ_READ_ERROR:
        env.fail("IRQ_STATUS[3] not set by a DRAM read error")
    await logs.expect(DRAM_READ_LOG, "first read error", 1, 0, int(AxiResp.SLVERR), first_line)
    txn = await env.clusters[1].run_request(Req.READ_UNIQUE, no_slc_line(2))
    env.model.cluster_request(1, Req.READ_UNIQUE, no_slc_line(2), dram_error=True)
    if (txn.err, txn.state, txn.with_data) != (Err.DATA, State.I, False):
        env.fail(f"ReadUnique with a DRAM read error answered {txn.err.name} {txn.state.name}")
    await logs.expect(DRAM_READ_LOG, "second read error", 1, 1, int(AxiResp.SLVERR), first_line)
    await logs.clear(DRAM_READ_LOG)
    await apb.write(IRQ_STATUS, IRQ_READ_ERROR)

    # One DECERR beat in the middle of a burst, then SLVERR before DECERR: the first error beat is logged
    for cluster, line, resps, logged in ((2, no_slc_line(3), [0, 0, 3, 0], 3), (3, no_slc_line(4), [0, 2, 3, 0], 2)):
        dram.read_beat_resps[line] = resps
        txn = await env.clusters[cluster].run_request(Req.READ_SHARED, line)
        env.model.cluster_request(cluster, Req.READ_SHARED, line, dram_error=True)
        if txn.err != Err.DATA or txn.with_data:
            env.fail(f"read with beat responses {resps} answered {txn.err.name} with data {txn.with_data}")
        await logs.expect(DRAM_READ_LOG, f"beat responses {resps}", 1, 0, logged, line)
        await logs.clear(DRAM_READ_LOG)

    # AXI: a three-line read with its middle line failing answers SLVERR on those four beats only
    middle = no_slc_line(9)
    dram.read_errors.add(middle)
    burst = Burst(address_of(middle - 1), 12, 4, INCR)
    record = await drivers[0].read(burst, ident=3)
    if record.responses != [0] * 4 + [int(AxiResp.SLVERR)] * 4 + [0] * 4:
        env.fail(f"three-line read with a failing middle line: responses {record.responses}")
    data = b"".join(beat for beat, _ in record.beats)
    expected = initial_line(middle - 1) + bytes(LINE_BYTES) + initial_line(middle + 1)
    if data != expected:
        env.fail("three-line read: data of the good lines wrong or error beats not zero")

    # A partial write whose line read fails writes nothing, a full-line write needs no read
    partial, full = no_slc_line(12), no_slc_line(13)
    dram.read_errors.update({partial, full})
    env.unchecked.update({partial, full, middle, middle - 1, middle + 1})
    record = await drivers[1].write(Burst(address_of(partial) + 8, 1, 2, INCR), [(bytes([0x5A] * 16), 0x0F00)])
    if record.bresp != int(AxiResp.SLVERR):
        env.fail(f"partial write with a failing line read: B {record.bresp}")
    written = tagged_line(0x77, 1, full)
    beats = [(written[16 * beat:16 * beat + 16], 0xFFFF) for beat in range(4)]
    record = await drivers[2].write(Burst(address_of(full), 4, 4, INCR), beats)
    if record.bresp != int(AxiResp.OKAY):
        env.fail(f"full-line write to a line whose read would fail: B {record.bresp}")

    # A chain of readers of one failing line, every kind at once, all answered with an error
    chained = no_slc_line(20)
    dram.read_errors.add(chained)
    dram.exact_lines.add(chained)
    env.unchecked.add(chained)
    reads_before = dram.reads_by_line.get(chained, 0)
    txns = [env.clusters[0].request(Req.READ_SHARED, chained), env.clusters[1].request(Req.READ_SHARED, chained),
            env.clusters[2].request(Req.READ_UNIQUE, chained)]
    axi = cocotb.start_soon(drivers[3].read(Burst(address_of(chained), 4, 4, INCR), ident=1))
    await Combine(*[cocotb.start_soon(txn.wait()) for txn in txns])
    record = await axi
    for txn, cluster in zip(txns, (0, 1, 2)):
        if (txn.err, txn.with_data) != (Err.DATA, False):
            env.fail(f"cluster {cluster} {txn.opcode.name} of a failing line in a chain answered {txn.err.name}")
    if record.responses != [int(AxiResp.SLVERR)] * 4:
        env.fail(f"AXI read of a failing line in a chain: responses {record.responses}")
    env.track_model = False
    env.log.info(f"chain of four readers of a failing line made {dram.reads_by_line[chained] - reads_before} "
                 f"DRAM reads")

    # With DRAM healthy again every failed line reads its old value, so nothing poisoned stayed behind
    dram.read_errors.clear()
    dram.read_beat_resps.clear()
    dram.exact_lines.clear()
    for index, line in enumerate([first_line, no_slc_line(2), no_slc_line(3), no_slc_line(4), middle, partial,
                                  chained]):
        txn = await env.clusters[index % 4].run_request(Req.READ_SHARED, line)
        if txn.err != Err.OKAY or txn.data != initial_line(line):
            env.fail(f"read of {line:#x} after its DRAM error: {txn.err.name}, data "
                     f"{'right' if txn.data == initial_line(line) else 'wrong'}")
        env.clusters[index % 4].silent_evict(line)
    record = await drivers[0].read(Burst(address_of(full), 4, 4, INCR))
    if b"".join(beat for beat, _ in record.beats) != written:
        env.fail("full-line write over a failing line did not land")

    # DRAM write errors: logged with the line and BRESP, and the writer is answered before DRAM
    await apb.write(IRQ_STATUS, 0x7F)
    await apb.write(IRQ_ENABLE, IRQ_WRITE_ERROR)
    victim = no_slc_line(30)
    dram.write_errors.add(victim)
    dram.write_error_resp = AxiResp.DECERR
    env.unchecked.add(victim)
    txn = await env.clusters[0].run_request(Req.READ_UNIQUE, victim, store=tagged_line(0, 9, victim))
    txn = await env.clusters[0].run_request(Req.WRITE_BACK_FULL, victim)
    if txn.err != Err.OKAY:
        env.fail(f"WriteBackFull whose DRAM write fails answered {txn.err.name}")
    await env.wait_until(lambda: victim in {line for _, line in dram.response_log}, 400, "write response")
    await env.cycles(4)
    if not await irq_bits(apb) & IRQ_WRITE_ERROR:
        env.fail("IRQ_STATUS[2] not set by a DRAM write error")
    if not int(dut.irq.value):
        env.fail("irq_o low with IRQ_STATUS[2] set and enabled")
    await logs.expect(DRAM_WRITE_LOG, "write error", 1, 0, int(AxiResp.DECERR), victim)
    second = no_slc_line(31)
    dram.write_errors.add(second)
    dram.write_error_resp = AxiResp.SLVERR
    env.unchecked.add(second)
    record = await drivers[1].write(Burst(address_of(second), 4, 4, INCR), beats)
    if record.bresp != int(AxiResp.OKAY):
        env.fail(f"AXI write whose DRAM write fails: B {record.bresp}")
    await env.wait_until(lambda: second in {line for _, line in dram.response_log}, 400, "write response")
    await env.cycles(4)
    await logs.expect(DRAM_WRITE_LOG, "second write error", 1, 1, int(AxiResp.DECERR), victim)
    await logs.clear(DRAM_WRITE_LOG)

    # A cluster's clean to physical storage whose copy fails at DRAM answers ErrData
    persisted = cached_line(40)
    env.unchecked.add(persisted)
    await env.clusters[2].run_request(Req.READ_UNIQUE, persisted, store=tagged_line(2, 3, persisted))
    dram.write_errors.add(persisted)
    txn = await env.clusters[3].run_request(Req.CLEAN_PHYSICAL, persisted)
    if (txn.err, txn.state) != (Err.DATA, State.I):
        env.fail(f"clean to physical storage with a failing DRAM write answered {txn.err.name} {txn.state.name}")
    await logs.expect(DRAM_WRITE_LOG, "persist write error", 1, 0, int(AxiResp.SLVERR), persisted)

    # The engine's clean to physical storage of a dirty SLC line fails with cause 1
    engine_line = cached_line(50)
    env.unchecked.add(engine_line)
    await env.clusters[1].run_request(Req.READ_UNIQUE, engine_line, store=tagged_line(1, 4, engine_line))
    await env.clusters[1].run_request(Req.WRITE_BACK_FULL, engine_line)
    dram.write_errors.add(engine_line)
    await apb.write(MAINT_OP, 1)
    await apb.write(MAINT_START_LO, address_of(engine_line) & 0xFFFF_FFFF)
    await apb.write(MAINT_START_HI, address_of(engine_line) >> 32)
    await apb.write(MAINT_END_LO, address_of(engine_line) & 0xFFFF_FFFF)
    await apb.write(MAINT_END_HI, address_of(engine_line) >> 32)
    await apb.write(MAINT_CMD, 1)
    for _ in range(2000):
        status = (await apb.read(MAINT_STATUS)).data
        if status & 2:
            break
    else:
        env.fail("clean to physical storage command never ended")
    errors = (await apb.read(MAINT_ERRORS)).data
    cause = (await apb.read(MAINT_ERROR_LO)).data
    if (errors, cause) != (1, (address_of(engine_line) & 0xFFFF_FFC0) | int(Err.DATA)):
        env.fail(f"engine persist with a failing write: MAINT_ERRORS {errors}, MAINT_ERROR_LO {cause:#x}")
    if engine_line not in dram.writes_by_line:
        env.fail("engine clean to physical storage wrote nothing to DRAM")
    env.finish()
