"""DRAM controller model on the home's AXI4 master, with bounded latency."""

import random
from dataclasses import dataclass, field

from model.encodings import LINE_BYTES, AxiResp, initial_line, line_of

READ_LIMIT = 40
WRITE_LIMIT = 40
# Acceptance rule of the DRAM contract
MAX_OUTSTANDING = 16
FULL_STROBE = (1 << 16) - 1


@dataclass
class Read:
    ident: int
    line: int
    valid_since: int
    accepted: int
    start: int
    data: bytes
    resp: AxiResp
    beat: int = 0
    stalled: int = 0
    beat_resps: list = None


@dataclass
class Write:
    line: int
    valid_since: int
    accepted: int
    ident: int = 0
    beats: list = field(default_factory=list)
    due: int = None
    resp: AxiResp = AxiResp.OKAY
    data: bytes = None


class Pins:
    def __init__(self, dut):
        self.dut = dut
        self.handles = {}
        self.last = {}

    def read(self, name):
        if name not in self.handles:
            self.handles[name] = getattr(self.dut, "dram_" + name)
        return int(self.handles[name].value)

    def write(self, name, value):
        if self.last.get(name) != value:
            if name not in self.handles:
                self.handles[name] = getattr(self.dut, "dram_" + name)
            self.handles[name].value = value
            self.last[name] = value


class DramModel:
    """Reads return their last beat and writes their response within the
    limits, counted from the first cycle of ARVALID or AWVALID. Cycles in
    which the home holds RREADY low do not count. ARREADY and AWREADY come
    within one cycle of VALID while fewer than 16 reads or writes are
    outstanding, and WREADY stays high inside a burst. With stalls on, a
    ready is low in the first cycle of VALID now and then."""

    def __init__(self, env, seed, stalls=False, read_limit=READ_LIMIT, write_limit=WRITE_LIMIT):
        self.env = env
        self.rng = random.Random(seed)
        self.pins = Pins(env.dut)
        self.stalls = stalls
        self.read_limit = read_limit
        self.write_limit = write_limit
        self.memory = {}
        self.read_errors = set()
        self.write_errors = set()
        # Reads of these lines answer each beat with its own response, and
        # failed writes answer with write_error_resp
        self.read_beat_resps = {}
        # Reads of these lines start their data in the given cycle, whatever
        # the read limit, for tests of a controller slower than its rule
        self.read_start_at = {}
        self.write_error_resp = AxiResp.SLVERR
        self.reads_by_line = {}
        self.writes_by_line = {}
        self.max_read_latency = 0
        self.max_write_latency = 0
        self.reads_done = 0
        self.writes_done = 0
        self.write_log = []
        self.response_log = []
        # Reads of these lines end exactly at the read limit, and with slowest
        # set every other read and every write response comes as late as the
        # transfers ahead of it allow
        self.exact_lines = set()
        self.slowest = False
        self.exact_latencies = []
        # With at_limit set every read ends as late as the read limit and the
        # reads ahead of it on R allow, which is exactly 40 cycles for a read
        # that has the channel to itself. With late_writes every write
        # response comes as late as the write limit allows.
        self.at_limit = False
        self.late_writes = False
        # ARREADY stays low before this cycle, and a read's limit then counts
        # from the cycle the hold ends. Every accepted AR is logged as
        # (cycle, ARID, line).
        self.hold_reads_until = 0
        self.ar_log = []
        # With read_latency set, a callable giving each read the cycles from
        # ARVALID to its last beat, as far as the reads ahead of it allow
        self.read_latency = None
        self.checker = DramChecker(self)
        self.reset_state()

    def reset_state(self):
        self.reads = []
        self.current = None
        self.stall_cycles = 0
        self.ar_since = None
        self.aw_since = None
        self.addresses = []
        self.beats = []
        self.bursts = []
        self.first_beat = None
        self.responses = []
        self.b_current = None
        self.w_since = None
        self.ready = {"arready": 0, "awready": 0, "wready": 0}
        self.checker.reset()

    def on_reset(self):
        """The controller is reset with the home. Completed writes stay in
        memory, anything in flight is dropped."""
        self.reset_state()
        for name in ("arready", "awready", "wready", "rvalid", "bvalid"):
            self.pins.write(name, 0)

    def line(self, line):
        return self.memory.get(line, initial_line(line))

    def image(self, lines):
        return {line: self.line(line) for line in lines}

    def fail(self, message):
        self.env.fail(f"dram: {message}")

    # One clock edge: sample what happened in cycle - 1, drive cycle

    def edge(self, cycle):
        last = cycle - 1
        pins = self.pins
        activity = int(self.env.dut.tb_dram_activity.value)
        arvalid = activity & 1
        awvalid = activity & 2
        wvalid = activity & 4
        rready = activity & 8
        bready = activity & 16
        self.checker.sample(last, arvalid, awvalid, wvalid, rready, bready)

        if arvalid and self.ar_since is None:
            self.ar_since = last
        if arvalid and self.ready["arready"]:
            self.accept_read(last, pins.read("arid"), pins.read("araddr"))
            self.ar_since = None

        if awvalid and self.aw_since is None:
            self.aw_since = last
        if awvalid and self.ready["awready"]:
            address = pins.read("awaddr")
            if address % LINE_BYTES:
                self.fail(f"write to unaligned address {address:#x}")
            self.addresses.append(Write(line_of(address), self.aw_since, last, pins.read("awid")))
            self.aw_since = None
            self.pair()

        if wvalid and self.w_since is None:
            self.w_since = last
        if wvalid and self.ready["wready"]:
            self.w_since = None
            self.accept_beat(last, pins.read("wdata"), pins.read("wstrb"), pins.read("wlast"))

        if self.current is not None and self.pins.last.get("rvalid"):
            if rready:
                self.current.beat += 1
                if self.current.beat == 4:
                    self.finish_read(self.current, last)
                    self.current = None
            else:
                # the home holding RREADY low delays every read behind this one too
                self.stall_cycles += 1

        if self.b_current is not None and self.pins.last.get("bvalid") and bready:
            write = self.b_current
            self.responses.remove(write)
            self.b_current = None
            # A write takes effect at its response, so writes of different IDs
            # may land in either order
            if write.resp == AxiResp.OKAY:
                self.memory[write.line] = write.data
            self.writes_by_line[write.line] = self.writes_by_line.get(write.line, 0) + 1
            self.response_log.append((last, write.line))
            latency = last - write.valid_since
            self.max_write_latency = max(self.max_write_latency, latency)
            if latency > self.write_limit:
                self.fail(f"write response of {write.line:#x} after {latency} cycles")
            self.writes_done += 1

        self.drive(cycle)

    def accept_read(self, cycle, ident, address):
        if address % LINE_BYTES:
            self.fail(f"read of unaligned address {address:#x}")
        line = line_of(address)
        self.ar_log.append((cycle, ident, line))
        if getattr(self.env, "trace", False):
            self.env.note(f"DRAM read of {line:#x} on ARID {ident}")
        since = max(self.ar_since, self.hold_reads_until)
        # Leave four beats of channel time for every read ahead of this one,
        # and for a later read that may hold the channel when this one is due.
        ahead = len(self.reads) + (self.current is not None) + 1
        latest = since + self.read_limit - 4 - 4 * ahead
        earliest = cycle + 2
        start = self.rng.randint(earliest, max(earliest, latest))
        if line in self.read_start_at:
            start = max(earliest, self.read_start_at[line])
        elif line in self.exact_lines:
            start = since + self.read_limit - 3
        elif self.at_limit:
            start = None
        elif self.slowest:
            start = max(earliest, latest)
        elif self.read_latency is not None:
            start = min(max(earliest, since + self.read_latency() - 3), max(earliest, latest))
        resp = AxiResp.SLVERR if line in self.read_errors else AxiResp.OKAY
        self.reads.append(Read(ident, line, since, cycle, start, self.line(line), resp,
                               stalled=-self.stall_cycles, beat_resps=self.read_beat_resps.get(line)))

        self.reads_by_line[line] = self.reads_by_line.get(line, 0) + 1

    def finish_read(self, read, cycle):
        read.stalled += self.stall_cycles
        latency = cycle - read.valid_since - read.stalled
        self.max_read_latency = max(self.max_read_latency, latency)
        if read.line in self.exact_lines:
            self.exact_latencies.append((read.line, latency))
        if latency > self.read_limit:
            self.fail(f"read of {read.line:#x} took {latency} cycles: ARVALID from {read.valid_since}, "
                      f"accepted {read.accepted}, due {read.start}, last beat {cycle}, {read.stalled} "
                      f"cycles without RREADY")
        self.reads_done += 1

    def accept_beat(self, cycle, data, strobe, last):
        if not self.beats:
            self.first_beat = cycle
        self.beats.append((data, strobe))
        if len(self.beats) > 4:
            self.fail("write burst longer than four beats")
        if last:
            if len(self.beats) != 4:
                self.fail(f"write burst of {len(self.beats)} beats")
            self.bursts.append((cycle, self.first_beat, self.beats))
            self.beats = []
        self.pair()

    def pair(self):
        """Write data may lead its address, so bursts and addresses meet here."""
        while self.addresses and self.bursts:
            write = self.addresses.pop(0)
            cycle, first_beat, write.beats = self.bursts.pop(0)
            # the limit runs from the address or the first data beat,
            # whichever came later
            write.valid_since = max(write.valid_since, first_beat)
            self.apply_write(write, max(cycle, write.accepted))

    def apply_write(self, write, cycle):
        old = bytearray(self.line(write.line))
        for beat, (data, strobe) in enumerate(write.beats):
            chunk = data.to_bytes(16, "little")
            for byte in range(16):
                if (strobe >> byte) & 1:
                    old[16 * beat + byte] = chunk[byte]
        if write.line in self.write_errors:
            write.resp = self.write_error_resp
        write.data = bytes(old)
        self.write_log.append((cycle, write.line, write.data))
        if getattr(self.env, "trace", False):
            self.env.note(f"DRAM write of {write.line:#x} with {write.data[:8].hex()}..")
        latest = write.valid_since + self.write_limit - 1 - len(self.responses)
        write.due = self.rng.randint(cycle + 1, max(cycle + 1, latest))
        if self.slowest or self.late_writes:
            write.due = max(cycle + 1, latest)
        self.responses.append(write)

    def set_ready(self, name, room, owed):
        """Ready is owed when VALID was already waiting in the last cycle, or
        for WREADY from an AW handshake to the last beat of its burst. Only a
        ready that is not owed may stall."""
        ready = int(room)
        if room and not owed and self.stalls and self.rng.random() < 0.25:
            ready = 0
        self.ready[name] = ready
        self.pins.write(name, ready)

    def schedule_edge(self):
        """Place every waiting read as late as its limit allows, latest
        deadline first, so that a read never pushes one behind it past the
        limit. Cycles without RREADY so far move a read's deadline."""
        following = None
        waiting = sorted(self.reads, key=lambda read: read.valid_since + read.stalled, reverse=True)
        for read in waiting:
            end = read.valid_since + self.read_limit + read.stalled + self.stall_cycles
            if following is not None:
                end = min(end, following - 1)
            read.start = end - 3
            following = read.start

    def drive(self, cycle):
        pins = self.pins
        reads = len(self.reads) + (self.current is not None)
        writes = len(self.addresses) + len(self.responses)
        self.set_ready("arready", reads < MAX_OUTSTANDING and cycle >= self.hold_reads_until,
                       self.ar_since is not None)
        self.set_ready("awready", writes < MAX_OUTSTANDING, self.aw_since is not None)
        self.set_ready("wready", True, self.w_since is not None or bool(self.beats) or bool(self.addresses))

        if self.current is None:
            if self.at_limit:
                self.schedule_edge()
            oldest = {}
            for read in self.reads:
                oldest.setdefault(read.ident, read)
            due = [read for read in oldest.values() if read.start is not None and read.start <= cycle]
            if due:
                self.current = min(due, key=lambda read: read.valid_since)
                self.reads.remove(self.current)

        if self.current is not None:
            read = self.current
            pins.write("rvalid", 1)
            pins.write("rid", read.ident)
            pins.write("rdata", int.from_bytes(read.data[16 * read.beat:16 * read.beat + 16], "little"))
            pins.write("rresp", int(read.beat_resps[read.beat] if read.beat_resps else read.resp))
            pins.write("rlast", int(read.beat == 3))
        else:
            pins.write("rvalid", 0)

        # Responses keep their order within an ID. Across IDs the one due first
        # goes first, and a tie goes either way.
        if self.b_current is None:
            heads = {}
            for write in self.responses:
                heads.setdefault(write.ident, write)
            due = [write for write in heads.values() if write.due <= cycle]
            if due:
                first = min(write.due for write in due)
                self.b_current = self.rng.choice([write for write in due if write.due == first])
        if self.b_current is not None:
            pins.write("bvalid", 1)
            pins.write("bid", self.b_current.ident)
            pins.write("bresp", int(self.b_current.resp))
        else:
            pins.write("bvalid", 0)


class DramChecker:
    """Rules of the DRAM master seen at the pins. A read is in flight from
    its first cycle of ARVALID to its last R handshake and a write from its
    first cycle of AWVALID to its B handshake, both cycles included. No read
    may start while a write of its line is in flight. A write may start
    over a read of its line, whose data the home then drops, and overlaps
    counts those."""

    def __init__(self, dram):
        self.dram = dram
        self.pins = dram.pins
        self.reset()

    def reset(self):
        self.reads = {}
        self.writes = []
        self.bursts_owed = 0
        self.ar_waiting = None
        self.aw_waiting = None
        # Most of the home leaves reset two cycles after rst_ni through its
        # synchronizer, so the readies are checked from the third cycle on
        self.settle = 3
        self.reads_checked = 0
        self.writes_checked = 0
        self.overlaps = 0

    def fail(self, last, message):
        self.dram.fail(f"cycle {last}: {message}")

    def sample(self, last, arvalid, awvalid, wvalid, rready, bready):
        pins = self.pins
        ar_line = line_of(pins.read("araddr")) if arvalid else None
        aw_line = line_of(pins.read("awaddr")) if awvalid else None
        reading = {line for line, _ in self.reads.values()}
        if self.ar_waiting is not None:
            reading.add(self.ar_waiting[0])
        writing = {line: since for line, since, _ in self.writes}
        if self.aw_waiting is not None:
            writing[self.aw_waiting[0]] = self.aw_waiting[1]

        # New requests against what is outstanding
        if arvalid and self.ar_waiting is None:
            ident = pins.read("arid")
            if ar_line in writing:
                self.fail(last, f"read of {ar_line:#x} issued while a write of the line, offered in cycle "
                                f"{writing[ar_line]}, is outstanding")
            if ident in self.reads:
                self.fail(last, f"ARID {ident} reused while its read of {self.reads[ident][0]:#x} is outstanding")
            self.reads_checked += 1
        if awvalid and self.aw_waiting is None:
            if aw_line in reading:
                self.overlaps += 1
            ident = pins.read("awid")
            crossing = [since for line, since, other in self.writes if line == aw_line and other != ident]
            if crossing:
                self.fail(last, f"write of {aw_line:#x} on AWID {ident} offered while a write of the line "
                                f"on the other ID, offered in cycle {crossing[0]}, is outstanding")
            if self.bursts_owed > 1:
                self.fail(last, f"write of {aw_line:#x} offered while {self.bursts_owed} AWs wait for the end "
                                f"of their W bursts")
            self.writes_checked += 1
        if arvalid and awvalid and ar_line == aw_line:
            self.fail(last, f"read and write of {ar_line:#x} offered in the same cycle")
        if wvalid and pins.read("wstrb") != FULL_STROBE:
            self.fail(last, f"write beat with strobes {pins.read('wstrb'):#06x}")
        if self.settle:
            self.settle -= 1
        else:
            if not bready:
                self.fail(last, "BREADY low")
            if not rready:
                self.fail(last, "RREADY low")

        # Handshakes of this cycle
        if arvalid:
            since = last if self.ar_waiting is None else self.ar_waiting[1]
            if self.dram.ready["arready"]:
                self.reads[pins.read("arid")] = (ar_line, since)
                self.ar_waiting = None
            else:
                self.ar_waiting = (ar_line, since)
        if wvalid and self.dram.ready["wready"] and pins.read("wlast"):
            self.bursts_owed -= 1
        if awvalid:
            since = last if self.aw_waiting is None else self.aw_waiting[1]
            if self.dram.ready["awready"]:
                self.bursts_owed += 1
                self.writes.append((aw_line, since, pins.read("awid")))
                self.aw_waiting = None
            else:
                self.aw_waiting = (aw_line, since)
        if pins.last.get("rvalid") and rready and pins.last.get("rlast"):
            self.reads.pop(pins.last.get("rid"), None)
        if pins.last.get("bvalid") and bready:
            ident = pins.last.get("bid")
            oldest = next((item for item in self.writes if item[2] == ident), None)
            if oldest is None:
                self.fail(last, f"write response on BID {ident} with no write of that ID outstanding")
            else:
                self.writes.remove(oldest)
