"""Transaction-level model of the lookup pipeline: class table, arrays and victims."""

from dataclasses import dataclass, field

# Encodings, as the package fixes them
STATE_I, STATE_SC, STATE_UC, STATE_SD, STATE_UD, STATE_UCE = range(6)
SNP_SHARED, SNP_UNIQUE, SNP_CLEAN_INVALID = range(3)

OP = {
    "ReadShared": 0, "ReadUnique": 1, "CleanUnique": 2, "MakeUnique": 3,
    "WriteBackFull": 4, "WriteCleanFull": 5, "Evict": 6, "CleanShared": 7,
    "CleanInvalid": 8, "MakeInvalid": 9, "CleanOuter": 10, "CleanPhysical": 11,
    "IoRead": 16, "IoWrite": 17, "NsRead": 18, "NsWrite": 19,
    "SlcClean": 20, "SlcCleanInval": 21,
}
OP_NAME = {value: name for name, value in OP.items()}

KIND_ACCESS, KIND_REWRITE, KIND_SLC_DROP, KIND_SLC_CLEAN, KIND_SLC_DIRTY = range(5)

CLUSTER_OPS = ("ReadShared", "ReadUnique", "CleanUnique", "MakeUnique", "WriteBackFull",
               "WriteCleanFull", "Evict")
CMO_OPS = ("CleanShared", "CleanInvalid", "MakeInvalid", "CleanOuter", "CleanPhysical")
SNOOPABLE_OPS = CLUSTER_OPS + CMO_OPS + ("IoRead", "IoWrite")

NUM_CLUSTERS = 4
WAYS = 8

# SLC plans
PLAN_NONE, PLAN_READ, PLAN_WRITE, PLAN_SNOOP_DATA, PLAN_CLEAN, PLAN_INVALIDATE = range(6)

# A lookup of a line named as a victim by a lookup accepted this many cycles
# earlier or fewer is sent back, and that lookup's pin still counts.
RECENT_CYCLES = 4


@dataclass
class Request:
    kind: int = KIND_ACCESS
    entry: int = 0
    requester: int = 0
    op: str = "ReadShared"
    line: int = 0
    full_line: bool = False
    superseded: bool = False
    shareable: bool = True
    time_critical: bool = False
    way_mask: int = 0xFF
    passed_line: bool = False
    rewrite_presence: int = 0
    rewrite_owner_valid: bool = False
    rewrite_owner: int = 0
    slc_way: int = 0


@dataclass
class FilterEntry:
    valid: bool = False
    line: int = 0
    presence: int = 0
    owner_valid: bool = False
    owner: int = 0


@dataclass
class SlcTag:
    valid: bool = False
    dirty: bool = False
    line: int = 0


@dataclass
class Recent:
    accept: int
    victim_lines: list = field(default_factory=list)
    pins: list = field(default_factory=list)


def bit(index):
    return 1 << index


class LookupModel:
    def __init__(self, hn=True, filter_sets=128, slc_sets=64):
        self.hn = hn
        self.filter_sets = filter_sets
        self.slc_sets = slc_sets
        self.filter = [[FilterEntry() for _ in range(WAYS)] for _ in range(filter_sets)]
        self.filter_next = [0] * filter_sets
        self.slc = [[SlcTag() for _ in range(WAYS)] for _ in range(slc_sets)]
        self.slc_next = [0] * slc_sets
        self.recent = []

    # Class table of one access, from the architecture's table and the team's decisions
    def decide(self, request, hit, entry):
        op = request.op
        used = self.hn and request.shareable and op in SNOOPABLE_OPS
        requester_mask = bit(request.requester) if request.requester < NUM_CLUSTERS else 0
        presence = entry.presence if (used and hit) else 0
        owner_mask = bit(entry.owner) if (used and hit and entry.owner_valid) else 0
        others = presence & ~requester_mask
        other_owner = owner_mask & ~requester_mask

        d = dict(used=used, lost=False, grant=None, snoop=None, targets=0, dirty_to_slc=False,
                 update=False, allocate=False, presence=presence, owner=None, data=False,
                 plan=PLAN_NONE)
        d["owner"] = entry.owner if owner_mask else None

        def become_unique_owner():
            d.update(update=True, allocate=not hit, presence=requester_mask,
                     owner=request.requester)

        if op == "ReadShared":
            d.update(data=True, plan=PLAN_READ, grant=STATE_UC)
            if used:
                d.update(snoop=SNP_SHARED, targets=other_owner, update=True, allocate=not hit,
                         presence=presence | requester_mask)
                if others:
                    d["grant"] = STATE_SC
                else:
                    d["owner"] = request.requester
        elif op in ("ReadUnique", "CleanUnique", "MakeUnique"):
            lost = used and op == "CleanUnique" and not (presence & requester_mask)
            d["lost"] = lost
            if used:
                become_unique_owner()
                d["targets"] = others
            if op == "ReadUnique" or lost:
                d.update(snoop=SNP_UNIQUE, data=True, plan=PLAN_READ,
                         grant=STATE_UC if others == 0 else None)
            else:
                d.update(snoop=SNP_CLEAN_INVALID, dirty_to_slc=bool(other_owner),
                         plan=PLAN_SNOOP_DATA if other_owner else PLAN_NONE)
                if op == "MakeUnique":
                    d["grant"] = STATE_UCE
                elif not used or (owner_mask & requester_mask):
                    d["grant"] = STATE_UD
                else:
                    d["grant"] = STATE_UC
        elif op in ("WriteBackFull", "Evict"):
            d["grant"] = STATE_I
            if not request.superseded:
                d["plan"] = PLAN_WRITE if op == "WriteBackFull" else PLAN_NONE
                if used and hit:
                    d.update(update=True, presence=presence & ~requester_mask)
                    if owner_mask & requester_mask:
                        d["owner"] = None
        elif op == "WriteCleanFull":
            if request.superseded:
                d["grant"] = STATE_I
            elif used and not (presence & requester_mask):
                # A back-invalidation took the writer's copy after its buffer was read
                d.update(plan=PLAN_WRITE, grant=STATE_I)
            else:
                d.update(plan=PLAN_WRITE, grant=STATE_SC if others else STATE_UC)
        elif op in ("CleanShared", "CleanOuter", "CleanPhysical"):
            if op == "CleanPhysical":
                d["plan"] = PLAN_CLEAN
            elif other_owner:
                d["plan"] = PLAN_SNOOP_DATA
            if used:
                d.update(snoop=SNP_CLEAN_INVALID, targets=other_owner,
                         dirty_to_slc=bool(other_owner), update=hit,
                         presence=presence & ~other_owner, owner=None)
        elif op in ("CleanInvalid", "MakeInvalid"):
            if used:
                d.update(snoop=SNP_CLEAN_INVALID, targets=others, update=hit, presence=0,
                         owner=None)
                if op == "CleanInvalid" and other_owner:
                    d.update(dirty_to_slc=True, plan=PLAN_SNOOP_DATA)
        elif op in ("IoRead", "NsRead"):
            d.update(data=True, plan=PLAN_READ)
            if used:
                d.update(snoop=SNP_SHARED, targets=owner_mask)
        elif op in ("IoWrite", "NsWrite"):
            d.update(data=not request.full_line, plan=PLAN_WRITE)
            if used:
                d.update(snoop=SNP_CLEAN_INVALID, targets=presence,
                         dirty_to_slc=(not request.full_line) and bool(owner_mask),
                         update=hit, presence=0, owner=None)
        elif op == "SlcClean":
            d["plan"] = PLAN_CLEAN
        elif op == "SlcCleanInval":
            d["plan"] = PLAN_INVALIDATE
        # A read fill is dirty when the round snoops the owner or the entry
        # holds a passed line, either of which DRAM may lack (interface,
        # Request classes)
        d["owner_snooped"] = bool(d["targets"] & owner_mask)
        return d

    def lookup(self, request, accept, pins, waiting_lines, locked):
        """Answer one request at its turn. pins: list of (line, way) held by the tracker."""
        line = request.line
        fset = line % self.filter_sets
        sset = line % self.slc_sets
        recent = [r for r in self.recent if 1 <= accept - r.accept <= RECENT_CYCLES]
        self.recent = [r for r in self.recent if accept - r.accept < RECENT_CYCLES]

        rsp = dict(kind=request.kind, entry=request.entry, line=line, retry=False)
        named = request.kind in (KIND_SLC_DROP, KIND_SLC_CLEAN)
        if not named and any(line in r.victim_lines for r in recent):
            rsp["retry"] = True
            return rsp

        ways = self.filter[fset]
        hits = [w for w in range(WAYS) if ways[w].valid and ways[w].line == line]
        hit = bool(hits) and self.hn
        entry = ways[hits[0]] if hit else FilterEntry()

        # Filter
        consulted = False
        update = allocate = False
        new_presence, new_owner = 0, None
        d = None
        if request.kind == KIND_ACCESS:
            d = self.decide(request, hit, entry)
            consulted = d["used"]
            allocate = d["allocate"]
            update = d["update"] and (hit or allocate)
            new_presence, new_owner = d["presence"], d["owner"]
        elif request.kind == KIND_REWRITE and self.hn:
            consulted = True
            new_presence = request.rewrite_presence
            new_owner = request.rewrite_owner if request.rewrite_owner_valid else None
            allocate = not hit and new_presence != 0
            update = hit or allocate

        rsp.update(filter_used=consulted, filter_hit=consulted and hit,
                   filter_presence=entry.presence if (consulted and hit) else 0,
                   filter_owner_valid=consulted and hit and entry.owner_valid,
                   filter_owner=entry.owner if (consulted and hit and entry.owner_valid) else 0)

        back_inval = None
        if update:
            if hit:
                way = hits[0]
            else:
                way = self.filter_victim(fset, waiting_lines)
                if ways[way].valid:
                    back_inval = (ways[way].line, ways[way].presence)
                    self.filter_next[fset] = (way + 1) % WAYS
            ways[way] = FilterEntry(valid=new_presence != 0, line=line, presence=new_presence,
                                    owner_valid=new_owner is not None and new_presence != 0,
                                    owner=new_owner if (new_owner is not None
                                                        and new_presence != 0) else 0)

        if d is not None:
            rsp.update(requester_lost=d["lost"], grant=d["grant"],
                       snoop=d["snoop"] if d["targets"] else None, snoop_targets=d["targets"],
                       snoop_dirty_to_slc=d["dirty_to_slc"])
        else:
            rsp.update(requester_lost=False, grant=None, snoop=None, snoop_targets=0,
                       snoop_dirty_to_slc=False)
        rsp["back_inval"] = back_inval

        # The SLC way of the filter victim line is kept for its back-invalidation,
        # so this lookup's fill must not take it
        victim_slc = None
        if back_inval:
            victim_set = back_inval[0] % self.slc_sets
            victim_slc = next(((victim_set, w) for w, tag in enumerate(self.slc[victim_set])
                               if tag.valid and tag.line == back_inval[0]), None)
        rsp["back_inval_slc"] = victim_slc[1] if victim_slc else None

        # SLC
        plan = {KIND_ACCESS: d["plan"] if d else PLAN_NONE, KIND_REWRITE: PLAN_NONE,
                KIND_SLC_DROP: PLAN_INVALIDATE, KIND_SLC_CLEAN: PLAN_CLEAN,
                KIND_SLC_DIRTY: PLAN_SNOOP_DATA}[request.kind]
        tags = self.slc[sset]
        slc_hits = [w for w in range(WAYS) if tags[w].valid and tags[w].line == line]
        slc_hit = bool(slc_hits)
        hit_dirty = slc_hit and tags[slc_hits[0]].dirty
        fill = False
        victim = None
        if named:
            way = request.slc_way
        elif slc_hit:
            way = slc_hits[0]
        else:
            way = None
            if request.kind == KIND_ACCESS and plan in (PLAN_READ, PLAN_WRITE, PLAN_SNOOP_DATA):
                way = self.slc_victim(sset, request, pins, recent, locked, victim_slc)
                fill = way is not None
        pin = request.kind in (KIND_ACCESS, KIND_SLC_DIRTY) and (
            (slc_hit and plan != PLAN_NONE) or fill)
        # A partial write reads its line even without a way, because the
        # write queue takes whole lines only (interface, Partial writes)
        dram = (request.kind == KIND_ACCESS and d["data"] and not slc_hit
                and (plan in (PLAN_READ, PLAN_WRITE) or fill))

        if plan in (PLAN_WRITE, PLAN_SNOOP_DATA) and slc_hit:
            tags[way].dirty = True
        elif plan == PLAN_CLEAN and (slc_hit or request.kind == KIND_SLC_CLEAN):
            tags[way].dirty = False
        elif plan == PLAN_INVALIDATE and (slc_hit or request.kind == KIND_SLC_DROP):
            tags[way] = SlcTag(valid=False, dirty=False, line=tags[way].line)
        if fill:
            if tags[way].valid:
                victim = (tags[way].line, tags[way].dirty)
                self.slc_next[sset] = (way + 1) % WAYS
            tags[way] = SlcTag(valid=True,
                               dirty=plan != PLAN_READ or d["owner_snooped"] or request.passed_line,
                               line=line)

        rsp.update(slc_hit=slc_hit, slc_dirty=hit_dirty, slc_fill=fill,
                   slc_way=way, slc_pin=pin, slc_victim=victim, dram_read=dram)

        record = Recent(accept=accept)
        if back_inval:
            record.victim_lines.append(back_inval[0])
        if victim and victim[1]:
            record.victim_lines.append(victim[0])
        if pin:
            record.pins.append((sset, way))
        if victim_slc:
            record.pins.append(victim_slc)
        self.recent.append(record)
        return rsp

    def filter_victim(self, fset, waiting_lines):
        ways = self.filter[fset]
        for way in range(WAYS):
            if not ways[way].valid:
                return way
        start = self.filter_next[fset]
        for step in range(WAYS):
            way = (start + step) % WAYS
            if ways[way].line not in waiting_lines:
                return way
        raise AssertionError("no filter victim without a waiting entry")

    def slc_victim(self, sset, request, pins, recent, locked, victim_slc):
        pinned = 0
        for pin_line, pin_way in pins:
            if pin_line % self.slc_sets == sset:
                pinned |= bit(pin_way)
        for record in recent:
            for pin_set, pin_way in record.pins:
                if pin_set == sset:
                    pinned |= bit(pin_way)
        if victim_slc and victim_slc[0] == sset:
            pinned |= bit(victim_slc[1])
        allowed = request.way_mask & ~pinned & (0xFF if request.time_critical else ~locked)
        tags = self.slc[sset]
        for way in range(WAYS):
            if allowed & bit(way) and not tags[way].valid:
                return way
        start = self.slc_next[sset]
        for step in range(WAYS):
            way = (start + step) % WAYS
            if allowed & bit(way):
                return way
        return None
