"""AXI4 bursts put on the wires beat by beat, with every R beat and B kept per burst."""

import random
from collections import defaultdict, deque
from dataclasses import dataclass

import cocotb
from cocotb.triggers import Event, FallingEdge, Lock, RisingEdge
from cocotbext.axi.axi_master import AxiReadRespCmd, AxiWriteRespCmd

from model.axi_burst import FIXED, INCR, PAGE_BYTES, WRAP, Burst, beat_data, burst_byte_count, line_pieces, \
    model_read_burst, model_write_burst
from model.encodings import BEAT_BYTES, LINE_BYTES, MAINT_REQUESTER, NUM_SLOTS, AxiResp, address_of, line_of, merge

from .bounds import HN, POOL, line_bound, pool_reset_table, reset_table, retire_allowance
from .registers import STATUS, STATUS_INIT_DONE

PROT = 0b010
POOL_PORTS = 8
SNOOPABLE = (0b0011, 1)
NON_SNOOPABLE = (0b0011, 0)


class BurstRecord:
    """One burst from its address to its B or last R beat."""

    def __init__(self, kind, burst, ident):
        self.kind = kind
        self.burst = burst
        self.ident = ident
        self.beats = []
        self.beat_cycles = []
        self.bresp = None
        self.first_cycle = None
        self.end_cycle = None
        self.cut = False
        self.w_sent = None
        self.done = Event()

    def __str__(self):
        return f"{self.kind} ID {self.ident}, {self.burst}"

    @property
    def responses(self):
        return [resp for _, resp in self.beats]


class BurstPort:
    """Drives whole bursts on one port through its cocotbext-axi master.

    The master splits at 4 KiB and lays WRAP beats out as if they were INCR,
    so we build the AW or AR and every W beat ourselves, put them on the
    master's channel sources and let the master collect the responses by ID.
    Hooks on the master record each R beat and B, and bursts that the master
    issues on its own (the final image reads) get records too, so that the
    per-ID order of records always matches the wires."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.name = port.name
        master = port.master
        self.read_if = master.read_if
        self.write_if = master.write_if
        self.open_reads = defaultdict(deque)
        self.open_writes = defaultdict(deque)
        self.open_piece = None
        self.ar_lock = Lock()
        self.aw_lock = Lock()
        self.w_queue = deque()
        self.w_ready = Event()
        self.generation = 0
        self.hook(self.read_if, "ar", self.open_reads, self.ar_lock, self.read_beat)
        self.hook(self.write_if, "aw", self.open_writes, self.aw_lock, self.write_response)
        cocotb.start_soon(self.watch_reset())
        cocotb.start_soon(self.drain_w())

    def hook(self, side, prefix, table, lock, on_response):
        """Give every address the master sends a record, in wire order, and
        see every response before the master does."""
        channel = getattr(side, f"{prefix}_channel")
        original_send = channel.send

        async def send(obj):
            ident = int(getattr(obj, f"{prefix}id"))
            burst = Burst(int(getattr(obj, f"{prefix}addr")), int(getattr(obj, f"{prefix}len")) + 1,
                          int(getattr(obj, f"{prefix}size")), int(getattr(obj, f"{prefix}burst")))
            kind = "read" if prefix == "ar" else "write"
            async with lock:
                table[ident].append(BurstRecord(kind, burst, ident))
                await original_send(obj)

        channel.send = send
        manager = side.tag_context_manager
        original_put = manager.put_resp

        def put_resp(tag, resp):
            on_response(tag, resp)
            original_put(tag, resp)

        manager.put_resp = put_resp

    def read_beat(self, ident, beat):
        queue = self.open_reads.get(ident)
        if not queue:
            self.env.fail(f"{self.name}: R beat with ID {ident} and no read open on that ID")
        record = queue[0]
        if self.open_piece is not None and self.open_piece[0] is not record and self.open_piece[1]:
            self.env.fail(f"{self.name}: a beat of {record} came between the beats of one piece of "
                          f"{self.open_piece[0]}")
        data = int(beat.rdata).to_bytes(BEAT_BYTES, "little")
        record.beats.append((data, int(beat.rresp)))
        record.beat_cycles.append(self.env.cycle)
        if record.first_cycle is None:
            record.first_cycle = self.env.cycle
        self.open_piece = (record, self.piece_left(record))
        last = len(record.beats) == record.burst.beats
        if bool(int(beat.rlast)) != last:
            self.env.fail(f"{self.name}: RLAST {int(beat.rlast)} on beat {len(record.beats)} of {record}")
        if last:
            queue.popleft()
            self.close(record)

    @staticmethod
    def piece_left(record):
        """Beats still to come in the piece of the last beat. A burst that
        breaks the AXI4 rules is not split, so it has no pieces to keep whole."""
        if record.burst.fault():
            return 0
        taken = len(record.beats)
        for _, first, count in record.burst.pieces():
            if first < taken <= first + count:
                return first + count - taken
        return 0

    def write_response(self, ident, response):
        queue = self.open_writes.get(ident)
        if not queue:
            self.env.fail(f"{self.name}: B with ID {ident} and no write open on that ID")
        record = queue.popleft()
        if record.w_sent is not None and not record.w_sent.is_set():
            self.env.fail(f"{self.name}: B of {record} before its last W beat was sent")
        record.bresp = int(response.bresp)
        self.close(record)

    def close(self, record):
        record.end_cycle = self.env.cycle
        record.done.set()

    async def watch_reset(self):
        while True:
            await FallingEdge(self.env.dut.rst_ni)
            self.generation += 1
            self.w_queue.clear()
            self.open_piece = None
            for table in (self.open_reads, self.open_writes):
                for queue in table.values():
                    for record in queue:
                        record.cut = True
                        record.done.set()
                table.clear()

    async def put(self, channel, obj, generation):
        """Queue a word on a channel once it has room. A word whose burst was
        cut by a reset is dropped, because the master cleared the channel."""
        while channel.full():
            await RisingEdge(self.env.clock)
        if generation != self.generation:
            return False
        channel.send_nowait(obj)
        return True

    async def drain_w(self):
        """W beats of the raw writes, burst after burst in AW order."""
        while True:
            while not self.w_queue:
                self.w_ready.clear()
                await self.w_ready.wait()
            record, words, generation = self.w_queue.popleft()
            for obj in words:
                if not await self.put(self.write_if.w_channel, obj, generation):
                    break
            record.w_sent.set()

    # Raw bursts

    async def start_read(self, burst, ident=0, cache=0b0011, user=0, lock=0, prot=PROT, qos=0):
        side = self.read_if
        record = BurstRecord("read", burst, ident)
        ar = side.ar_channel._transaction_obj()
        ar.arid = ident
        ar.araddr = burst.address
        ar.arlen = burst.beats - 1
        ar.arsize = burst.size
        ar.arburst = burst.kind
        ar.arlock = lock
        ar.arcache = cache
        ar.arprot = prot
        ar.arqos = qos
        ar.arregion = 0
        ar.aruser = user
        generation = self.generation
        async with self.ar_lock:
            if generation != self.generation:
                record.cut = True
                record.done.set()
                return record
            self.open_reads[ident].append(record)
            side.active_id[ident] += 1
            side.in_flight_operations += 1
            side._idle.clear()
            side.tag_context_manager.start_cmd(ident, AxiReadRespCmd(
                burst.address, burst.beats * burst.width, burst.size, burst.beats, PROT, [burst.beats], Event()))
            await self.put(side.ar_channel, ar, generation)
        return record

    async def start_write(self, burst, beats, ident=0, cache=0b0011, user=0, lock=0, prot=PROT, qos=0):
        """beats is a list of (16 data bytes, 16-bit strobe). The AW is queued
        here, and the W beats follow in AW order from drain_w."""
        side = self.write_if
        record = BurstRecord("write", burst, ident)
        record.w_sent = Event()
        aw = side.aw_channel._transaction_obj()
        aw.awid = ident
        aw.awaddr = burst.address
        aw.awlen = burst.beats - 1
        aw.awsize = burst.size
        aw.awburst = burst.kind
        aw.awlock = lock
        aw.awcache = cache
        aw.awprot = prot
        aw.awqos = qos
        aw.awregion = 0
        aw.awuser = user
        words = []
        for index, (data, strobe) in enumerate(beats):
            w = side.w_channel._transaction_obj()
            w.wdata = int.from_bytes(data, "little")
            w.wstrb = strobe
            w.wlast = int(index == len(beats) - 1)
            w.wuser = 0
            words.append(w)
        generation = self.generation
        async with self.aw_lock:
            if generation != self.generation:
                record.cut = True
                record.done.set()
                return record
            self.open_writes[ident].append(record)
            side.active_id[ident] += 1
            side.in_flight_operations += 1
            side._idle.clear()
            side.tag_context_manager.start_cmd(ident, AxiWriteRespCmd(
                burst.address, burst.beats * burst.width, burst.size, burst.beats, PROT, [1], Event()))
            self.w_queue.append((record, words, generation))
            self.w_ready.set()
            await self.put(side.aw_channel, aw, generation)
        return record

    async def read(self, burst, ident=0, cache=0b0011, user=0, **sideband):
        record = await self.start_read(burst, ident, cache, user, **sideband)
        await record.done.wait()
        return record

    async def write(self, burst, beats, ident=0, cache=0b0011, user=0, **sideband):
        record = await self.start_write(burst, beats, ident, cache, user, **sideband)
        await record.done.wait()
        return record


def no_backpressure(port):
    """Stop the random pauses on all five channels of a port."""
    write, read = port.master.write_if, port.master.read_if
    for channel in (write.aw_channel, write.w_channel, write.b_channel, read.ar_channel, read.r_channel):
        channel.clear_pause_generator()
        channel.pause = False


def attach(env):
    """Burst drivers on every AXI port of the environment."""
    return [BurstPort(env, port) for port in env.ports]


# Expected values

def piece_reads(env, record):
    """[(line, offset, bytes)] that a read burst returned, one per piece and
    run of adjacent chunks. Every beat of a piece that repeats a chunk must
    carry the same bytes, because the piece read its line once."""
    burst = record.burst
    addresses = burst.beat_addresses()
    result = []
    for line, first, count in burst.pieces():
        chunks = {}
        for index in range(first, first + count):
            start = addresses[index] % LINE_BYTES - addresses[index] % BEAT_BYTES
            data = record.beats[index][0]
            if chunks.setdefault(start, data) != data:
                env.fail(f"{record}: beat {index} differs from an earlier beat of its piece on line {line:#x}")
        run_start, run = None, b""
        for start in sorted(chunks):
            if run_start is not None and start != run_start + len(run):
                result.append((line, run_start, run))
                run_start, run = None, b""
            if run_start is None:
                run_start = start
            run += chunks[start]
        result.append((line, run_start, run))
    return result


def check_beat_responses(env, record, expected):
    """Every R beat carries its own piece's response."""
    seen = record.responses
    want = [int(resp) for resp in expected]
    if seen != want:
        index = next(index for index, (left, right) in enumerate(zip(seen, want)) if left != right)
        env.fail(f"{record}: beat {index} answered {seen[index]}, expected {want[index]} (all beats {seen})")


def check_read_with_model(env, record, expected, consecutive=True):
    """Exact check of a read served alone: every beat's response and data.
    With R never paused, the beats of a piece come on consecutive cycles."""
    check_beat_responses(env, record, expected.beat_responses)
    for index, ((data, _), want) in enumerate(zip(record.beats, expected.beat_data)):
        if data != want:
            env.fail(f"{record}: beat {index} carried {data.hex()}, expected {want.hex()}")
    if expected.fault or not consecutive:
        return
    for line, first, count in record.burst.pieces():
        cycles = record.beat_cycles[first:first + count]
        if cycles != list(range(cycles[0], cycles[0] + count)):
            env.fail(f"{record}: the beats of its piece on line {line:#x} came at cycles {cycles}")


def check_write_with_model(env, record, expected):
    if record.bresp != int(expected.bresp):
        env.fail(f"{record}: B {record.bresp}, expected {int(expected.bresp)} (pieces "
                 f"{[int(resp) for resp in expected.responses]})")


def model_read(env, port, burst, snoopable=True, dram_errors=()):
    return model_read_burst(env.model, port, burst, snoopable, dram_errors)


def model_write(env, port, burst, beats, snoopable=True):
    return model_write_burst(env.model, port, burst, beats, snoopable)


def attributes(snoop):
    return SNOOPABLE if snoop else NON_SNOOPABLE


def check_snoops(env, start, end, burst, outcomes):
    """The snoops of each line that one piece reaches, as the model sent them."""
    if not hasattr(env, "snoops_between"):
        return
    lines = [line for line, _, _ in burst.pieces()]
    for line, outcome in zip(lines, outcomes):
        if lines.count(line) != 1:
            continue
        seen = {}
        for cluster, snoop in env.snoops_between(start, end, line):
            if not snoop.snoop_id & 1:
                seen[cluster] = int(snoop.opcode)
        want = {cluster: int(opcode) for cluster, opcode in outcome.snoops.items()}
        if seen != want:
            env.fail(f"snoops of line {line:#x}: expected {want}, seen {seen}")


async def read_step(env, driver, burst, ident=0, snoop=True, dram_errors=(), **sideband):
    """One read burst alone, checked beat by beat against the model."""
    start = env.cycle
    record = await driver.read(burst, ident, *attributes(snoop), **sideband)
    if record.cut:
        env.fail(f"{driver.name} {record} was cut")
    expected = model_read(env, driver.port.index, burst, snoop, dram_errors)
    check_read_with_model(env, record, expected)
    check_snoops(env, start, env.cycle, burst, expected.outcomes)
    return record, expected


def commit_write(env, observer, burst, beats, expected):
    """Put the pieces that the model took into the scoreboard's write order."""
    for (line, data, strobe), resp in zip(line_pieces(burst, beats), expected.responses):
        if resp == AxiResp.OKAY and strobe:
            env.scoreboard.write(observer, line, merge(env.scoreboard.current(line), data, strobe))


async def write_step(env, driver, burst, beats, ident=0, snoop=True, **sideband):
    """One write burst alone, checked against the model and entered in the
    write order."""
    start = env.cycle
    record = await driver.write(burst, beats, ident, *attributes(snoop), **sideband)
    if record.cut:
        env.fail(f"{driver.name} {record} was cut")
    expected = model_write(env, driver.port.index, burst, beats, snoop)
    check_write_with_model(env, record, expected)
    check_snoops(env, start, env.cycle, burst, expected.outcomes)
    commit_write(env, driver.name, burst, beats, expected)
    return record, expected


def fill_beats(burst, seed, strobes=None):
    rng = random.Random(seed)
    return beat_data(burst, rng.randbytes(burst_byte_count(burst)), strobes)


# Random burst shapes

KINDS = [("incr", 45), ("narrow", 15), ("wrap", 20), ("fixed", 15), ("long", 5)]


def weighted(rng, options):
    total = sum(weight for _, weight in options)
    pick = rng.uniform(0, total)
    for choice, weight in options:
        pick -= weight
        if pick <= 0:
            return choice
    return options[-1][0]


def random_burst(rng, line, kinds=KINDS):
    """A legal burst that starts in line: every type, size, length and
    alignment, clipped to the 4 KiB page."""
    base = address_of(line)
    kind = weighted(rng, kinds)
    if kind == "wrap":
        size = rng.randrange(5)
        width = 1 << size
        beats = rng.choice((2, 4, 8, 16))
        address = base + rng.randrange(LINE_BYTES // width) * width
        return Burst(address, beats, size, WRAP)
    if kind == "fixed":
        size = rng.randrange(5)
        address = base + rng.randrange(LINE_BYTES)
        return Burst(address, rng.randint(1, 16), size, FIXED)
    if kind == "narrow":
        size = rng.randrange(4)
        beats = rng.choice((rng.randint(1, 8), rng.randint(1, 64), rng.randint(1, 256)))
    elif kind == "long":
        size = 4
        beats = rng.randint(17, 256)
    else:
        size = 4
        beats = rng.randint(1, 16)
    width = 1 << size
    address = base + rng.randrange(LINE_BYTES)
    if rng.random() < 0.5:
        address -= address % width
    aligned = address - address % width
    room = (PAGE_BYTES - aligned % PAGE_BYTES) // width
    return Burst(address, max(1, min(beats, room)), size, INCR)


def random_strobes(rng, burst):
    """Full strobes mostly, random ones sometimes."""
    if rng.random() < 0.7:
        return None
    return [rng.getrandbits(BEAT_BYTES) for _ in range(burst.beats)]


async def reset_mid_bursts(env, drivers, program, regions, lines, seed):
    """Long bursts on every port, a reset while they stream, and a burst of
    several lines on every port queued in the half cycle in which reset is
    released. lines(port, part) gives each port's lines by round part. The
    regions are programmed during the walk, so the first bursts must find
    them. Returns the lines written after the reset."""
    rng = random.Random(seed)
    count = len(drivers)
    streams = []
    for port, driver in enumerate(drivers):
        write = Burst(address_of(lines(port, 0)), 256, 4, INCR)
        read = Burst(address_of(lines(port, 1)) + 0x8, 200, 3, INCR)
        streams.append(await driver.start_write(write, fill_beats(write, seed + port), ident=port))
        streams.append(await driver.start_read(read, ident=port))
    await env.wait_until(lambda: any(record.beats for record in streams), 20_000, "read data of the long bursts")
    await env.cycles(rng.randint(10, 300))
    if all(record.done.is_set() for record in streams):
        env.fail("every long burst ended before the reset")

    first = {}

    def issue():
        for port, driver in enumerate(drivers):
            if port % 2:
                burst = Burst(address_of(lines(port, 2)) + 0x24, 20, 3, INCR)
                beats = fill_beats(burst, seed + 100 + port)
                first[port] = (burst, beats, cocotb.start_soon(driver.write(burst, beats, ident=port)))
            else:
                burst = Burst(address_of(lines(port, 0)) + 0x70, 8, 4, WRAP)
                first[port] = (burst, None, cocotb.start_soon(driver.read(burst, ident=port)))

    await env.reset(cycles=rng.randint(2, 9), at_falling=bool(seed % 2), before_edge=issue)
    released = env.cycle
    await RisingEdge(env.clock)
    for port in range(count):
        kind = "aw" if port % 2 else "ar"
        if not int(getattr(env.dut, f"io{port}_{kind}valid").value):
            env.fail(f"io{port}: {kind.upper()}VALID of the first burst is not up in the first cycle after reset")
    cut = [record for record in streams if record.cut]
    for record in streams:
        if not record.done.is_set():
            env.fail(f"{record} neither ended nor was cut by the reset")
    await program(regions)
    status = await env.regs.read(STATUS)
    if status & STATUS_INIT_DONE:
        env.fail(f"regions programmed {env.cycle - released} cycles after release, after the walk")

    written = []
    for port in range(count):
        burst, beats, task = first[port]
        record = await task
        if record.cut:
            env.fail(f"first-cycle {record} was cut")
        if beats is None:
            check_read_with_model(env, record, model_read(env, port, burst, False))
        else:
            expected = model_write(env, port, burst, beats, False)
            check_write_with_model(env, record, expected)
            commit_write(env, drivers[port].name, burst, beats, expected)
            written += burst.lines()
    env.log.info(f"reset cut {len(cut)} of {len(streams)} long bursts")
    return written


# Bursts at the pins and their bounds

class PinBurst:
    """One burst as the handshakes at the pins show it."""

    def __init__(self, kind, ident, burst, start):
        self.kind = kind
        self.ident = ident
        self.burst = burst
        self.start = start
        self.w_cycles = []
        self.beats = 0
        self.end = None

    def __str__(self):
        return f"{self.kind} ID {self.ident}, {self.burst}, address in cycle {self.start}"

    def overlaps(self, other):
        return other.start <= (self.end if self.end is not None else other.start) and \
            (other.end is None or other.end >= self.start)


class PortWatch:
    """AW, W, B, AR and R handshakes of one AXI port, sampled at the falling
    edge, with the number of bursts outstanding. W beats belong to the
    accepted AWs in AW order, and one taken before its AW is an error."""

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.name = f"io{port}"
        names = ("awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awburst", "wvalid", "wready", "wlast",
                 "bvalid", "bready", "bid", "arvalid", "arready", "arid", "araddr", "arlen", "arsize", "arburst",
                 "rvalid", "rready", "rlast", "rid")
        self.handles = {name: getattr(env.dut, f"io{port}_{name}") for name in names}
        self.bursts = []
        self.peak = 0
        self.clear()
        self.task = cocotb.start_soon(self.loop())

    def clear(self):
        self.open = {"read": defaultdict(deque), "write": defaultdict(deque)}
        self.needing_data = deque()
        self.outstanding = 0

    def stop(self):
        self.task.cancel()

    def value(self, name):
        return int(self.handles[name].value)

    def address(self, prefix, cycle):
        value = self.value
        burst = Burst(value(f"{prefix}addr"), value(f"{prefix}len") + 1, value(f"{prefix}size"),
                      value(f"{prefix}burst"))
        kind = "read" if prefix == "ar" else "write"
        record = PinBurst(kind, value(f"{prefix}id"), burst, cycle)
        self.bursts.append(record)
        self.open[kind][record.ident].append(record)
        return record

    def finish(self, kind, ident, cycle):
        queue = self.open[kind].get(ident)
        if not queue:
            self.env.fail(f"{self.name}: {kind} response on ID {ident} with nothing outstanding on it")
        record = queue.popleft()
        record.end = cycle
        self.outstanding -= 1

    async def loop(self):
        env = self.env
        while True:
            await FallingEdge(env.clock)
            if not int(env.dut.rst_ni.value):
                self.clear()
                continue
            value = self.value
            cycle = env.cycle
            if value("bvalid") and value("bready"):
                self.finish("write", value("bid"), cycle)
            if value("rvalid") and value("rready"):
                queue = self.open["read"].get(value("rid"))
                if not queue:
                    env.fail(f"{self.name}: R beat on ID {value('rid')} with no read outstanding on it")
                queue[0].beats += 1
                if value("rlast"):
                    self.finish("read", value("rid"), cycle)
            if value("awvalid") and value("awready"):
                self.needing_data.append(self.address("aw", cycle))
                self.outstanding += 1
            if value("arvalid") and value("arready"):
                self.address("ar", cycle)
                self.outstanding += 1
            self.peak = max(self.peak, self.outstanding)
            if value("wvalid") and value("wready"):
                if not self.needing_data:
                    env.fail(f"{self.name} took a W beat before the AW of its burst")
                record = self.needing_data[0]
                record.w_cycles.append(cycle)
                if len(record.w_cycles) == record.burst.beats:
                    self.needing_data.popleft()


def piece_bound(env, requester, line, partial_writes=False, pool=False):
    """L(r) of one piece on line: slot wait, admission, every other cluster
    and AXI port the region lets reach the line, the engine, a
    back-invalidation in a shareable region of the hn build, and Wp where
    the test writes the region partially. A line outside the requester's
    reach is answered after admission and service alone."""
    build = POOL if pool else HN
    table = pool_reset_table() if pool else reset_table()
    _, region = env.model.region_for(line)
    if region is None or not (region.host_mask >> requester) & 1:
        return line_bound(requester, None, table, env.model.regions, build)
    return line_bound(requester, region, table, env.model.regions, build, write_queue=partial_writes)


def port_retire(env, requester, pool=False):
    """R of an AXI port: how long its entry may stay busy after a piece's
    last response beat."""
    return retire_allowance(requester, env.model.regions, POOL if pool else HN)


@dataclass
class BurstBound:
    record: PinBurst
    others: int
    pieces: int
    latency: int
    bound: int


def burst_bounds(watch, bound_of, retire, since=0):
    """Every finished burst of a port from the cycle since, against its
    bound at the pins (latency bound, AXI bursts). bound_of(line) gives L
    of a piece on that line, and retire is the port's R. A turn takes
    U = L + max(R, 4 (m + 1) + 2).
    A read with its AR in cycle t ends by
    t + 4 + (K + 1) U + T(N) + 2 + 3 (m + 1) + n, with
    T(N) = (N - 1) (K + 1) U + L. A write whose first piece has its last W
    beat in cycle t_w ends by t_w + 3 + (K + 1) U + T(N) + 2 + K, with
    T(N) = (N - 1) (K + 2) U + L. L is the largest over the lines of the
    burst and of the K others outstanding with it, and m the longest piece
    among them. With older writes outstanding, t_w + 3 becomes the later of
    that and the B of the youngest older write. A read behind an older read
    of its ID starts at the later of t and that read's last beat."""
    rows = []
    done = [record for record in watch.bursts if record.end is not None and record.end >= since]
    for record in done:
        if record.burst.fault():
            continue
        others = [other for other in watch.bursts if other is not record and record.overlaps(other)]
        group = [record] + [other for other in others if not other.burst.fault()]
        pieces = record.burst.pieces()
        longest = max(count for member in group for _, _, count in member.burst.pieces())
        worst = max(bound_of(line) for member in group for line in member.burst.lines())
        turn = worst + max(retire, 4 * (longest + 1) + 2)
        count = len(others)
        turns = count + 1 if record.kind == "read" else count + 2
        whole = (len(pieces) - 1) * turns * turn + worst
        if record.kind == "read":
            ahead = [other.end for other in watch.bursts if other.kind == "read" and other.ident == record.ident
                     and other.start < record.start]
            start = max([record.start] + [end for end in ahead if end is not None])
            limit = 4 + (count + 1) * turn + whole + 2 + 3 * (longest + 1) + pieces[-1][2]
        else:
            ahead = [other.end for other in watch.bursts if other.kind == "write" and other.start < record.start]
            start = record.w_cycles[pieces[0][2] - 1]
            eligible = max([start + 3] + [end for end in ahead if end is not None])
            limit = eligible - start + (count + 1) * turn + whole + 2 + count
        rows.append(BurstBound(record, count, len(pieces), record.end - start, limit))
    return rows


def check_burst_bounds(env, rows, what):
    over = [row for row in rows if row.latency > row.bound]
    for row in over:
        env.log.error(f"{what}: {row.record} took {row.latency} cycles against {row.bound} "
                      f"({row.pieces} pieces, {row.others} other bursts)")
    if over:
        env.fail(f"{what}: {len(over)} bursts over their bound")
    if rows:
        closest = max(rows, key=lambda row: row.latency / row.bound)
        env.log.info(f"{what}: {len(rows)} bursts within their bounds, closest {closest.record} with "
                     f"{closest.latency} of {closest.bound} cycles")


# One long burst and many short ones on one port

async def check_finished(env, driver, entries, snoop, consecutive=True):
    """Reads beat by beat and writes by their B against the model, in
    address order, then the writes into the scoreboard. consecutive asks
    for the beats of each read piece on consecutive cycles, which holds
    while R is never paused."""
    for record, beats in entries:
        await record.done.wait()
        if record.cut:
            env.fail(f"{driver.name} {record} was cut")
    port = driver.port.index
    for record, beats in entries:
        if beats is None:
            check_read_with_model(env, record, model_read(env, port, record.burst, snoop), consecutive)
        else:
            expected = model_write(env, port, record.burst, beats, snoop)
            check_write_with_model(env, record, expected)
            commit_write(env, driver.name, record.burst, beats, expected)


def short_burst(rng, line, write):
    """One or two lines of 16-byte beats. Writes cover whole lines, so that
    no partial write can be queued toward DRAM ahead of a read."""
    if write:
        return Burst(address_of(line), rng.choice((4, 8)), 4, INCR)
    return Burst(address_of(line) + 16 * rng.randrange(4), rng.randint(1, 6), 4, INCR)


SERIAL_SHORTS = 8


async def long_read_with_short_bursts(env, driver, long_lines, short_lines, unmapped_line, seed, snoop=False):
    """A 256-beat read on ID 1 and, while it streams, short reads and writes
    on IDs 2 to 7. First one short burst at a time, then waves of four
    with IDs repeated inside a wave, where a DECERR burst behind an OKAY
    one on the same ID is answered first in the home and must still keep
    ID order at the port. Returns the long read and the short bursts."""
    rng = random.Random(seed)
    long_burst = Burst(address_of(long_lines[0]), 256, 4, INCR)
    if long_burst.lines() != list(long_lines):
        env.fail(f"{long_burst} does not cover the lines given for it")
    long_record = await driver.start_read(long_burst, 1, *attributes(snoop))
    entries = []
    free = list(short_lines)
    rng.shuffle(free)

    def next_short(ident, write, unmapped=False):
        line = unmapped_line if unmapped else free.pop()
        burst = short_burst(rng, line, write)
        if write:
            beats = fill_beats(burst, rng.getrandbits(32))
            return driver.start_write(burst, beats, ident, *attributes(snoop)), beats
        return driver.start_read(burst, ident, *attributes(snoop)), None

    for index in range(SERIAL_SHORTS):
        start, beats = next_short(2 + index % 6, bool(index % 2))
        record = await start
        entries.append((record, beats))
        await record.done.wait()
    for wave in range(3):
        batch = []
        for index in range(4):
            ident = 2 + (wave + index // 2) % 6
            start, beats = next_short(ident, bool(wave % 2), unmapped=index % 2 == 1 and wave > 0)
            batch.append((await start, beats))
        for record, _ in batch:
            await record.done.wait()
        entries += batch
    await long_record.done.wait()
    await check_finished(env, driver, [(long_record, None)] + entries, snoop)
    return long_record, [record for record, _ in entries]


# A short read can find the port's four tracker entries taken by pieces of
# the long read that have not reached their lookup, one more on offer, and
# one more offered after it becomes ready
OFFER_AHEAD = 6


def log_dram_reads(env):
    """(cycle, line) of every DRAM read the home issues, in order."""
    log = []
    accept = env.dram.accept_read

    def accept_read(cycle, ident, address):
        log.append((cycle, line_of(address)))
        accept(cycle, ident, address)

    env.dram.accept_read = accept_read
    return log


def check_offer_order(env, watch, dram_log, long_record, short_records):
    """A short read alone beside the long one (the first SERIAL_SHORTS
    bursts) that misses the SLC reaches DRAM behind at most OFFER_AHEAD
    lines of the long read issued after its AR, because the long read
    offers at most one more piece once the short one is ready. Short reads
    whose lines are all in the SLC are left out."""
    long_lines = set(long_record.burst.lines())
    counts = []
    for record in short_records[:SERIAL_SHORTS]:
        if record.kind != "read":
            continue
        pin = next(item for item in watch.bursts if item.kind == "read" and item.ident == record.ident
                   and item.burst == record.burst)
        own = set(record.burst.lines())
        issued = next((cycle for cycle, line in dram_log if line in own and cycle >= pin.start), None)
        if issued is None:
            continue
        ahead = sum(1 for cycle, line in dram_log if pin.start <= cycle < issued and line in long_lines)
        later = sum(1 for cycle, line in dram_log if cycle >= issued and line in long_lines)
        if later:
            counts.append(ahead)
        if ahead > OFFER_AHEAD:
            env.fail(f"{watch.name} {record}: {ahead} lines of the long read went to DRAM between its AR and its "
                     f"own line, more than {OFFER_AHEAD}")
    env.log.info(f"{watch.name}: lines of the long read ahead of each short read at DRAM: {counts}")
    if len(counts) < SERIAL_SHORTS // 2 - 1:
        env.fail(f"{watch.name}: only {len(counts)} short reads went to DRAM while the long read still had lines to go")


def check_out_of_order(env, name, long_record, short_records):
    """Short bursts of other IDs end while the long read streams."""
    before = [record for record in short_records if record.end_cycle < long_record.end_cycle]
    env.log.info(f"{name}: long read from cycle {long_record.first_cycle} to {long_record.end_cycle}, "
                 f"{len(before)} of {len(short_records)} short bursts done before it")
    if not before:
        env.fail(f"{name}: no short burst of another ID ended while the long read streamed")


# Sixteen long bursts outstanding on every port

LONG_SHAPES = [(4, 256), (4, 192), (4, 128), (4, 96), (4, 64), (3, 256), (2, 256), (4, 48)]
OUTSTANDING = 16


def long_burst(rng, page_line, size, beats):
    """A long INCR that starts in the first lines of a 4 KiB page, unaligned
    now and then, and stays in the page."""
    width = 1 << size
    address = address_of(page_line + rng.randrange(4)) + (rng.randrange(BEAT_BYTES) if rng.random() < 0.3 else 0)
    aligned = address - address % width
    room = (PAGE_BYTES - aligned % PAGE_BYTES) // width
    return Burst(address, min(beats, room), size, INCR)


async def sixteen_long_bursts(env, drivers, write_pages, read_pages, seed, snoop=False):
    """On every port at once, 16 long bursts with IDs 0 to 15, writes on even
    IDs into write_pages(port) and reads on odd IDs of read_pages(port),
    issued back to back so that all 16 are outstanding together, then one
    more that must wait for a place. Returns the pages written."""
    rng = random.Random(seed)
    watches = [PortWatch(env, driver.port.index) for driver in drivers]
    per_port = []
    for driver in drivers:
        port = driver.port.index
        writes, reads = list(write_pages(port)), list(read_pages(port))
        entries = []
        for ident in range(OUTSTANDING):
            size, beats = LONG_SHAPES[(ident + port) % len(LONG_SHAPES)]
            if ident % 2 == 0:
                burst = long_burst(rng, writes[ident // 2], size, beats)
                data = fill_beats(burst, rng.getrandbits(32), random_strobes(rng, burst))
                entries.append((driver.start_write(burst, data, ident, *attributes(snoop)), data))
            else:
                burst = long_burst(rng, reads[ident // 2], size, beats)
                entries.append((driver.start_read(burst, ident, *attributes(snoop)), None))
        extra = Burst(address_of(reads[0]), 4, 4, INCR)
        entries.append((driver.start_read(extra, 0, *attributes(snoop)), None))
        per_port.append(entries)
    started = []
    for driver, entries in zip(drivers, per_port):
        started.append((driver, [(await start, data) for start, data in entries]))
    for driver, entries in started:
        await check_finished(env, driver, entries, snoop, consecutive=False)
    for watch in watches:
        watch.stop()
        env.log.info(f"{watch.name}: at most {watch.peak} bursts outstanding")
        if watch.peak != OUTSTANDING:
            env.fail(f"{watch.name} held at most {watch.peak} bursts, not {OUTSTANDING}")
    return [page for driver in drivers for page in list(write_pages(driver.port.index))[:OUTSTANDING // 2]]


async def burst_image(env, drivers, lines):
    """The final image read back with long non-snoopable bursts spread over
    the given ports, after every dirty cluster line is written back. Every
    line must hold its newest write, and every line DRAM holds must be one
    that was written."""
    await env.quiesce(limit=40_000)
    if hasattr(env, "flush_clusters"):
        await env.flush_clusters()
    lines = sorted(line for line in set(lines) if line not in getattr(env, "unchecked", ()))
    runs = []
    for line in lines:
        run = runs[-1] if runs else None
        if run and line == run[-1] + 1 and line % (PAGE_BYTES // LINE_BYTES) and len(run) < 64:
            run.append(line)
        else:
            runs.append([line])

    async def worker(driver):
        while runs:
            run = runs.pop()
            record = await driver.read(Burst(address_of(run[0]), 4 * len(run), 4, INCR), 0, *NON_SNOOPABLE)
            if record.cut or any(record.responses):
                env.fail(f"image read {record} answered {record.responses}")
            for index, line in enumerate(run):
                data = b"".join(beat for beat, _ in record.beats[4 * index:4 * index + 4])
                env.scoreboard.check_final(line, data, where="image")

    tasks = [cocotb.start_soon(worker(driver)) for driver in drivers for _ in range(2)]
    for task in tasks:
        await task
    for line, data in env.dram.memory.items():
        if line in env.scoreboard.history and env.scoreboard.version_of(line, data) is None:
            env.fail(f"DRAM holds a value of {line:#x} that was never written")
    env.log.info(f"final image: {len(lines)} lines match the newest writes")
    env.finish()
