"""Unit tests of the lookup pipeline against the transaction-level model."""

import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from units.lookup.lookup_model import (CLUSTER_OPS, CMO_OPS, KIND_ACCESS, KIND_REWRITE, KIND_SLC_CLEAN,
                          KIND_SLC_DIRTY, KIND_SLC_DROP, OP, OP_NAME, LookupModel, Request,
                          WAYS)

NUM_ENTRIES = 16
LINE_BITS = 34
WAY_BITS = 3
LATENCY = 3
LINE_BYTES = 64


def pack(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (index * width)
    return word


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.hn = int(dut.Build.value) == 0
        self.filter_sets = int(dut.FilterEntries.value) // WAYS
        slc_sets = int(dut.SlcKib.value) * 1024 // (LINE_BYTES * WAYS)
        self.model = LookupModel(hn=self.hn, filter_sets=self.filter_sets, slc_sets=slc_sets)
        self.cycle = 0
        self.accepted = deque()
        self.expected = deque()
        self.pins = [None] * NUM_ENTRIES
        self.bi_pins = [None] * NUM_ENTRIES
        self.waiting = [None] * NUM_ENTRIES
        self.locked = 0
        self.checked = 0
        self.retries = 0
        self.stalls = 0
        self.views = {}
        self.seen = {}
        self.walks = deque()
        self.walks_checked = 0
        self.same_set_gaps = {}
        self.history = deque(maxlen=3)

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start())
        dut.rst_n.value = 0
        dut.req_valid.value = 0
        self.drive_request(Request())
        self.drive_tracker()
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1

        # Init walk: nothing is accepted until every set is cleared
        walk = max(self.model.filter_sets if self.model.hn else 0, self.model.slc_sets)
        cycles = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.init_done.value):
                break
            assert not int(dut.req_ready.value), "ready during the init walk"
            cycles += 1
            assert cycles <= walk + 2, "init walk too long"
        assert cycles >= walk - 1, f"init walk took {cycles} cycles for {walk} sets"
        await RisingEdge(self.dut.clk)

    def drive_request(self, request):
        dut = self.dut
        dut.req_kind.value = request.kind
        dut.req_entry.value = request.entry
        dut.req_requester.value = request.requester
        dut.req_op.value = OP[request.op]
        dut.req_line.value = request.line
        dut.req_full_line.value = int(request.full_line)
        dut.req_superseded.value = int(request.superseded)
        dut.req_shareable.value = int(request.shareable)
        dut.req_time_critical.value = int(request.time_critical)
        dut.req_way_mask.value = request.way_mask
        dut.req_passed_line.value = int(request.passed_line)
        dut.req_rewrite_presence.value = request.rewrite_presence
        dut.req_rewrite_owner_valid.value = int(request.rewrite_owner_valid)
        dut.req_rewrite_owner.value = request.rewrite_owner
        dut.req_slc_way.value = request.slc_way

    def drive_tracker(self):
        dut = self.dut
        for name, table in (("pin", self.pins), ("bi_pin", self.bi_pins)):
            getattr(dut, f"{name}_valid").value = pack([int(p is not None) for p in table], 1)
            getattr(dut, f"{name}_line").value = pack([p[0] if p else 0 for p in table],
                                                      LINE_BITS)
            getattr(dut, f"{name}_way").value = pack([p[1] if p else 0 for p in table],
                                                     WAY_BITS)
        dut.waiting.value = pack([int(w is not None) for w in self.waiting], 1)
        dut.entry_line.value = pack([w if w is not None else 0 for w in self.waiting],
                                    LINE_BITS)
        dut.locked_ways.value = self.locked

    def tracker_view(self):
        pins = [p for p in self.pins + self.bi_pins if p is not None]
        waiting = {w for w in self.waiting if w is not None}
        return pins, waiting, self.locked

    async def step(self, request=None, walk_set=None):
        """Offer a request (or nothing, or a tag walk read) until it is accepted.
        Returns the cycles spent."""
        dut = self.dut
        dut.req_valid.value = int(request is not None)
        if request is not None:
            self.drive_request(request)
        dut.walk_req.value = int(walk_set is not None)
        if walk_set is not None:
            dut.walk_set.value = walk_set
        spent = 0
        while True:
            await ReadOnly()
            accepted = request is not None and int(dut.req_ready.value)
            walked = walk_set is not None and int(dut.walk_ready.value)
            self.observe()
            if accepted:
                self.note_same_set(request)
                self.accepted.append((self.cycle, request))
            if walked:
                self.walks.append((self.cycle, walk_set))
            await RisingEdge(dut.clk)
            self.cycle += 1
            spent += 1
            if request is None or accepted:
                break
        dut.req_valid.value = 0
        dut.walk_req.value = 0
        if request is not None and spent > 1:
            self.stalls += 1
        return spent

    def note_same_set(self, request):
        """Count lookups of one set that enter 1, 2 or 3 cycles apart."""
        for cycle, earlier in self.history:
            gap = self.cycle - cycle
            if gap <= 3 and earlier.line % self.filter_sets == request.line % self.filter_sets:
                self.same_set_gaps[gap] = self.same_set_gaps.get(gap, 0) + 1
        self.history.append((self.cycle, request))

    def check_walk(self):
        """A tag walk read in stage 2 shows the model's SLC set after every lookup ahead."""
        dut = self.dut
        if not int(dut.walk_valid.value):
            assert not (self.walks and self.walks[0][0] + 2 == self.cycle), \
                f"cycle {self.cycle}: walk data missing"
            return
        assert self.walks and self.walks[0][0] + 2 == self.cycle, \
            f"cycle {self.cycle}: walk data with no walk read in flight"
        _, sset = self.walks.popleft()
        bits = int(dut.walk_tags.value)
        tag_bits = LINE_BITS + 2
        seen_next = bits & (WAYS - 1)
        assert seen_next == self.model.slc_next[sset], f"walk of set {sset}: replacement pointer"
        for way, tag in enumerate(self.model.slc[sset]):
            word = bits >> (WAY_BITS + tag_bits * way)
            valid = bool(word >> (LINE_BITS + 1) & 1)
            seen = (valid, bool(word >> LINE_BITS & 1), word & ((1 << LINE_BITS) - 1)) \
                if valid else (False,)
            want = (True, tag.dirty, tag.line) if tag.valid else (False,)
            assert seen == want, f"walk of set {sset}, way {way}: expected {want}, seen {seen}"
        self.walks_checked += 1

    def observe(self):
        """Run the model for the lookup now in stage 2 and check the response now out."""
        dut = self.dut
        self.check_walk()
        # Tracker pins count from the lookup's stage 1, the rest from stage 2
        self.views[self.cycle] = self.tracker_view()
        self.views.pop(self.cycle - 2, None)
        if self.accepted and self.accepted[0][0] + 2 == self.cycle:
            accept, request = self.accepted.popleft()
            pins = self.views[self.cycle - 1][0]
            _, waiting, locked = self.views[self.cycle]
            expected = self.model.lookup(request, accept, pins, waiting, locked)
            self.expected.append((accept, request, expected))
        if int(dut.rsp_valid.value):
            assert self.expected, f"cycle {self.cycle}: response with no lookup in flight"
            accept, request, expected = self.expected.popleft()
            assert accept + LATENCY == self.cycle, "response latency"
            self.compare(request, expected)
        else:
            assert not (self.expected and self.expected[0][0] + LATENCY == self.cycle), \
                f"cycle {self.cycle}: response missing"

    def compare(self, request, exp):
        dut = self.dut

        def get(name):
            return int(getattr(dut, f"rsp_{name}").value)

        seen = {
            "kind": get("kind"), "entry": get("entry"), "line": get("line"),
            "retry": bool(get("retry")),
        }
        want = {"kind": exp["kind"], "entry": exp["entry"], "line": exp["line"],
                "retry": exp["retry"]}
        if not exp["retry"]:
            for name in ("filter_used", "filter_hit", "filter_presence", "filter_owner_valid",
                         "filter_owner", "requester_lost", "snoop_targets",
                         "snoop_dirty_to_slc", "slc_hit", "slc_dirty", "slc_fill", "slc_pin",
                         "dram_read"):
                seen[name] = get(name)
                want[name] = int(exp[name])
            seen["grant"] = get("grant_state") if get("grant_valid") else None
            want["grant"] = exp["grant"]
            seen["snoop"] = get("snoop_opcode") if get("snoop_valid") else None
            want["snoop"] = exp["snoop"]
            seen["back_inval"] = ((get("back_inval_line"), get("back_inval_targets"))
                                  if get("back_inval_valid") else None)
            want["back_inval"] = exp["back_inval"]
            seen["back_inval_slc"] = (get("back_inval_slc_way") if get("back_inval_slc_hit")
                                      else None)
            want["back_inval_slc"] = exp["back_inval_slc"]
            seen["slc_victim"] = ((get("slc_victim_line"), bool(get("slc_victim_dirty")))
                                  if get("slc_victim_valid") else None)
            want["slc_victim"] = exp["slc_victim"]
            if exp["slc_way"] is not None:
                seen["slc_way"] = get("slc_way")
                want["slc_way"] = exp["slc_way"]
        else:
            self.retries += 1
        if seen != want:
            diff = {k: (want.get(k), seen.get(k)) for k in set(seen) | set(want)
                    if seen.get(k) != want.get(k)}
            raise AssertionError(
                f"cycle {self.cycle}: {OP_NAME[OP[request.op]]} kind {request.kind} "
                f"line {request.line:#x} requester {request.requester}: "
                f"(expected, seen) {diff}")
        self.checked += 1
        key = (request.kind, request.op if request.kind == KIND_ACCESS else "", exp["retry"])
        self.seen[key] = self.seen.get(key, 0) + 1

    async def drain(self):
        while self.accepted or self.expected or self.walks:
            await self.step()


def pool_lines(filter_sets, sets, tags):
    """Lines that crowd a few sets of both arrays."""
    return [set_index + filter_sets * tag for set_index in sets for tag in range(tags)]


def random_request(rng, lines, hn):
    kind = rng.choices([KIND_ACCESS, KIND_REWRITE, KIND_SLC_DIRTY], [90, 5, 5])[0]
    if not hn and kind == KIND_REWRITE:
        kind = KIND_ACCESS
    request = Request(kind=kind, entry=rng.randrange(NUM_ENTRIES), line=rng.choice(lines))
    request.shareable = rng.random() < 0.85
    request.time_critical = rng.random() < 0.5
    request.way_mask = 0xFF if rng.random() < 0.7 else rng.randrange(256)
    if kind == KIND_REWRITE:
        request.rewrite_presence = rng.randrange(16)
        request.rewrite_owner_valid = request.rewrite_presence != 0 and rng.random() < 0.5
        if request.rewrite_owner_valid:
            request.rewrite_owner = rng.choice(
                [c for c in range(4) if request.rewrite_presence >> c & 1])
        return request
    if kind == KIND_SLC_DIRTY:
        return request
    if hn:
        group = rng.choices(["cluster", "io", "cmo", "slc"], [60, 25, 10, 5])[0]
    else:
        group = rng.choices(["io", "slc"], [95, 5])[0]
    if group == "cluster":
        request.op = rng.choice(CLUSTER_OPS)
        request.requester = rng.randrange(4)
        request.superseded = request.op in ("WriteBackFull", "WriteCleanFull") \
            and rng.random() < 0.2
    elif group == "io":
        request.op = rng.choice(["IoRead", "IoWrite", "NsRead", "NsWrite"])
        request.requester = rng.randrange(4, 8) if hn else rng.randrange(8)
        request.full_line = rng.random() < 0.5
    elif group == "cmo":
        request.op = rng.choice(CMO_OPS)
        request.requester = rng.choice([0, 1, 2, 3, 8])
    else:
        request.op = rng.choice(["SlcClean", "SlcCleanInval"])
        request.requester = 8
    request.passed_line = rng.random() < 0.3
    return request


async def named_way_request(bench, rng, lines):
    """SlcDrop or SlcClean of a way that holds a line, issued with the pipeline empty."""
    await bench.drain()
    model = bench.model
    candidates = []
    for line in lines:
        for way, tag in enumerate(model.slc[line % model.slc_sets]):
            if tag.valid and tag.line == line:
                candidates.append((line, way))
    if not candidates:
        return
    line, way = rng.choice(candidates)
    kind = rng.choice([KIND_SLC_DROP, KIND_SLC_CLEAN])
    await bench.step(Request(kind=kind, entry=rng.randrange(NUM_ENTRIES), line=line,
                             slc_way=way))


def shuffle_tracker(bench, rng, lines):
    """Move pins and waiting entries now and then, as the tracker would."""
    for table in (bench.pins, bench.bi_pins):
        if rng.random() < 0.1:
            index = rng.randrange(NUM_ENTRIES)
            table[index] = None if rng.random() < 0.5 else (rng.choice(lines),
                                                            rng.randrange(WAYS))
    if rng.random() < 0.05:
        index = rng.randrange(NUM_ENTRIES)
        waiting_now = sum(w is not None for w in bench.waiting)
        if bench.waiting[index] is not None or waiting_now >= 4:
            bench.waiting[index] = None
        else:
            bench.waiting[index] = rng.choice(lines)
    if rng.random() < 0.01:
        bench.locked = rng.randrange(256)
    bench.drive_tracker()


async def random_run(dut, count, load):
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = Bench(dut)
    hn = bench.hn
    bench.locked = 0x0F
    await bench.reset()
    lines = pool_lines(bench.filter_sets, [3, 5], 12)
    for _ in range(count):
        shuffle_tracker(bench, rng, lines)
        if rng.random() < 0.02:
            await named_way_request(bench, rng, lines)
        elif rng.random() < load:
            await bench.step(random_request(rng, lines, hn))
        else:
            await bench.step()
    await bench.drain()
    dut._log.info(f"checked {bench.checked} responses, {bench.retries} retries, "
                  f"{bench.stalls} requests held back")
    for key in sorted(bench.seen, key=str):
        dut._log.info(f"  {key}: {bench.seen[key]}")
    assert bench.checked > count * load / 2
    return bench


@cocotb.test()
async def random_back_to_back(dut):
    """Random lookups, mostly one a cycle, on a few crowded sets."""
    bench = await random_run(dut, count=6000, load=0.9)
    assert bench.retries > 0, "no retry was exercised"
    assert bench.stalls == 0, "a lookup was held back after the init walk"


@cocotb.test()
async def random_sparse(dut):
    """Random lookups with idle cycles between them."""
    await random_run(dut, count=4000, load=0.3)


@cocotb.test()
async def victim_line_sent_back(dut):
    """A ReadUnique of a line that the lookup one cycle ahead evicts from the filter."""
    bench = Bench(dut)
    if not bench.hn:
        dut._log.info("the pool build has no filter")
        return
    await bench.reset()
    lines = pool_lines(bench.filter_sets, [7], 9)
    for cluster, line in enumerate(lines[:WAYS]):
        await bench.step(Request(op="ReadShared", requester=cluster % 4, line=line))
    await bench.drain()
    victim = next(e.line for e in bench.model.filter[7] if e.valid)
    await bench.step(Request(op="ReadShared", requester=0, line=lines[WAYS], entry=1))
    await bench.step(Request(op="ReadUnique", requester=1, line=victim, entry=2))
    await bench.drain()
    assert bench.retries == 1, "the lookup of the victim line was not sent back"


@cocotb.test()
async def victim_way_kept_from_fill(dut):
    """A read whose filter victim sits in the only SLC way its mask allows, and
    an IO read right behind it in the same SLC set, both go without a fill."""
    bench = Bench(dut)
    if not bench.hn:
        dut._log.info("the pool build has no filter")
        return
    await bench.reset()
    model = bench.model
    lines = pool_lines(bench.filter_sets, [9], WAYS + 2)
    for cluster, line in enumerate(lines[:WAYS]):
        await bench.step(Request(op="ReadShared", requester=cluster % 4, line=line, entry=cluster))
    await bench.drain()

    filter_way = model.filter_victim(9 % model.filter_sets, set())
    victim = model.filter[9 % model.filter_sets][filter_way].line
    slc_set = model.slc[victim % model.slc_sets]
    slc_way = next(way for way, tag in enumerate(slc_set) if tag.valid and tag.line == victim)
    newcomer, io_line = lines[WAYS], lines[WAYS + 1]

    checked = bench.checked
    await bench.step(Request(op="ReadShared", requester=1, line=newcomer, entry=8,
                             way_mask=1 << slc_way, time_critical=True))
    await bench.step(Request(op="IoRead", requester=4, line=io_line, entry=9, shareable=False,
                             way_mask=1 << slc_way, time_critical=True))
    await bench.drain()
    assert bench.checked == checked + 2
    assert slc_set[slc_way].valid and slc_set[slc_way].line == victim, "the victim's SLC way was filled"
    assert all(tag.line not in (newcomer, io_line) for tag in slc_set if tag.valid)


@cocotb.test()
async def same_set_every_cycle(dut):
    """Lookups of one set in every cycle, so each one reads the set while the
    lookups one, two and three cycles ahead still have writes on the way."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = Bench(dut)
    bench.locked = 0x03
    await bench.reset()
    lines = pool_lines(bench.filter_sets, [11], 12)
    for _ in range(3000):
        shuffle_tracker(bench, rng, lines)
        await bench.step(random_request(rng, lines, bench.hn))
    await bench.drain()
    dut._log.info(f"checked {bench.checked} responses, {bench.retries} retries, "
                  f"same-set gaps {bench.same_set_gaps}")
    assert bench.checked == 3000
    assert bench.stalls == 0, "a lookup was held back after the init walk"
    for gap in (1, 2, 3):
        assert bench.same_set_gaps.get(gap, 0) >= 2900, f"too few same-set lookups {gap} apart"


@cocotb.test()
async def walk_between_lookups(dut):
    """Tag walk reads of the set that the lookups keep writing, in every cycle
    without a lookup, each checked against the model's set."""
    rng = random.Random(cocotb.RANDOM_SEED)
    bench = Bench(dut)
    await bench.reset()
    lines = pool_lines(bench.filter_sets, [13, 14], 12)
    walked = [line % bench.model.slc_sets for line in lines[:1] + lines[12:13]]
    for _ in range(3000):
        shuffle_tracker(bench, rng, lines)
        if rng.random() < 0.6:
            await bench.step(random_request(rng, lines, bench.hn))
        else:
            await bench.step(walk_set=rng.choice(walked))
    await bench.drain()
    dut._log.info(f"checked {bench.checked} responses and {bench.walks_checked} walk reads")
    assert bench.stalls == 0
    assert bench.walks_checked > 900
