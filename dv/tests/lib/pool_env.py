"""Testbench environment of the pool build: eight AXI masters, DRAM, registers and checks."""

import logging
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiBurstType

from model.encodings import LINE_BYTES, AxiResp, Err, initial_line, line_of
from model.home_model import HomeModel
from model.scoreboard import Scoreboard

from .bounds import POOL, PORT_DECODE, pool_reset_table, register_bound, retire_allowance
from .dram import DramModel
from .env import CLOCK_NS, SEED_STRIDE, IoPort, TestbenchError
from .registers import STATUS, STATUS_INIT_DONE, Registers, RegionSetting

NUM_PORTS = 8
POOL_MAINT_REQUESTER = 8
PORT_HOSTS = 0x0FF
ACTIVITY_BITS = 5


# Address map of the pool tests
SHARED_BASE = 0x0010_0000
SHARED_LIMIT = 0x001F_FFFF
BEST_EFFORT_BASE = 0x0020_0000
BEST_EFFORT_LIMIT = 0x002F_FFFF
PRIVATE_BASE = 0x0030_0000
PRIVATE_SIZE = 0x0001_0000
LOCKED_BASE = 0x0040_0000
LOCKED_LIMIT = 0x004F_FFFF
NO_FILL_BASE = 0x0050_0000
NO_FILL_LIMIT = 0x005F_FFFF
ONE_WAY_BASE = 0x0060_0000
ONE_WAY_LIMIT = 0x006F_FFFF
UPPER_WAYS_BASE = 0x0070_0000
UPPER_WAYS_LIMIT = 0x007F_FFFF
UNMAPPED_BASE = 0x0090_0000
SWEEP_BASE = 0x0100_0000
SWEEP_LIMIT = 0x01FF_FFFF

LOCKED = 0x03
ONE_WAY = 0x80
UPPER_WAYS = 0xFC


def line_at(base, index):
    return line_of(base) + index


def private_base(port):
    return PRIVATE_BASE + PRIVATE_SIZE * port


def private_line(port, index):
    return line_of(private_base(port)) + index


def pool_regions():
    """The region table of the random and reset tests."""
    regions = [
        RegionSetting(0, SHARED_BASE, SHARED_LIMIT, PORT_HOSTS, shareable=True, time_critical=True),
        RegionSetting(1, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, PORT_HOSTS, shareable=False, time_critical=False),
    ]
    for port in range(NUM_PORTS):
        regions.append(RegionSetting(2 + port, private_base(port), private_base(port) + PRIVATE_SIZE - 1,
                                     1 << port, shareable=False, time_critical=True))
    regions += [
        RegionSetting(10, LOCKED_BASE, LOCKED_LIMIT, PORT_HOSTS, time_critical=True, way_mask=LOCKED),
        RegionSetting(11, NO_FILL_BASE, NO_FILL_LIMIT, PORT_HOSTS, time_critical=False, way_mask=0x01),
        RegionSetting(12, SWEEP_BASE, SWEEP_LIMIT, PORT_HOSTS, time_critical=True),
        RegionSetting(13, ONE_WAY_BASE, ONE_WAY_LIMIT, PORT_HOSTS, time_critical=True, way_mask=ONE_WAY),
        RegionSetting(14, UPPER_WAYS_BASE, UPPER_WAYS_LIMIT, PORT_HOSTS, time_critical=True,
                      way_mask=UPPER_WAYS),
    ]
    return regions


def latency_bound(requester, regions, table=None):
    """BOUND of a pool port. Every port writes partial lines, so a read can
    wait for a partial write queued toward DRAM (Wp) in every region."""
    table = pool_reset_table() if table is None else table
    return register_bound(requester, regions, table, POOL, write_queue_regions=range(len(regions)))


class PoolModel(HomeModel):
    """The home model with requester p at AXI port p and nothing snoopable."""

    def io_check(self, port, line):
        err, index, region = self.check_region(port, line)
        resp = {Err.OKAY: AxiResp.OKAY, Err.DECODE: AxiResp.DECERR}.get(err, AxiResp.SLVERR)
        return resp, index, region

    def expected_response(self, port, line):
        return self.io_check(port, line)[0]


# Bursts as the AXI master puts them on the wires

def burst_addresses(address, length, size, burst):
    """Byte addresses in the order of the data bytes of a burst. WRAP takes
    a whole wrap window, FIXED whole beats at an aligned address."""
    burst = AxiBurstType(burst)
    if burst == AxiBurstType.INCR:
        return [address + index for index in range(length)]
    if burst == AxiBurstType.WRAP:
        base = address - address % length
        return [base + (address - base + index) % length for index in range(length)]
    width = 1 << size
    return [address + index % width for index in range(length)]


def wrap_start_ok(address, length):
    """The master splits a burst at a 4 KiB boundary, so a wrap window must
    not reach one from its start address."""
    return (address & 0xFFF) + length <= 0x1000


@dataclass
class Transfer:
    """One AXI transaction as the pins show it."""
    port: int
    kind: str
    ident: int
    sequence: int
    address_cycle: int
    complete_cycle: int = None
    end_cycle: int = None


class PinMonitor:
    """Pairs address, last data and response handshakes of every port, in AXI
    order per ID, and keeps each transaction's cycles."""

    def __init__(self, env):
        self.env = env
        self.transfers = [[] for _ in range(NUM_PORTS)]
        self.sequence = 0
        self.reset_state()

    def reset_state(self):
        self.waiting_data = [[] for _ in range(NUM_PORTS)]
        self.early_data = [[] for _ in range(NUM_PORTS)]
        self.open_writes = [{} for _ in range(NUM_PORTS)]
        self.open_reads = [{} for _ in range(NUM_PORTS)]

    def on_reset(self):
        for port in range(NUM_PORTS):
            for queue in list(self.open_writes[port].values()) + list(self.open_reads[port].values()):
                for transfer in queue:
                    transfer.kind += " cut by reset"
        self.reset_state()

    def handle(self, name, port):
        return getattr(self.env.dut, f"io{port}_{name}")

    def edge(self, cycle, activity):
        last = cycle - 1
        for port in range(NUM_PORTS):
            bits = (activity >> (ACTIVITY_BITS * port)) & 31
            if bits:
                self.port_edge(port, last, bits)

    def port_edge(self, port, cycle, bits):
        if bits & 1:
            self.sequence += 1
            transfer = Transfer(port, "write", int(self.handle("awid", port).value), self.sequence, cycle)
            self.transfers[port].append(transfer)
            self.open_writes[port].setdefault(transfer.ident, []).append(transfer)
            if self.early_data[port]:
                transfer.complete_cycle = max(cycle, self.early_data[port].pop(0))
            else:
                self.waiting_data[port].append(transfer)
        if bits & 2:
            if self.waiting_data[port]:
                transfer = self.waiting_data[port].pop(0)
                transfer.complete_cycle = max(cycle, transfer.address_cycle)
            else:
                self.early_data[port].append(cycle)
        if bits & 8:
            self.sequence += 1
            transfer = Transfer(port, "read", int(self.handle("arid", port).value), self.sequence, cycle, cycle)
            self.transfers[port].append(transfer)
            self.open_reads[port].setdefault(transfer.ident, []).append(transfer)
        if bits & 4:
            self.finish(port, self.open_writes[port], int(self.handle("bid", port).value), cycle, "B")
        if bits & 16:
            self.finish(port, self.open_reads[port], int(self.handle("rid", port).value), cycle, "last R beat")

    def finish(self, port, table, ident, cycle, what):
        queue = table.get(ident)
        if not queue:
            self.env.fail(f"io{port}: {what} with ID {ident} and nothing outstanding on that ID")
        transfer = queue.pop(0)
        if transfer.kind == "write" and transfer.complete_cycle is None:
            self.env.fail(f"io{port}: B with ID {ident} before the last W beat of its burst")
        transfer.end_cycle = cycle

    def latencies(self, port, since=0, until=None):
        """Latency at the pins, as the latency bound section measures it: from
        the latest of the request being complete plus the port's two cycles,
        the last response beat of every earlier transaction, and the retire
        allowance after the latest of those. Earlier means addressed
        earlier, or complete at the port earlier. A transaction whose start
        comes after its end has no pin latency (None)."""
        done = [transfer for transfer in self.transfers[port]
                if transfer.end_cycle is not None and transfer.complete_cycle is not None]
        retire = retire_allowance(port, self.env.regions, POOL)
        result = []
        for transfer in done:
            if transfer.address_cycle < since or (until is not None and transfer.address_cycle >= until):
                continue
            start = transfer.complete_cycle + PORT_DECODE
            earlier = [other.end_cycle for other in done if other is not transfer and
                       (other.sequence < transfer.sequence or other.complete_cycle < transfer.complete_cycle)]
            if earlier:
                start = max(start, max(earlier) + retire)
            result.append((transfer.end_cycle - start if start <= transfer.end_cycle else None, transfer))
        return result

    def raw_latencies(self, port, since=0):
        return [transfer.end_cycle - transfer.complete_cycle for transfer in self.transfers[port]
                if transfer.end_cycle is not None and transfer.complete_cycle is not None
                and transfer.address_cycle >= since]

    def ended_between(self, port, start, end):
        return [transfer for transfer in self.transfers[port]
                if transfer.end_cycle is not None and start <= transfer.end_cycle < end]


@dataclass
class AccessResult:
    resp: int
    data: bytes = None


class PoolPort(IoPort):
    """One AXI master that checks every response code against the region
    table and every OKAY access against the coherence order. An access
    issued before its region is programmed names its expected response."""

    def __init__(self, env, index):
        super().__init__(env, index)
        self.counts = {"read": 0, "write": 0, AxiResp.SLVERR: 0, AxiResp.DECERR: 0}

    def quiet(self):
        for channel in (self.master.write_if.b_channel, self.master.read_if.r_channel):
            channel.clear_pause_generator()
            channel.pause = False

    async def read_burst(self, address, length, size=4, burst=AxiBurstType.INCR, ident=0, cache=0b0011, user=0,
                         check=True, expected=None):
        env = self.env
        order = burst_addresses(address, length, size, burst)
        line = line_of(order[0])
        if any(line_of(byte) != line for byte in order):
            env.fail(f"{self.name}: test asked for a read burst across a line at {address:#x}")
        if expected is None:
            expected = env.model.expected_response(self.index, line)
        since = env.version_index(line)
        result = await self.master.read(address, length, arid=ident, burst=burst, size=size, cache=cache,
                                        user=user)
        if result is None:
            return None
        what = f"{self.name} read of {length} bytes at {address:#x} ({AxiBurstType(burst).name}, size {size})"
        if check and int(result.resp) != int(expected):
            env.fail(f"{what}: response {int(result.resp)}, expected {int(expected)}")
        self.count("read", int(result.resp))
        data = bytes(result.data)
        if check and int(result.resp) == 0:
            offset, piece = self.gather(what, order, data)
            env.scoreboard.read_part(self.name, line, offset, piece, since=since)
        return AccessResult(int(result.resp), data)

    def gather(self, what, order, data):
        """Bytes of a read in line order. Every beat of a FIXED burst must
        show the same bytes, because the burst is one transaction."""
        image = {}
        for byte, value in zip(order, data):
            if image.setdefault(byte, value) != value:
                self.env.fail(f"{what}: beats of one burst disagree on byte {byte:#x}")
        first = min(image)
        offset = first % LINE_BYTES
        return offset, bytes(image[first + index] for index in range(len(image)))

    async def write_burst(self, address, data, size=4, burst=AxiBurstType.INCR, ident=0, cache=0b0011, user=0,
                          check=True, expected=None):
        env = self.env
        order = burst_addresses(address, len(data), size, burst)
        line = line_of(order[0])
        if any(line_of(byte) != line for byte in order):
            env.fail(f"{self.name}: test asked for a write burst across a line at {address:#x}")
        new = bytearray(LINE_BYTES)
        strobe = 0
        for byte, value in zip(order, data):
            new[byte % LINE_BYTES] = value
            strobe |= 1 << (byte % LINE_BYTES)
        if expected is None:
            expected = env.model.expected_response(self.index, line)
        if check and expected == AxiResp.OKAY:
            env.scoreboard.io_write_begin(self.name, line, bytes(new), strobe)
        result = await self.master.write(address, data, awid=ident, burst=burst, size=size, cache=cache, user=user)
        if result is None:
            return None
        what = f"{self.name} write of {len(data)} bytes at {address:#x} ({AxiBurstType(burst).name}, size {size})"
        if check and int(result.resp) != int(expected):
            env.fail(f"{what}: response {int(result.resp)}, expected {int(expected)}")
        self.count("write", int(result.resp))
        if check and expected == AxiResp.OKAY:
            env.scoreboard.io_write_end(line)
        return AccessResult(int(result.resp))

    def count(self, kind, resp):
        self.counts[kind] += 1
        if resp:
            self.counts[AxiResp(resp)] = self.counts.get(AxiResp(resp), 0) + 1


class PoolEnv:
    def __init__(self, dut, seed=1, dram_stalls=False, watchdog=200_000, slc_kib=128):
        self.dut = dut
        self.clock = dut.clk_i
        self.seed_offset = int(cocotb.plusargs.get("seed_offset", 0))
        self.seed = seed + SEED_STRIDE * self.seed_offset
        self.log = logging.getLogger("cocotb.pool")
        self.slc_kib = slc_kib
        self.slc_sets = slc_kib * 1024 // (LINE_BYTES * 8)
        self.cycle = 0
        self.reset_cycle = None
        self.watchdog = watchdog
        self.errors = []
        self.reset_count = 0
        self.model = PoolModel(slc_kib=slc_kib)
        self.scoreboard = Scoreboard(initial_line)
        self.dram = DramModel(self, self.seed * 16 + 8, stalls=dram_stalls)
        self.monitor = PinMonitor(self)
        self.ports = []
        self.regs = None
        self.regions = []

    # Start-up and reset

    async def start(self, reset_cycles=8):
        for name in ("arready", "awready", "wready", "rvalid", "bvalid"):
            self.dram.pins.write(name, 0)
        self.dut.rst_ni.value = 0
        cocotb.start_soon(Clock(self.clock, CLOCK_NS, unit="ns").start())
        self.ports = [PoolPort(self, index) for index in range(NUM_PORTS)]
        self.regs = Registers(self, self.seed)
        cocotb.start_soon(self.rising_loop())
        await ClockCycles(self.clock, reset_cycles)
        await self.release_reset()

    async def release_reset(self, before_edge=None):
        """Release at a falling edge. before_edge() runs in the same half
        cycle, so that the masters can start in the first cycle."""
        await FallingEdge(self.clock)
        self.dut.rst_ni.value = 1
        if before_edge is not None:
            before_edge()
        self.reset_cycle = self.cycle + 1
        await RisingEdge(self.clock)

    async def reset(self, cycles=6, at_falling=True, before_edge=None):
        """Assert reset for a few cycles with every agent reset with the home."""
        self.reset_count += 1
        if at_falling:
            await FallingEdge(self.clock)
        else:
            await Timer(CLOCK_NS // 4, unit="ns")
        self.dut.rst_ni.value = 0
        await ClockCycles(self.clock, cycles)
        self.after_reset()
        await self.release_reset(before_edge)

    def after_reset(self):
        """Memory keeps what DRAM completed. Everything else starts over."""
        lines = set(self.scoreboard.lines()) | set(self.dram.memory)
        self.scoreboard.reset(self.dram.image(lines))
        self.model.reset(dram_image=self.dram.memory)
        self.regions = []

    async def init(self, regions=()):
        await self.start()
        await self.regs.wait_init()
        await self.program(regions)

    async def program(self, regions):
        for region in regions:
            await self.regs.program_region(region)
            self.regions = [old for old in self.regions if old.index != region.index] + [region]

    # Clock loop

    async def rising_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            if self.cycle > self.watchdog:
                self.fail(f"watchdog: still running after {self.watchdog} cycles")
            if not int(dut.rst_ni.value):
                self.dram.on_reset()
                self.monitor.on_reset()
                continue
            self.dram.edge(self.cycle)
            activity = int(dut.tb_io_activity.value)
            if activity:
                self.monitor.edge(self.cycle, activity)
            if int(dut.tb_error_count.value):
                self.fail("a testbench assertion failed (see the simulator log)")

    def finish(self):
        """Departures from the specification that the testbench counted
        without stopping fail the test here, after its other checks."""
        count = int(self.dut.tb_deviation_count.value)
        if count:
            self.fail(f"{count} cycles in which a port with 16 transactions outstanding raised AWREADY or "
                      f"ARREADY (see the simulator log)")

    def fail(self, message):
        self.errors.append(message)
        self.log.error(message)
        raise TestbenchError(message)

    # Helpers for the tests

    def version_index(self, line):
        return len(self.scoreboard.versions(line)) - 1

    async def cycles(self, count):
        await ClockCycles(self.clock, count)

    async def wait_until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                self.fail(f"{what} not reached within {limit} cycles")
            await RisingEdge(self.clock)

    async def quiesce(self, limit=20_000):
        await self.wait_until(lambda: all(port.master.idle() for port in self.ports), limit, "idle AXI ports")
        await self.wait_until(lambda: not self.dram.reads and self.dram.current is None and
                              not self.dram.responses, limit, "idle DRAM")

    def dram_in_flight(self):
        dram = self.dram
        return len(dram.reads) + (dram.current is not None) + len(dram.responses) + len(dram.addresses)

    async def init_done_cycle(self, limit=2000):
        """Poll STATUS and return (last cycle seen clear, first cycle seen set)."""
        start = self.cycle
        clear = None
        while True:
            status = await self.regs.read(STATUS)
            if status & STATUS_INIT_DONE:
                return clear, self.cycle
            clear = self.cycle
            if self.cycle - start > limit:
                self.fail(f"STATUS.init_done still clear after {limit} cycles")

    def bounds(self, table=None):
        return [latency_bound(port, self.regions, table) for port in range(NUM_PORTS)]

    def check_latency(self, since, until=None, table=None):
        """Each port's largest pin latency against its bound. Returns the rows."""
        rows = []
        over = []
        for port, bound in enumerate(self.bounds(table)):
            measured = self.monitor.latencies(port, since, until)
            timed = [item for item in measured if item[0] is not None]
            worst = max(timed, key=lambda item: item[0], default=(None, None))
            raw = max(self.monitor.raw_latencies(port, since), default=None)
            rows.append((port, len(measured), worst[0], bound, raw))
            for value, transfer in timed:
                if bound is not None and value > bound:
                    over.append((port, value, bound, transfer))
        for port, count, worst, bound, raw in rows:
            self.log.info(f"latency io{port}: {count:5} transactions, maximum {worst} cycles, bound {bound} "
                          f"(largest time from request complete to last response beat {raw})")
        if over:
            port, value, bound, transfer = max(over, key=lambda item: item[1] - item[2])
            self.fail(f"{len(over)} transactions over their bound, worst io{port} {transfer.kind} ID "
                      f"{transfer.ident} with {value} cycles against {bound} (complete at "
                      f"{transfer.complete_cycle}, last beat at {transfer.end_cycle})")
        return rows

    async def sweep(self, lines, workers=4, ports=None):
        """Read lines of the sweep region on every port, pushing older lines
        out of the SLC."""
        ports = list(range(NUM_PORTS)) if ports is None else ports
        queue = list(lines)

        async def worker(port):
            while queue:
                line = queue.pop()
                result = await self.ports[port].master.read(line * LINE_BYTES, LINE_BYTES, arid=port)
                if result is None or int(result.resp) != 0:
                    self.fail(f"sweep read of {line:#x} on io{port} answered "
                              f"{None if result is None else int(result.resp)}")

        tasks = [cocotb.start_soon(worker(port)) for port in ports for _ in range(workers)]
        for task in tasks:
            await task

    def reader_of(self, line):
        for port in range(NUM_PORTS):
            if self.model.expected_response(port, line) == AxiResp.OKAY:
                return port
        return None

    async def check_dram_image(self, lines):
        """After a sweep every line must be in DRAM with its newest value. A
        line that the SLC still holds is read back instead, and counted."""
        held = 0
        for line in sorted(lines):
            newest = self.scoreboard.current(line)
            if self.dram.line(line) == newest:
                continue
            reader = self.reader_of(line)
            if reader is None:
                self.scoreboard.check_final(line, self.dram.line(line), where="DRAM")
            before = self.dram.reads_by_line.get(line, 0)
            result = await self.ports[reader].master.read(line * LINE_BYTES, LINE_BYTES, arid=reader)
            if self.dram.reads_by_line.get(line, 0) != before:
                self.scoreboard.check_final(line, self.dram.line(line), where="DRAM")
            self.scoreboard.check_final(line, bytes(result.data), where="SLC")
            held += 1
        return held


def expect_equal(env, what, seen, expected):
    if seen != expected:
        env.fail(f"{what}: expected {expected!r}, seen {seen!r}")
