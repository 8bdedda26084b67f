"""AXI4 DRAM slave with bounded latency, backpressure and error responses."""

from collections import deque
from dataclasses import dataclass, field

from units.memory.memory_model import BEATS, CheckFailure, beat_of, initial_line, merge

RESP_OKAY = 0
RESP_SLVERR = 2


@dataclass
class DramConfig:
    """Latencies count from the first cycle of AxVALID, as the DRAM contract does."""
    max_latency: int = 40
    min_latency: int = 1
    worst: bool = False
    aw_ready: float = 1.0
    w_ready: float = 1.0
    ar_ready: float = 1.0
    r_valid: float = 1.0
    b_valid: float = 1.0
    read_errors: float = 0.0
    write_errors: float = 0.0
    interleave: bool = True


@dataclass
class ReadBurst:
    ident: int
    line: int
    accepted: int
    due: int
    error: bool
    first_valid: int
    beat: int = 0
    data: int = None


@dataclass
class WriteBurst:
    line: int
    first_valid: int
    accepted: int
    ident: int = 0
    beats: list = field(default_factory=list)
    data: int = None
    due: int = None
    error: bool = False


class DramModel:
    def __init__(self, rng, seed, config):
        self.rng = rng
        self.seed = seed
        self.config = config
        self.memory = {}
        self.reset()
        self.reads_done = 0
        self.writes_done = 0
        self.read_latency_max = 0
        self.write_latency_max = 0

    def reset(self):
        self.reads = {}
        self.r_hold = None
        self.ar_first = None
        self.aw_first = None
        self.aw_queue = deque()
        self.w_beats = deque()
        self.b_queue = []
        self.b_hold = None
        self.write_lines = {}

    def line(self, line):
        if line not in self.memory:
            self.memory[line] = initial_line(self.seed, line)
        return self.memory[line]

    def chance(self, probability):
        return probability >= 1.0 or self.rng.random() < probability

    def latency(self):
        if self.config.worst:
            return self.config.max_latency
        return self.rng.randint(self.config.min_latency, self.config.max_latency)

    # Outputs for the coming cycle

    def drive(self, cycle):
        config = self.config
        out = {"aw_ready": int(self.chance(config.aw_ready)),
               "w_ready": int(self.chance(config.w_ready)),
               "ar_ready": int(self.chance(config.ar_ready))}

        if self.r_hold is None:
            self.r_hold = self.pick_read(cycle)
        burst = self.r_hold
        if burst is None:
            out.update(r_valid=0, r_id=0, r_data=0, r_resp=0, r_last=0)
        else:
            if burst.data is None:
                # Read data is taken at the first beat, so a write that DRAM was
                # allowed to pass shows up in the data as well as in the order check
                burst.data = (self.rng.getrandbits(512) if burst.error
                              else self.line(burst.line))
            out.update(r_valid=1, r_id=burst.ident, r_data=beat_of(burst.data, burst.beat),
                       r_resp=RESP_SLVERR if burst.error else RESP_OKAY,
                       r_last=int(burst.beat == BEATS - 1))

        if self.b_hold is None and self.chance(config.b_valid):
            # Responses keep their order within a write ID only
            heads = {}
            for burst in self.b_queue:
                heads.setdefault(burst.ident, burst)
            due = [burst for burst in heads.values() if burst.due <= cycle]
            if due:
                self.b_hold = self.rng.choice(due)
        if self.b_hold is None:
            out.update(b_valid=0, b_id=0, b_resp=0)
        else:
            out.update(b_valid=1, b_id=self.b_hold.ident,
                       b_resp=RESP_SLVERR if self.b_hold.error else RESP_OKAY)
        return out

    def pick_read(self, cycle):
        ready = [b for b in self.reads.values() if b.due <= cycle]
        if not ready or not self.chance(self.config.r_valid):
            return None
        started = [b for b in ready if b.beat > 0]
        if started and not self.config.interleave:
            return started[0]
        if self.config.interleave:
            return self.rng.choice(ready)
        return min(ready, key=lambda b: b.due)

    # Handshakes seen at the end of a cycle

    def sample(self, cycle, s):
        """Take this cycle's handshakes and return them as events.

        A B or a last R beat in the same cycle as an AR or AW of the same line
        ends before the new burst starts, so those are taken first."""
        if s["ar_valid"] and self.ar_first is None:
            self.ar_first = cycle
        if s["aw_valid"] and self.aw_first is None:
            self.aw_first = cycle

        events = []
        if s["b_valid"] and s["b_ready"]:
            burst = self.b_hold
            self.b_queue.remove(burst)
            self.b_hold = None
            self.write_lines[burst.line].remove(burst.accepted)
            self.memory[burst.line] = burst.data
            self.writes_done += 1
            self.write_latency_max = max(self.write_latency_max, cycle - burst.first_valid)
            events.append(("b", burst.line, burst.error, burst.ident))
        if s["r_valid"] and s["r_ready"]:
            events.append(self.send_beat(cycle))
        if s["ar_valid"] and s["ar_ready"]:
            events.append(self.accept_read(cycle, s))
        if s["aw_valid"] and s["aw_ready"]:
            events.append(self.accept_write(cycle, s))
        if s["w_valid"] and s["w_ready"]:
            self.w_beats.append((s["w_data"], s["w_strb"]))
            events.append(("w", s["w_data"], s["w_strb"], s["w_last"]))
            self.complete_writes(cycle)
        return events

    def accept_read(self, cycle, s):
        line = s["ar_addr"] >> 6
        ident = s["ar_id"]
        if ident in self.reads:
            raise CheckFailure(cycle, f"AR with ARID {ident} for line {line:#x}",
                               "one outstanding DRAM read per ARID",
                               f"ARID {ident} still has line {self.reads[ident].line:#x} open")
        # A read offered before the write's AW may still be taken after it
        if any(accepted < self.ar_first for accepted in self.write_lines.get(line, [])):
            raise CheckFailure(cycle, f"AR for line {line:#x} (ARID {ident})",
                               "no DRAM read offered while a write of the line is outstanding",
                               "a write of the line had AW accepted before ARVALID and no B yet")
        due = max(cycle + 1, self.ar_first + self.latency() - (BEATS - 1))
        error = self.rng.random() < self.config.read_errors
        self.reads[ident] = ReadBurst(ident, line, cycle, due, error, self.ar_first)
        self.ar_first = None
        return ("ar", ident, line, error)

    def send_beat(self, cycle):
        burst = self.r_hold
        self.r_hold = None
        burst.beat += 1
        if burst.beat == BEATS:
            del self.reads[burst.ident]
            self.reads_done += 1
            self.read_latency_max = max(self.read_latency_max, cycle - burst.first_valid)
        return ("r", burst.ident, burst.beat - 1, burst.error)

    def accept_write(self, cycle, s):
        # A write may pass a read of its line still at DRAM, whose data the
        # home drops, so its order against that read is free
        line = s["aw_addr"] >> 6
        self.aw_queue.append(WriteBurst(line, self.aw_first, cycle, s["aw_id"]))
        self.write_lines.setdefault(line, []).append(cycle)
        self.aw_first = None
        self.complete_writes(cycle)
        return ("aw", line)

    def complete_writes(self, cycle):
        """A write takes effect at its B, so writes on different IDs may land in
        either order."""
        while self.aw_queue and len(self.w_beats) >= BEATS:
            burst = self.aw_queue.popleft()
            data = 0
            strobes = 0
            for beat in range(BEATS):
                beat_data, strb = self.w_beats.popleft()
                data |= beat_data << (128 * beat)
                strobes |= strb << (16 * beat)
            burst.data = merge(self.line(burst.line), data, strobes)
            target = burst.first_valid + self.latency()
            burst.due = max(cycle + 1, target)
            burst.error = self.rng.random() < self.config.write_errors
            self.b_queue.append(burst)
