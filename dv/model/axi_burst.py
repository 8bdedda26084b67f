"""AXI4 bursts of the IO ports as line pieces, and their expected responses."""

from dataclasses import dataclass, field

from .encodings import BEAT_BYTES, LINE_BYTES, AxiResp, line_of

FIXED = 0
INCR = 1
WRAP = 2
BURST_NAMES = {FIXED: "FIXED", INCR: "INCR", WRAP: "WRAP"}

PAGE_BYTES = 4096
MAX_SIZE = 4
WRAP_LENGTHS = (2, 4, 8, 16)
MAX_INCR_BEATS = 256
MAX_FIXED_BEATS = 16
JUNK = 0xE0


@dataclass(frozen=True)
class Burst:
    """One burst as AW or AR carries it. beats is AxLEN + 1."""
    address: int
    beats: int
    size: int
    kind: int = INCR

    @property
    def width(self):
        return 1 << self.size

    def __str__(self):
        return (f"{BURST_NAMES.get(self.kind, self.kind)} of {self.beats} beats of {self.width} bytes "
                f"at {self.address:#x}")

    def beat_addresses(self):
        """Address of every beat, by the AXI rules for each burst type."""
        aligned = self.address - self.address % self.width
        if self.kind == FIXED:
            return [self.address] * self.beats
        if self.kind == WRAP:
            window = self.width * self.beats
            base = self.address - self.address % window
            return [base + (self.address - base + index * self.width) % window for index in range(self.beats)]
        return [self.address] + [aligned + index * self.width for index in range(1, self.beats)]

    def beat_bytes(self):
        """Byte addresses that each beat carries. Only the first beat of an
        unaligned INCR or FIXED burst starts inside its container."""
        result = []
        for address in self.beat_addresses():
            end = address - address % self.width + self.width
            result.append(list(range(address, end)))
        return result

    def fault(self):
        """Why the burst breaks the AXI4 rules, or None."""
        if self.size > MAX_SIZE:
            return "wider than the data bus"
        if self.kind == WRAP:
            if self.beats not in WRAP_LENGTHS:
                return "WRAP length other than 2, 4, 8 or 16"
            if self.address % self.width:
                return "WRAP start not aligned to its size"
        elif self.kind == FIXED:
            if self.beats > MAX_FIXED_BEATS:
                return "FIXED burst over 16 beats"
        elif self.kind == INCR:
            if self.beats > MAX_INCR_BEATS:
                return "INCR burst over 256 beats"
            aligned = self.address - self.address % self.width
            if aligned % PAGE_BYTES + self.beats * self.width > PAGE_BYTES:
                return "INCR crosses a 4 KiB boundary"
        else:
            return "reserved burst type"
        return None

    def beat_lines(self):
        return [line_of(address) for address in self.beat_addresses()]

    def pieces(self):
        """Runs of consecutive beats in one line, in beat order, as
        (line, first beat, beat count). A WRAP can reach a line twice."""
        result = []
        for index, line in enumerate(self.beat_lines()):
            if result and result[-1][0] == line:
                result[-1][2] += 1
            else:
                result.append([line, index, 1])
        return [tuple(piece) for piece in result]

    def lines(self):
        order = []
        for line, _, _ in self.pieces():
            if line not in order:
                order.append(line)
        return order


def lanes(address):
    return address % BEAT_BYTES


def beat_data(burst, values, strobes=None):
    """W beats (data, strobe) that write values[i] at the i-th byte address
    of the burst, lane by lane. strobes, when given, is one 16-bit mask per
    beat and may reach lanes the beat does not address, which carry junk."""
    beats = []
    position = 0
    for index, addresses in enumerate(burst.beat_bytes()):
        data = bytearray([JUNK | (index & 0xF)] * BEAT_BYTES)
        strobe = 0
        for address in addresses:
            data[lanes(address)] = values[position]
            strobe |= 1 << lanes(address)
            position += 1
        if strobes is not None:
            strobe = strobes[index]
        beats.append((bytes(data), strobe))
    return beats


def burst_byte_count(burst):
    return sum(len(addresses) for addresses in burst.beat_bytes())


def merge_piece(burst, beats, first, count):
    """(data, strobe) of one piece: its beats merged in beat order, later
    beats over earlier ones. Strobes outside a beat's own bytes are ignored."""
    buffer = bytearray(LINE_BYTES)
    mask = 0
    for addresses, (data, strobe) in list(zip(burst.beat_bytes(), beats))[first:first + count]:
        for address in addresses:
            lane = lanes(address)
            if (strobe >> lane) & 1:
                buffer[address % LINE_BYTES] = data[lane]
                mask |= 1 << (address % LINE_BYTES)
    return bytes(buffer), mask


def line_pieces(burst, beats):
    """[(line, data, strobe)] of a write burst, one per piece in beat order."""
    return [(line, *merge_piece(burst, beats, first, count)) for line, first, count in burst.pieces()]


def chunk(line_data, address):
    """The 16-byte chunk of a line that holds address, as an R beat carries it."""
    start = address % LINE_BYTES - address % BEAT_BYTES
    return line_data[start:start + BEAT_BYTES]


def burst_response(responses):
    """One B for a write burst: DECERR over SLVERR over OKAY."""
    if AxiResp.DECERR in responses:
        return AxiResp.DECERR
    if AxiResp.SLVERR in responses:
        return AxiResp.SLVERR
    return AxiResp.OKAY


@dataclass
class BurstResult:
    """Expected outcome of one burst: each piece's response and outcome, each
    beat's response and, for reads, each beat's 16 bytes."""
    responses: list = field(default_factory=list)
    outcomes: list = field(default_factory=list)
    beat_responses: list = field(default_factory=list)
    beat_data: list = field(default_factory=list)
    fault: str = None

    @property
    def bresp(self):
        return AxiResp.SLVERR if self.fault else burst_response(self.responses)


def model_read_burst(model, port, burst, snoopable, dram_errors=()):
    """Serve a read burst piece by piece in beat order."""
    result = BurstResult(fault=burst.fault())
    if result.fault:
        result.beat_responses = [AxiResp.SLVERR] * burst.beats
        result.beat_data = [bytes(BEAT_BYTES)] * burst.beats
        return result
    addresses = burst.beat_addresses()
    for line, first, count in burst.pieces():
        resp, outcome = model.io_read_line(port, line, snoopable, dram_error=line in dram_errors)
        result.responses.append(resp)
        result.outcomes.append(outcome)
        for index in range(first, first + count):
            result.beat_responses.append(resp)
            if resp == AxiResp.OKAY:
                result.beat_data.append(chunk(outcome.data, addresses[index]))
            else:
                result.beat_data.append(bytes(BEAT_BYTES))
    return result


def model_write_burst(model, port, burst, beats, snoopable, dram_errors=()):
    """Serve a write burst piece by piece in beat order."""
    result = BurstResult(fault=burst.fault())
    if result.fault:
        return result
    for line, data, strobe in line_pieces(burst, beats):
        resp, outcome = model.io_write_line(port, line, data, strobe, snoopable, dram_error=line in dram_errors)
        result.responses.append(resp)
        result.outcomes.append(outcome)
    return result
