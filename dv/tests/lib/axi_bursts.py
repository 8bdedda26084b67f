"""AXI4 bursts put on the wires beat by beat, with every R beat and B kept per burst."""

import random
from collections import defaultdict, deque

import cocotb
from cocotb.triggers import Event, FallingEdge, Lock, RisingEdge
from cocotbext.axi.axi_master import AxiReadRespCmd, AxiWriteRespCmd

from model.axi_burst import FIXED, INCR, PAGE_BYTES, WRAP, Burst, beat_data, burst_byte_count, line_pieces, \
    model_read_burst, model_write_burst
from model.encodings import BEAT_BYTES, LINE_BYTES, AxiResp, address_of, merge

from .registers import STATUS, STATUS_INIT_DONE

PROT = 0b010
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


def check_read_with_model(env, record, expected):
    """Exact check of a read served alone: every beat's response and data.
    With R never paused, the beats of a piece come on consecutive cycles."""
    check_beat_responses(env, record, expected.beat_responses)
    for index, ((data, _), want) in enumerate(zip(record.beats, expected.beat_data)):
        if data != want:
            env.fail(f"{record}: beat {index} carried {data.hex()}, expected {want.hex()}")
    if expected.fault:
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
