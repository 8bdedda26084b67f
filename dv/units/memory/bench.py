"""Drivers, monitors and scoreboard for the SLC data banks and the memory port."""

import random
from collections import Counter, deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from units.memory.dram import DramConfig, DramModel
from units.memory.memory_model import (ACCESS_NAME, BEATS, ERR_DATA, ERR_OKAY, FULL_STRB,
                                       KIND_NO_ALLOC, KIND_PERSIST, KIND_VICTIM, LINE_BYTES,
                                       SLC_READ_TO_ENTRY, SLC_READ_TO_VICTIM, SLC_WRITE,
                                       CheckFailure, MemoryModel, SlcDataModel, VictimBuffer, Write,
                                       beat_of, byte_mask, differing_bytes, short)

LINE_ADDR_BITS = 34
NUM_ENTRIES = 16
BEAT_STRB_MASK = 0xFFFF

OUTPUTS = ("slc_req_ready", "slc_rsp_valid", "victim_valid", "victim_ready",
           "victim_line_valid", "rd_data_valid", "queue_line_valid", "wr_ready",
           "wr_done_valid", "aw_valid", "w_valid", "b_ready", "ar_valid", "r_ready",
           "write_error", "read_error")
QUIET_IN_RESET = ("slc_rsp_valid", "victim_valid", "victim_line_valid", "rd_data_valid",
                  "queue_line_valid", "wr_done_valid", "aw_valid", "w_valid", "ar_valid",
                  "write_error", "read_error")
DRAM_INPUTS = ("aw_ready", "w_ready", "ar_ready", "r_valid", "r_id", "r_data", "r_resp",
               "r_last", "b_valid", "b_id", "b_resp")


@dataclass
class SlcRequest:
    access: int
    line: int
    way: int
    entry: int = 0
    data: int = 0
    strb: int = 0
    at: int = 0
    accepted: int = None

    def describe(self):
        text = f"{ACCESS_NAME[self.access]} entry {self.entry} line {self.line:#x} way {self.way}"
        if self.access == SLC_WRITE:
            text += f" strb {self.strb:016x} data {short(self.data)}"
        return text


@dataclass
class WriteRequest:
    kind: int
    entry: int
    line: int
    data: int
    strb: int = FULL_STRB
    at: int = 0
    accepted: int = None
    record: object = None


@dataclass
class ReadRequest:
    entry: int
    line: int
    at: int = 0
    time_critical: int = 0
    accepted: int = None
    record: object = None


class MemoryBench:
    def __init__(self, dut, config=None, limit=20000):
        self.dut = dut
        self.seed = cocotb.RANDOM_SEED
        self.rng = random.Random(self.seed)
        self.slc_kib = int(dut.SlcKib.value)
        self.victim_depth = int(dut.VictimDepth.value)
        self.write_depth = int(dut.WriteDepth.value)
        self.victim_slots = self.victim_depth + 2
        self.slc = SlcDataModel(self.slc_kib)
        self.memory = MemoryModel(self.seed)
        self.dram = DramModel(random.Random(self.seed + 1), self.seed, config or DramConfig())
        self.victims = VictimBuffer()
        self.handles = {}
        self.limit = limit
        self.cycle = 0
        self.in_reset = True
        self.release = False
        self.failure = None
        self.generator = None

        self.slc_queue = deque()
        self.slc_item = None
        self.wr_queue = deque()
        self.wr_item = None
        self.rd_queue = deque()
        self.rd_item = None

        self.slc_expected = deque()
        self.reads = {}
        self.persists = []
        self.aw_sent = []
        self.w_count = 0
        self.w_burst = []
        self.previous = {}
        self.drained_last = Counter()
        self.read_errors = []
        self.write_errors = []
        self.reset_readies = {}

        # Event log of some lines, or of all (+trace=0x601,0x602 or +trace=all)
        traced = str(cocotb.plusargs.get("trace", ""))
        self.trace_all = traced == "all"
        self.traced = set() if self.trace_all else {int(x, 0) for x in traced.split(",") if x}

        self.stats = Counter()
        self.occupancy_max = 0
        self.read_latency_max = 0
        self.ready_drops = Counter()

    # Clock, reset and the cycle loop

    async def start(self, reset_cycles=4):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.rst_n.value = 0
        self.drive_idle()
        cocotb.start_soon(self.loop())
        await self.reset(reset_cycles, first=True)

    async def reset(self, cycles, first=False, first_requests=None):
        """Hold reset for some cycles. Everything in flight is dropped on both sides.

        first_requests() may queue requests for the first cycle out of reset."""
        self.in_reset = True
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await self.next_cycle()
        if not first:
            self.forget_in_flight()
        if first_requests is not None:
            first_requests()
        self.release = True
        while self.in_reset:
            await self.next_cycle()

    def forget_in_flight(self):
        """Start the reference again from what DRAM holds after a reset."""
        self.dram.reset()
        self.memory = MemoryModel(self.seed)
        for line, data in self.dram.memory.items():
            self.memory.image[line] = data
            self.memory.known[line] = FULL_STRB
        self.slc.forget()
        self.victims = VictimBuffer()
        self.slc_queue.clear()
        self.wr_queue.clear()
        self.rd_queue.clear()
        self.slc_item = self.wr_item = self.rd_item = None
        self.slc_expected.clear()
        self.reads.clear()
        self.persists = []
        self.aw_sent = []
        self.w_count = 0
        self.w_burst = []
        self.previous = {}
        self.drained_last = Counter()
        self.read_errors = []
        self.write_errors = []

    async def loop(self):
        clk = self.dut.clk
        while True:
            await RisingEdge(clk)
            self.cycle += 1
            if self.release:
                # Released right after an edge, so this cycle is the first out of reset
                self.dut.rst_n.value = 1
                self.in_reset = False
                self.release = False
            if self.failure is not None:
                self.drive_idle()
                continue
            try:
                self.drive()
                await ReadOnly()
                self.sample()
            except CheckFailure as failure:
                self.failure = failure
                self.dut._log.error(str(failure))

    async def next_cycle(self):
        cycle = self.cycle
        while self.cycle == cycle:
            await RisingEdge(self.dut.clk)
        self.check()

    def check(self):
        if self.failure is not None:
            raise self.failure
        if self.cycle > self.limit:
            raise CheckFailure(self.cycle, "test run", f"end within {self.limit} cycles",
                               f"still running: {self.status()}")

    async def cycles(self, count):
        for _ in range(count):
            await self.next_cycle()

    async def until(self, condition, limit=2000, what="condition"):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise CheckFailure(self.cycle, f"waiting for {what}",
                                   f"within {limit} cycles", f"not reached: {self.status()}")
            await self.next_cycle()

    def status(self):
        waiting = [f"entry {e} line {r.line:#x} beats {len(r.beats)}" for e, r in
                   self.reads.items()]
        return (f"reads open [{', '.join(waiting)}], victims {len(self.victims)}, "
                f"queue {len(self.memory.outstanding())}, slc queue {len(self.slc_queue)}, "
                f"wr queue {len(self.wr_queue)}")

    def idle(self):
        return (not self.slc_queue and self.slc_item is None and not self.wr_queue
                and self.wr_item is None and not self.rd_queue and self.rd_item is None
                and not self.slc_expected and not self.reads and not self.victims.entries
                and all(w.b_cycle is not None or w.dropped for w in self.memory.writes)
                and all(p.done is not None for p in self.persists))

    async def drain(self, limit=4000):
        await self.until(self.idle, limit, "all traffic to finish")
        await self.cycles(4)
        self.final_checks()

    # Stimulus

    def slc_access(self, request):
        self.slc_queue.append(request)
        return request

    def write(self, request):
        if request.kind == KIND_PERSIST and self.persist_open(request.entry):
            raise ValueError(f"testbench issued a second persist for entry {request.entry}")
        self.wr_queue.append(request)
        return request

    def persist_open(self, entry):
        """The tracker keeps at most one clean to physical storage per entry."""
        pending = list(self.wr_queue) + ([self.wr_item] if self.wr_item else [])
        return (any(p.entry == entry and p.done is None for p in self.persists)
                or any(r.kind == KIND_PERSIST and r.entry == entry for r in pending))

    def read(self, request):
        self.rd_queue.append(request)
        return request

    def drive_idle(self):
        dut = self.dut
        dut.slc_req_valid.value = 0
        dut.rd_valid.value = 0
        dut.wr_valid.value = 0
        for name in DRAM_INPUTS:
            getattr(dut, name).value = 0

    def drive(self):
        dut = self.dut
        if self.in_reset:
            self.drive_idle()
            return
        if self.generator is not None:
            self.generator(self)

        if self.slc_item is None and self.slc_queue and self.slc_queue[0].at <= self.cycle:
            self.slc_item = self.slc_queue.popleft()
            item = self.slc_item
            dut.slc_req_access.value = item.access
            dut.slc_req_entry.value = item.entry
            dut.slc_req_line.value = item.line
            dut.slc_req_way.value = item.way
            dut.slc_req_data.value = item.data
            dut.slc_req_strb.value = item.strb
        dut.slc_req_valid.value = int(self.slc_item is not None)

        if self.wr_item is None and self.wr_queue and self.wr_queue[0].at <= self.cycle:
            self.wr_item = self.wr_queue.popleft()
            item = self.wr_item
            dut.wr_kind.value = item.kind
            dut.wr_entry.value = item.entry
            dut.wr_line.value = item.line
            dut.wr_data.value = item.data
            dut.wr_strb.value = item.strb
        dut.wr_valid.value = int(self.wr_item is not None)

        if self.rd_queue and self.rd_queue[0].at <= self.cycle:
            self.rd_item = self.rd_queue.popleft()
            dut.rd_entry.value = self.rd_item.entry
            dut.rd_line.value = self.rd_item.line
            dut.rd_time_critical.value = self.rd_item.time_critical
        dut.rd_valid.value = int(self.rd_item is not None)

        self.dram_out = self.dram.drive(self.cycle)
        for name, value in self.dram_out.items():
            getattr(dut, name).value = value

    # Monitors

    def trace(self, line, text):
        if self.trace_all or line in self.traced:
            self.dut._log.info(f"cycle {self.cycle} line {line:#x}: {text}")

    def handle(self, name):
        if name not in self.handles:
            self.handles[name] = getattr(self.dut, name)
        return self.handles[name]

    def get(self, name):
        value = self.handle(name).value
        try:
            return int(value)
        except ValueError:
            raise CheckFailure(self.cycle, f"output {name}", "a known value",
                               str(value)) from None

    def wide(self, name):
        """A data bus as (value, strobe of bytes holding X or Z)."""
        value = self.handle(name).value
        try:
            return int(value), 0
        except ValueError:
            text = str(value)
            number = int(''.join(c if c in "01" else "0" for c in text), 2)
            unknown = 0
            for index in range(len(text) // 8):
                chunk = text[len(text) - 8 * (index + 1):len(text) - 8 * index]
                if any(c not in "01" for c in chunk):
                    unknown |= 1 << index
            return number, unknown

    def sample(self):
        s = {name: self.get(name) for name in OUTPUTS}
        if self.in_reset:
            self.sample_reset(s)
            return
        c = self.cycle
        s.update(self.dram_out)
        if s["aw_valid"]:
            for name in ("aw_id", "aw_addr", "aw_len", "aw_size", "aw_burst"):
                s[name] = self.get(name)
        if s["ar_valid"]:
            for name in ("ar_id", "ar_addr", "ar_len", "ar_size", "ar_burst"):
                s[name] = self.get(name)
            self.trace(s["ar_addr"] >> 6, f"ARVALID id {s['ar_id']} ARREADY {s['ar_ready']}")
        if s["w_valid"]:
            for name in ("w_strb", "w_last"):
                s[name] = self.get(name)
            s["w_data"], s["w_unknown"] = self.wide("w_data")
        if s["victim_valid"]:
            for name in ("victim_kind", "victim_entry", "victim_line", "victim_strb"):
                s[name] = self.get(name)
            s["victim_data"], s["victim_unknown"] = self.wide("victim_data")

        # Outputs that reflect earlier cycles
        self.check_slc_response(s)
        self.check_victim_lines(s)
        self.check_slc_ready(s)
        self.check_stable(s)

        # Requests taken at the end of this cycle
        if self.rd_item is not None:
            self.accept_read(self.rd_item)
            self.rd_item = None
        if self.slc_item is not None and s["slc_req_ready"]:
            self.accept_slc(self.slc_item)
            self.slc_item = None
        if self.wr_item is not None and s["wr_ready"]:
            self.accept_write(self.wr_item)
            self.wr_item = None
        drained = Counter()
        if s["victim_valid"] and s["victim_ready"]:
            drained[self.drain_victim(s)] += 1
        self.drained_last = drained

        # DRAM and the port's answers
        for event in self.dram.sample(c, s):
            getattr(self, f"dram_{event[0]}")(s, *event[1:])
        if s["rd_data_valid"]:
            self.read_beat()
        if s["queue_line_valid"]:
            self.queue_line()
        if s["wr_done_valid"]:
            self.write_done()
        if s["read_error"]:
            self.error_event("read", self.get("read_error_line"), self.read_errors)
        if s["write_error"]:
            self.error_event("write", self.get("write_error_line"), self.write_errors)

        # Writes that a newer one of their line may have dropped are not counted
        occupancy = len([w for w in self.memory.outstanding()
                         if w.aw_cycle is not None or not self.droppable(w)])
        if occupancy > self.write_depth:
            raise CheckFailure(c, "writes into the memory port",
                               f"at most {self.write_depth} lines queued until their B",
                               f"{occupancy} accepted without a B")
        self.occupancy_max = max(self.occupancy_max, occupancy)
        if not s["wr_ready"]:
            self.ready_drops["wr_ready"] += 1
        if not s["victim_ready"]:
            self.ready_drops["victim_ready"] += 1

    def sample_reset(self, s):
        loud = [name for name in QUIET_IN_RESET if s[name]]
        if loud:
            raise CheckFailure(self.cycle, "reset held", "every valid and event output low",
                               f"{', '.join(loud)} high")
        for name in ("slc_req_ready", "wr_ready", "victim_ready"):
            self.reset_readies[name] = self.reset_readies.get(name, 0) | s[name]

    # SLC side

    def check_slc_response(self, s):
        c = self.cycle
        due = self.slc_expected[0] if self.slc_expected and self.slc_expected[0][0] == c else None
        if not s["slc_rsp_valid"]:
            if due is not None:
                raise CheckFailure(c, due[1].describe() + f" accepted in cycle {c - 2}",
                                   f"rsp_valid in cycle {c}", "no response")
            return
        if due is None:
            raise CheckFailure(c, "no SlcReadToEntry accepted two cycles before",
                               "rsp_valid low", "rsp_valid high")
        self.slc_expected.popleft()
        _, request, data, known = due
        entry = self.get("slc_rsp_entry")
        seen, unknown = self.wide("slc_rsp_data")
        bad = differing_bytes(seen, data, known) + [
            b for b in range(LINE_BYTES) if (known & unknown) >> b & 1]
        if entry != request.entry or bad:
            raise CheckFailure(c, request.describe() + f" accepted in cycle {c - 2}",
                               f"entry {request.entry} data {short(data)}",
                               f"entry {entry} data {short(seen)}, "
                               f"bytes {sorted(set(bad))[:8]} differ")
        self.stats["slc_reads"] += 1

    def check_victim_lines(self, s):
        c = self.cycle
        shown = Counter()
        if s["victim_line_valid"]:
            lines = self.get("victim_lines")
            for slot in range(self.victim_slots):
                if s["victim_line_valid"] >> slot & 1:
                    shown[(lines >> (LINE_ADDR_BITS * slot)) & ((1 << LINE_ADDR_BITS) - 1)] += 1
        held = Counter(w.line for w in self.victims.held(c))
        missing = held - shown
        extra = shown - held - self.drained_last
        if missing or extra:
            raise CheckFailure(c, f"victim reads of lines {sorted(hex(x) for x in held)} "
                                  "accepted and not yet drained",
                               "victim_line_valid/victim_line show exactly those lines",
                               f"missing {sorted(hex(x) for x in missing)}, "
                               f"extra {sorted(hex(x) for x in extra)}")

    def check_slc_ready(self, s):
        item = self.slc_item
        if item is None:
            return
        occupancy = len(self.victims)
        draining = s["victim_valid"] and s["victim_ready"]
        if item.access != SLC_READ_TO_VICTIM or occupancy < self.victim_depth:
            expected = 1
        elif draining:
            return
        else:
            expected = 0
        if s["slc_req_ready"] != expected:
            raise CheckFailure(self.cycle, item.describe() + f" with {occupancy} victims held",
                               f"req_ready_o {expected}", f"req_ready_o {s['slc_req_ready']}")

    def accept_slc(self, request):
        c = self.cycle
        request.accepted = c
        self.stats[ACCESS_NAME[request.access]] += 1
        self.trace(request.line, "SLC accepts " + request.describe())
        if request.access == SLC_WRITE:
            self.slc.write(request.line, request.way, request.data, request.strb)
        elif request.access == SLC_READ_TO_ENTRY:
            data, known = self.slc.read(request.line, request.way)
            self.slc_expected.append((c + 2, request, data, known))
        elif request.access == SLC_READ_TO_VICTIM:
            data, known = self.slc.read(request.line, request.way)
            write = self.memory.issue("victim", KIND_VICTIM, request.entry, request.line, data,
                                      FULL_STRB, known, c)
            write.request = request
            self.victims.entries.append(write)
        else:
            raise ValueError(request.access)

    def drain_victim(self, s):
        c = self.cycle
        if not self.victims.entries:
            raise CheckFailure(c, "no victim read outstanding", "victim_valid low",
                               f"victim_valid high with line {s['victim_line']:#x}")
        write = self.victims.entries.popleft()
        bad = differing_bytes(s["victim_data"], write.data, write.known)
        bad += [b for b in range(LINE_BYTES) if (write.known & s["victim_unknown"]) >> b & 1]
        seen = (s["victim_kind"], s["victim_entry"], s["victim_line"], s["victim_strb"])
        wanted = (KIND_VICTIM, write.entry, write.line, FULL_STRB)
        if seen != wanted or bad:
            raise CheckFailure(c, write.request.describe() + f" accepted in cycle {write.cycle}",
                               f"victim kind/entry/line/strb {wanted[:3]} {FULL_STRB:016x} "
                               f"data {short(write.data)}",
                               f"{seen[:3]} {seen[3]:016x} data {short(s['victim_data'])}, "
                               f"bytes {sorted(set(bad))[:8]} differ")
        self.trace(write.line, f"victim #{write.number} drained into the write queue")
        self.enter_queue(write)
        self.stats["victims_drained"] += 1
        return write.line

    # Memory port side

    def enter_queue(self, write):
        older = [w for w in self.memory.by_line[write.line]
                 if w.number < write.number and w.queued is None]
        if older:
            raise CheckFailure(self.cycle, f"{older[0].describe()}, then {write.describe()}",
                               "the older write enters the write queue first",
                               f"{write.source} write queued while the older one is still "
                               "in the victim buffer")
        self.memory.enter_queue(write, self.cycle)
        # A persist write goes on its own write ID, and so does every later write
        # of its line while a write of that lane has no B
        # A read still open when a newer line of it enters the queue has lost its
        # line, and the tracker drops its data
        for read in self.reads.values():
            if read.line == write.line and read.cycle < self.cycle:
                read.stale = True

    def accept_write(self, request):
        c = self.cycle
        request.accepted = c
        if request.kind == KIND_PERSIST and request.strb == 0:
            self.accept_token(request)
            return
        if request.strb != FULL_STRB:
            raise ValueError("the tracker writes whole lines or persist tokens only")
        write = self.memory.issue("tracker", request.kind, request.entry, request.line,
                                  request.data, request.strb, FULL_STRB, c)
        request.record = write
        self.trace(write.line, "port accepts " + write.describe())
        self.enter_queue(write)
        self.stats["tracker_writes"] += 1
        if request.kind == KIND_PERSIST:
            self.persists.append(Persist(request.entry, request.line, c, [write], write))

    def accept_token(self, request):
        """A token waits for every write queued before it and sends nothing to DRAM."""
        c = self.cycle
        older = [w for w in self.memory.by_line.get(request.line, []) if w.queued is None]
        if older:
            raise CheckFailure(c, f"{older[0].describe()}, then a persist token of its line",
                               "the token taken after the write enters the queue",
                               "token taken while the write is still in the victim path")
        ahead = [w for w in self.memory.by_line.get(request.line, [])
                 if w.queued is not None and w.b_cycle is None and not w.dropped]
        token = Persist(request.entry, request.line, c, ahead, None)
        request.record = token
        self.persists.append(token)
        self.trace(request.line, f"port accepts persist token of entry {request.entry} "
                                 f"behind {len(ahead)} writes")
        self.stats["persist_tokens"] += 1

    def accept_read(self, request):
        c = self.cycle
        if request.entry in self.reads:
            raise ValueError(f"testbench issued a second read for entry {request.entry}")
        request.accepted = c
        record = self.memory.read(request.entry, request.line, c)
        request.record = record
        self.reads[request.entry] = record
        self.stats["reads"] += 1
        self.trace(record.line, "port accepts " + self.describe_read(record))

    def describe_read(self, read):
        text = f"read entry {read.entry} line {read.line:#x} in cycle {read.cycle}"
        if read.youngest is not None:
            text += f" with {read.youngest.describe()} not yet answered by B"
        return text

    def dram_ar(self, s, ident, line, error):
        c = self.cycle
        read = self.reads.get(ident)
        fields = (s["ar_len"], s["ar_size"], s["ar_burst"], s["ar_addr"] & 63)
        if read is None or read.ar_cycle is not None or read.line != line:
            raise CheckFailure(c, f"open reads {self.status()}",
                               "an AR only for an open read without one",
                               f"AR id {ident} line {line:#x}")
        if fields != (3, 4, 1, 0):
            raise CheckFailure(c, self.describe_read(read), "ARLEN 3, ARSIZE 4, INCR, aligned",
                               f"ARLEN {fields[0]}, ARSIZE {fields[1]}, ARBURST {fields[2]}, "
                               f"offset {fields[3]}")
        youngest = read.youngest
        if youngest is not None and (youngest.b_cycle is None
                                     or youngest.b_cycle > read.cycle + 2):
            raise CheckFailure(c, self.describe_read(read),
                               "an answer from the write queue without a DRAM read",
                               "a DRAM read (AR)")
        self.trace(line, f"AR for read entry {ident}")
        read.ar_cycle = c
        read.dram_error = error
        read.r_beats = 0
        if error:
            self.read_errors.append([line, False])
            self.trace(line, f"DRAM answers SLVERR to the read of entry {ident}")

    def dram_r(self, s, ident, beat, error):
        read = self.reads.get(ident)
        if read is not None and read.ar_cycle is not None:
            read.r_beats += 1

    def dram_aw(self, s, line):
        """AW carries the line of a queued write. Which one is settled by the W burst,
        because a write not yet sent may be dropped for a newer one of its line."""
        c = self.cycle
        ident = s["aw_id"]
        fields = (s["aw_len"], s["aw_size"], s["aw_burst"], s["aw_addr"] & 63)
        if fields != (3, 4, 1, 0) or ident not in (0, 1):
            raise CheckFailure(c, f"AW for line {line:#x}", "AWID 0 or 1, AWLEN 3, AWSIZE 4, "
                               "INCR, aligned", f"AWID {ident}, AWLEN {fields[0]}, AWSIZE "
                               f"{fields[1]}, AWBURST {fields[2]}, offset {fields[3]}")
        waiting = [w for w in self.memory.by_line.get(line, [])
                   if w.queued is not None and w.aw_cycle is None and not w.dropped]
        if not waiting:
            raise CheckFailure(c, "queued writes not yet sent", f"an AW only for one of them",
                               f"AW for line {line:#x}")
        # Per line DRAM applies writes in queue order, so a write never starts on
        # one ID while a write of its line is at DRAM on the other
        other = [w for w in self.memory.by_line[line]
                 if w.aw_cycle is not None and w.b_cycle is None and w.ident != ident]
        if other:
            raise CheckFailure(c, other[0].describe() + f" at DRAM on AWID {other[0].ident}",
                               "no write of the line on the other ID until its B",
                               f"AW for line {line:#x} on AWID {ident}")
        self.aw_sent.append((line, ident, c))
        self.trace(line, f"AW on AWID {ident}")

    def droppable(self, write):
        """A write not yet sent may be dropped for a clean to physical storage of its
        line taken after it: a persist write takes its place, and a token hands the
        line to the youngest write not yet sent, which the bench cannot see."""
        return any(p.line == write.line and p.cycle >= write.queued for p in self.persists)

    def drop(self, write):
        if not self.droppable(write):
            raise CheckFailure(self.cycle, write.describe(),
                               "its W burst, as no newer write of its line may drop it",
                               "a newer write of the line sent first")
        write.dropped = True
        self.stats["writes_dropped"] += 1
        self.trace(write.line, f"write #{write.number} dropped for a newer one")

    def dram_w(self, s, data, strb, last):
        self.w_burst.append((data, strb, last, s["w_unknown"]))
        if len(self.w_burst) < BEATS:
            return
        burst, self.w_burst = self.w_burst, []

        def matches(write):
            for beat, (beat_data, beat_strb, beat_last, unknown) in enumerate(burst):
                wanted_strb = (write.strb >> (16 * beat)) & BEAT_STRB_MASK
                known = wanted_strb & (write.known >> (16 * beat)) & BEAT_STRB_MASK
                if beat_strb != wanted_strb or beat_last != (beat == BEATS - 1):
                    return False
                if (beat_data ^ beat_of(write.data, beat)) & byte_mask(known) or known & unknown:
                    return False
            return True

        if self.w_count >= len(self.aw_sent):
            raise CheckFailure(self.cycle, "a W burst", "its AW first", "no AW waiting for data")
        line, ident, aw_cycle = self.aw_sent[self.w_count]
        self.w_count += 1
        waiting = [w for w in self.memory.by_line[line]
                   if w.queued is not None and w.aw_cycle is None and not w.dropped]
        # On AWID 0 the writes of a line go out in queue order. On AWID 1 the one
        # sent is the newest of its line at the last clean of the line before the
        # AW, because it dropped every older one not yet sent. Victims of one line
        # can carry the same known bytes, so the data alone does not tell them apart.
        if ident == 0:
            chosen = waiting[0] if waiting and matches(waiting[0]) else None
        else:
            cleans = [p.cycle for p in self.persists if p.line == line and p.cycle < aw_cycle]
            last_clean = max(cleans) if cleans else -1
            chosen = next((w for w in reversed(waiting)
                           if w.queued <= last_clean and matches(w)), None)
        if chosen is None:
            wanted = waiting[0]
            seen = "; ".join(f"beat {b}: data {short(d, 128)} strb {st:04x} last {la}"
                             for b, (d, st, la, _) in enumerate(burst))
            raise CheckFailure(self.cycle, f"W burst behind the AW of line {line:#x}",
                               f"{wanted.describe()} data {short(wanted.data)}", seen)
        for older in waiting:
            if older is chosen:
                break
            self.drop(older)
        if ident != 1 and chosen.kind == KIND_PERSIST:
            raise CheckFailure(self.cycle, chosen.describe(), "AWID 1, the persist write ID",
                               f"AWID {ident}")
        chosen.aw_cycle = aw_cycle
        chosen.ident = ident
        chosen.issued = len(self.memory.issue_order)
        self.memory.issue_order.append(chosen)
        self.trace(line, f"W for write #{chosen.number} on AWID {ident}")

    def dram_b(self, s, line, error, ident):
        write = next((w for w in self.memory.issue_order
                      if w.ident == ident and w.b_cycle is None), None)
        if write is None or write.line != line:
            raise CheckFailure(self.cycle, f"B on AWID {ident}",
                               "B for the oldest write of that ID at DRAM",
                               f"B for line {line:#x}")
        write.b_cycle = self.cycle
        write.b_error = error
        write.done = self.cycle
        # An older write of the line still unsent can no longer go out
        for older in self.memory.by_line[line]:
            if older.number < write.number and older.aw_cycle is None and not older.dropped \
                    and older.queued is not None:
                self.drop(older)
        self.trace(line, f"B for write #{write.number}" + (" SLVERR" if error else ""))
        if error:
            self.write_errors.append([line, False])
        self.stats["write_b_errors" if error else "write_b"] += 1

    def write_done(self):
        """Completions of persist records, in the order the port took them, each in the
        cycle after the last B it waits for."""
        c = self.cycle
        seen = (self.get("wr_done_entry"), self.get("wr_done_line"), self.get("wr_done_err"))
        pending = [p for p in self.persists if p.done is None]
        if not pending:
            raise CheckFailure(c, "no clean to physical storage open", "wr_done_valid low",
                               f"wr_done entry {seen[0]} line {seen[1]:#x}")
        record = pending[0]
        target = record.target(self.memory)
        if target is not None and target.b_cycle is None:
            raise CheckFailure(c, record.describe(), f"wr_done after the B of {target.describe()}",
                               "wr_done before it")
        error = record.error(self.memory)
        wanted = (record.entry, record.line)
        err_ok = (seen[2] != ERR_OKAY) if error else (seen[2] == ERR_OKAY)
        if seen[:2] != wanted or not err_ok:
            raise CheckFailure(c, record.describe(),
                               f"wr_done entry {wanted[0]} line {wanted[1]:#x} "
                               f"err {'not ErrOkay' if error else 'ErrOkay'}",
                               f"entry {seen[0]} line {seen[1]:#x} err {seen[2]}")
        record.done = c
        self.persist_due_check(record)
        if error:
            self.stats[f"persist_err_{seen[2]}"] += 1
        self.stats["persist_done"] += 1

    def persist_due_check(self, record):
        """A record completes one cycle after its last B, its taking or the completion
        before it, whichever is latest."""
        index = self.persists.index(record)
        before = self.persists[index - 1].done if index else None
        target = record.target(self.memory)
        due = max([record.cycle + 1] + ([target.b_cycle + 1] if target is not None else [])
                  + ([before + 1] if before is not None else []))
        if record.done != due:
            raise CheckFailure(record.done, record.describe(), f"wr_done in cycle {due}",
                               f"wr_done in cycle {record.done}")

    def read_beat(self):
        c = self.cycle
        entry = self.get("rd_data_entry")
        beat = self.get("rd_data_beat")
        err = self.get("rd_data_err")
        data, unknown = self.wide("rd_data_data")
        read = self.reads.get(entry)
        if read is None:
            raise CheckFailure(c, f"no read open for entry {entry}", "rd_data_valid low",
                               f"beat {beat} for entry {entry}")
        if beat != len(read.beats):
            raise CheckFailure(c, self.describe_read(read), f"beat {len(read.beats)} next",
                               f"beat {beat}")
        if read.ar_cycle is None or read.r_beats <= beat:
            raise CheckFailure(c, self.describe_read(read),
                               "a DRAM beat only after its R beat",
                               f"beat {beat} with {read.r_beats} R beats in")
        wanted_err = ERR_DATA if read.dram_error else ERR_OKAY
        if err != wanted_err:
            raise CheckFailure(c, self.describe_read(read) +
                               (", DRAM answered SLVERR" if read.dram_error else ""),
                               f"err {wanted_err} on beat {beat}", f"err {err}")
        read.beats.append((data, unknown))
        read.from_queue.append(0)
        self.trace(read.line, f"rd_data entry {entry} beat {beat} err {err}")
        if len(read.beats) == BEATS:
            self.finish_read(read)

    def queue_line(self):
        c = self.cycle
        entry = self.get("queue_line_entry")
        data, unknown = self.wide("queue_line_data")
        read = self.reads.get(entry)
        if read is None:
            raise CheckFailure(c, f"no read open for entry {entry}", "queue_line_valid low",
                               f"a queue line for entry {entry}")
        if read.ar_cycle is not None or read.beats:
            raise CheckFailure(c, self.describe_read(read), "no queue line after a DRAM read",
                               "a queue line")
        for beat in range(BEATS):
            read.beats.append((beat_of(data, beat), (unknown >> (16 * beat)) & BEAT_STRB_MASK))
            read.from_queue.append(1)
        self.trace(read.line, f"queue line for entry {entry}")
        self.finish_read(read)

    def finish_read(self, read):
        c = self.cycle
        del self.reads[read.entry]
        read.done = c
        self.read_latency_max = max(self.read_latency_max, c - read.cycle)
        from_queue = read.from_queue[0]
        if read.stale:
            self.stats["stale_reads_from_queue" if from_queue else "stale_reads_from_dram"] += 1
            return
        youngest = read.youngest
        if youngest is None:
            wanted = 0
        elif youngest.b_cycle is not None and youngest.b_cycle <= read.cycle + 2:
            wanted = from_queue
        else:
            wanted = 1
        if from_queue != wanted:
            raise CheckFailure(c, self.describe_read(read), f"from_queue {wanted}",
                               f"from_queue {from_queue}")
        self.stats["reads_from_queue" if from_queue else "reads_from_dram"] += 1
        if read.dram_error and not from_queue:
            self.stats["read_errors"] += 1
            return
        for beat, (data, unknown) in enumerate(read.beats):
            known = (read.known >> (16 * beat)) & BEAT_STRB_MASK
            wanted_data = beat_of(read.expected, beat)
            diff = (data ^ wanted_data) & byte_mask(known)
            if diff or known & unknown:
                raise CheckFailure(c, self.describe_read(read),
                                   f"beat {beat} data {short(wanted_data, 128)}",
                                   f"{short(data, 128)} (from_queue {from_queue}"
                                   f"{self.source_of(read.line, beat, data)})")

    def source_of(self, line, beat, data):
        """Name the older write of the line whose data a wrong beat carries."""
        for write in reversed(self.memory.by_line.get(line, [])):
            strb = (write.strb >> (16 * beat)) & BEAT_STRB_MASK
            if strb and not (data ^ beat_of(write.data, beat)) & byte_mask(strb):
                return f", the data of {write.source} write #{write.number}"
        return ""

    def error_event(self, kind, line, pending):
        self.trace(line, f"{kind}_error_o")
        self.stats[f"{kind}_error_events"] += 1
        matching = [item for item in pending if item[0] == line]
        if matching:
            # An error may be signalled once per beat, so later events can repeat a line
            unseen = [item for item in matching if not item[1]]
            (unseen or matching)[0][1] = True
            return
        raise CheckFailure(self.cycle, f"no DRAM {kind} error on line {line:#x}",
                           f"{kind}_error_o low", f"{kind}_error_o with line {line:#x}")

    # Handshake rules

    def check_stable(self, s):
        c = self.cycle
        channels = {
            "AW": ("aw_valid", "aw_ready", ("aw_id", "aw_addr", "aw_len", "aw_size", "aw_burst")),
            "W": ("w_valid", "w_ready", ("w_data", "w_strb", "w_last")),
            "AR": ("ar_valid", "ar_ready", ("ar_id", "ar_addr", "ar_len", "ar_size", "ar_burst")),
            "victim": ("victim_valid", "victim_ready",
                       ("victim_kind", "victim_entry", "victim_line", "victim_data",
                        "victim_strb")),
        }
        for channel, (valid, ready, fields) in channels.items():
            before = self.previous.get(channel)
            now = tuple(s[f] for f in fields) if s[valid] else None
            if before is not None:
                if now is None:
                    raise CheckFailure(c, f"{channel} valid without ready in cycle {c - 1}",
                                       f"{valid} held high", f"{valid} dropped")
                if now != before:
                    changed = [f for f, a, b in zip(fields, before, now) if a != b]
                    raise CheckFailure(c, f"{channel} valid without ready in cycle {c - 1}",
                                       "payload held", f"{', '.join(changed)} changed")
            self.previous[channel] = now if (s[valid] and not s[ready]) else None

    # End of test

    def final_checks(self):
        c = self.cycle
        for line, data in self.memory.image.items():
            known = self.memory.known[line]
            dram = self.dram.line(line)
            bad = differing_bytes(dram, data, known)
            if bad:
                history = [w.describe() for w in self.memory.by_line.get(line, [])][-3:]
                raise CheckFailure(c, f"writes of line {line:#x}: {history}",
                                   f"DRAM line {short(data)}",
                                   f"{short(dram)}, bytes {bad[:8]} differ")
        for kind, pending in (("read", self.read_errors), ("write", self.write_errors)):
            missed = [hex(line) for line, seen in pending if not seen]
            if missed:
                raise CheckFailure(c, f"DRAM {kind} errors on lines {missed}",
                                   f"{kind}_error_o with each line", "no event")
        if self.dram.reads or self.dram.b_queue or self.dram.aw_queue:
            raise CheckFailure(c, "all traffic finished", "nothing open at DRAM",
                               f"{len(self.dram.reads)} reads, {len(self.dram.b_queue)} writes")

    def report(self):
        log = self.dut._log
        log.info(f"{self.cycle} cycles, seed {self.seed}, SLC {self.slc_kib} KiB")
        log.info("counts: " + ", ".join(f"{k} {v}" for k, v in sorted(self.stats.items())))
        log.info(f"write queue occupancy max {self.occupancy_max} of {self.write_depth}, "
                 f"read latency max {self.read_latency_max} cycles, DRAM read max "
                 f"{self.dram.read_latency_max}, DRAM write max {self.dram.write_latency_max}")
        if self.ready_drops:
            log.info("cycles with ready low: " + ", ".join(
                f"{k} {v}" for k, v in sorted(self.ready_drops.items())))


@dataclass
class Persist:
    """A clean to physical storage: a persist write, or a token behind the writes of
    its line not yet answered by B (ahead). Either completes after the B of its last
    write, or of the newer write of the line that took that one's place."""
    entry: int
    line: int
    cycle: int
    ahead: list
    write: Write = None
    done: int = None

    def target(self, memory):
        last = self.write if self.write is not None else (self.ahead[-1] if self.ahead else None)
        return memory.replacement(last) if last is not None else None

    def error(self, memory):
        target = self.target(memory)
        if self.write is not None:
            return target.b_error
        return any(w.b_error for w in memory.by_line.get(self.line, [])
                   if w.b_cycle is not None and w.b_cycle >= self.cycle
                   and (target is None or w.number <= target.number))

    def describe(self):
        what = "persist write" if self.write is not None else "persist token"
        return (f"{what} entry {self.entry} line {self.line:#x} taken in cycle {self.cycle} "
                f"behind {len(self.ahead)} writes")


# Helpers for directed tests

def tracker_write(bench, line, strb=FULL_STRB, kind=KIND_NO_ALLOC, entry=None):
    rng = bench.rng
    if entry is None:
        free = [e for e in range(16) if kind != KIND_PERSIST or not bench.persist_open(e)]
        entry = rng.choice(free)
    return bench.write(WriteRequest(kind=kind, entry=entry, line=line,
                                    data=rng.getrandbits(512), strb=strb))


def persist_token(bench, line, entry=None):
    return tracker_write(bench, line, strb=0, kind=KIND_PERSIST, entry=entry)


def read(bench, entry, line, at=0):
    return bench.read(ReadRequest(entry, line, at=at))


async def done(bench, request, what, limit=600):
    await bench.until(lambda: request.record is not None and request.record.done is not None,
                      limit, what)
    return request.record


def hold_writes(bench, held):
    bench.dram.config.aw_ready = 0.0 if held else 1.0
    bench.dram.config.w_ready = 0.0 if held else 1.0
