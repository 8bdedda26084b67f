"""Latency bound of every requester, from the formula and terms of the latency bound section."""

from dataclasses import dataclass

from model.encodings import MAINT_REQUESTER, NUM_CLUSTERS, NUM_SLOTS, SLOT_CYCLES, reset_slot_owner

NUM_ENTRIES = 16
POOL_MAINT_REQUESTER = 8


@dataclass(frozen=True)
class Terms:
    """Components without any wait, in cycles (latency bound section,
    Terms), and the constants of the waits."""
    admission: int = 2
    lookup: int = 3
    snoop_round: int = 32
    dram_read: int = 46
    slc_read: int = 4
    response: int = 2
    compack: int = 5
    write: int = 5
    buffer_read: int = 1
    drop: int = 4
    # A best-effort request gets the turn after this many urgent grants
    urgent_run: int = 8
    # Two victim read stages and four victim buffer slots ahead of a
    # tracker write of the same line
    victim_path: int = 6
    # Wp, the wait of a clean to physical storage for the DRAM writes of its
    # own line, in its own requester's bound
    write_queue_wait: int = 150


TERMS = Terms()

# Measuring at the pins: an AXI piece's decode time
PORT_DECODE = 2


@dataclass(frozen=True)
class Build:
    """Requesters and tracker entries of one build. reserved maps a
    requester to its reserved entries, and cluster_entries are the entries
    that can hold a cluster read, so can start a back-invalidation."""
    name: str
    peers: int
    maintenance: int
    reserved: dict
    pool: tuple
    cluster_entries: tuple

    def entries(self, requester):
        """E: how many entries the requester can hold."""
        return len(self.reserved.get(requester, ())) + len(self.pool)


HN = Build("hn", 0x0FF, MAINT_REQUESTER,
           {**{cluster: (2 * cluster, 2 * cluster + 1) for cluster in range(4)},
            **{4 + port: (8 + port,) for port in range(4)}, MAINT_REQUESTER: (12,)},
           (13, 14, 15), tuple(range(8)) + (13, 14, 15))
POOL = Build("pool", 0x0FF, POOL_MAINT_REQUESTER,
             {**{port: (port,) for port in range(8)}, POOL_MAINT_REQUESTER: (8,)},
             tuple(range(9, 16)), ())


def hosts_of(region):
    """Host mask of a model region or of a register setting."""
    return region.host_mask if hasattr(region, "host_mask") else region.hosts


def enabled(region):
    return getattr(region, "enable", True)


def reset_table():
    return [reset_slot_owner(slot) for slot in range(NUM_SLOTS)]


def pool_reset_table():
    return [POOL_MAINT_REQUESTER if slot == NUM_SLOTS - 1 else slot % 8 for slot in range(NUM_SLOTS)]


def owned_slots(table, requester):
    return [slot for slot, owner in enumerate(table) if owner == requester]


def slot_wait(table, requester):
    """W(r): from one cycle after the start of an owned slot to the start of
    the next, over the longest gap, wrapping. None without a slot."""
    owned = owned_slots(table, requester)
    if not owned:
        return None
    gaps = [(owned[(index + 1) % len(owned)] - slot) % NUM_SLOTS or NUM_SLOTS for index, slot in enumerate(owned)]
    return SLOT_CYCLES * max(gaps) - 1


def swap_wait(old, new, requester):
    """W(r) while a swap is pending: the longest gap in either table, or from
    the last old slot of r to its first new slot in the next frame."""
    waits = [wait for wait in (slot_wait(old, requester), slot_wait(new, requester)) if wait is not None]
    old_slots, new_slots = owned_slots(old, requester), owned_slots(new, requester)
    if old_slots and new_slots:
        waits.append(SLOT_CYCLES * (NUM_SLOTS - old_slots[-1] + new_slots[0]) - 1)
    return max(waits, default=None)


# TC_ENTRIES at reset: one time-critical transaction for every cluster
RESET_TC_ENTRIES = 1


def time_critical_hosts(regions):
    mask = 0
    for region in regions:
        if enabled(region) and region.time_critical:
            mask |= hosts_of(region)
    return mask


def own_urgent(requester, regions, build=HN, tc_entries=None):
    """uC(r): the time-critical transactions r can hold, its field of
    TC_ENTRIES within its reserved entries, or 0 outside every
    time-critical host mask."""
    if not (time_critical_hosts(regions) >> requester) & 1 or requester not in build.reserved:
        return 0
    limit = (tc_entries or {}).get(requester, RESET_TC_ENTRIES)
    return min(limit, len(build.reserved[requester]))


@dataclass(frozen=True)
class Uses:
    """Requests one transaction makes at each resource while every contract
    holds (Arbitration after admission, Grants ahead): its own, those of the
    back-invalidation it starts, and those of one back-invalidation it gives
    its key to as the oldest waiter, with the starting entry's own SLC
    accesses and victim read that go with that key. The pass of a
    back-invalidation's line to the entry behind it has the oldest waiter's
    key. At the SLC data port it also gives its key to two victim reads of
    its own line."""
    buffer: int
    lookup: int
    round: int
    slc: int
    address: int
    queue: int


def transaction_uses(build=HN):
    # Own: buffer read, access, retried access, drop; one round; SLC read,
    # write and victim read, and two victim reads that wait for it; one write.
    # Started back-invalidation: one of each. Inherited: one of each, the pass
    # of its line, and the SLC read, write and victim read of the starting
    # entry.
    if not build.cluster_entries:
        return Uses(buffer=1, lookup=3, round=1, slc=2 + 1 + 2, address=1, queue=1)
    return Uses(buffer=1 + 1, lookup=3 + 1 + 1, round=1 + 1 + 1, slc=2 + 1 + 2 + 1 + (1 + 3), address=1,
                queue=1 + 1 + 1)


def time_critical_transactions(regions, build=HN, tc_entries=None):
    """uT: the time-critical transactions in flight at most."""
    return sum(own_urgent(requester, regions, build, tc_entries) for requester in build.reserved)


@dataclass(frozen=True)
class Waits:
    buffer: int
    lookup: int
    round: int
    slc: int
    address: int
    queue: int
    victim: int


def turns(count, terms=TERMS):
    """b(n): best-effort turns that fall into n time-critical grants."""
    return 1 + max(count, 0) // terms.urgent_run


def urgent_wait(ahead, terms=TERMS):
    """Grants before a time-critical request with ahead time-critical
    grants before it."""
    return ahead + turns(ahead, terms)


def relaxed_wait(ahead, any_urgent, terms=TERMS):
    """Grants before a best-effort request with ahead best-effort grants
    before it, each after a run of time-critical grants."""
    return (terms.urgent_run + 1) * (ahead + 1) - 1 if any_urgent else ahead


def class_waits(urgent, regions, build=HN, terms=TERMS, tc_entries=None):
    """The waits of one class at the shared resources (Waits of each
    class) under time-critical-then-oldest order. A time-critical request
    waits for the uses of the other uT - 1 time-critical transactions, which
    can all be older. A best-effort request waits for the uses of every
    other entry's transaction, with a run of time-critical grants before each
    where time-critical work can exist. A victim read waits in the order of
    its key, and a best-effort one can take a waiter's time-critical key part
    way through, so it can meet both waits. A tracker write also waits for a
    victim of its own line still in the victim path."""
    uses = transaction_uses(build)
    transactions = time_critical_transactions(regions, build, tc_entries)
    urgent_slc = urgent_wait(max(transactions - 1, 0) * uses.slc, terms)
    if urgent:
        older = max(transactions - 1, 0)
        return Waits(urgent_wait(older * uses.buffer, terms), urgent_wait(older * uses.lookup, terms) + 1,
                     urgent_wait(older * uses.round, terms), urgent_slc,
                     2 * (urgent_wait(older * uses.address, terms) + 1),
                     urgent_wait(older * uses.queue, terms) + terms.victim_path, urgent_slc + 1)
    older = NUM_ENTRIES - 1
    any_urgent = transactions > 0

    def grants(per_transaction):
        return relaxed_wait(older * per_transaction, any_urgent, terms)
    return Waits(grants(uses.buffer), grants(uses.lookup) + 1, grants(uses.round), grants(uses.slc),
                 2 * (grants(uses.address) + 1), grants(uses.queue) + terms.victim_path,
                 grants(uses.slc) + (urgent_slc if any_urgent else 0) + 1)


def channel_wait(urgent, requester, regions, build=HN, terms=TERMS, tc_entries=None):
    """Wch of a requester's response and data channel. An urgent line waits
    for the started line and one of each other time-critical entry of the
    requester, with the turns. A best-effort line is also passed by urgent
    lines of transactions admitted while it waits, one per slot, which is
    where 8 x (E + uC + 1) comes from. Without time-critical work the
    channel is round-robin."""
    count = own_urgent(requester, regions, build, tc_entries)
    entries = build.entries(requester)
    if not count:
        return 4 * (entries - 1)
    if urgent:
        return 4 * (count + turns(count - 1, terms))
    return 8 * (entries + count + 1)


def longest_channel(urgent, regions, build=HN, terms=TERMS, tc_entries=None):
    """The longest Wch over the requesters that can hold a transaction of
    the class, for predecessors whose requester is not known."""
    requesters = [requester for requester in build.reserved
                  if not urgent or own_urgent(requester, regions, build, tc_entries)]
    return max((channel_wait(urgent, requester, regions, build, terms, tc_entries) for requester in requesters),
               default=0)


@dataclass(frozen=True)
class Hold:
    """Settle time, S, H and Hm of one class, for one response channel. S
    and settle are without write data, S_data and settle_data with it."""
    settle: int
    settle_data: int
    service: int
    service_data: int
    hold: int
    maintenance_hold: int


def hold_paths(waits, channel, terms=TERMS):
    """Hold paths of the latency bound section, with channel the Wch of the
    response channel."""
    settle = waits.lookup + terms.lookup + max(waits.round + terms.snoop_round, waits.address + terms.dram_read,
                                               waits.slc + terms.slc_read)
    settle_data = settle + waits.buffer + terms.buffer_read

    def paths(start):
        return (max(start, waits.lookup + terms.lookup + waits.victim) + waits.slc + terms.write,
                start + waits.queue + terms.write,
                start + waits.lookup + terms.drop,
                start + waits.buffer + PASS)

    service = settle + terms.response + channel
    service_data = settle_data + terms.response + channel
    hold = max((service_data + terms.compack,) + paths(settle_data))
    return Hold(settle, settle_data, service, service_data, hold, max((service,) + paths(settle)))


def back_invalidation(urgent, regions, build=HN, terms=TERMS, tc_entries=None):
    """B of a back-invalidation of the class, or 0 where nothing can
    back-invalidate. One ahead of a transaction has the class and age of its
    oldest waiter, whose region is the transaction's own. Its SLC write can
    wait one more grant for its entry's own SLC read, and the pass of its
    line runs beside its lookup."""
    if not build.cluster_entries:
        return 0
    waits = class_waits(urgent, regions, build, terms, tc_entries)
    settled = waits.round + terms.snoop_round
    return max(settled + waits.lookup + terms.lookup + max(waits.slc + 1, waits.queue) + terms.write,
               settled + waits.buffer + PASS)


@dataclass(frozen=True)
class TermFigures:
    """The per-entry term figures of one requester on a line of one region,
    each with every wait counted on its own, as the term checks assert them."""
    others: int
    hold: int
    maintenance_hold: int
    back_invalidation: int
    service: int


def term_figures(requester, region, regions, build=HN, terms=TERMS, write_data=True, tc_entries=None):
    """Per-entry figures of the term checks for a transaction on a line of
    region. Predecessors count with the longest hold of their class over every
    requester's response channel."""
    urgent = bool(region.time_critical)
    waits = class_waits(urgent, regions, build, terms, tc_entries)
    hosts = hosts_of(region)
    own = hold_paths(waits, channel_wait(urgent, requester, regions, build, terms, tc_entries), terms)
    predecessor = hold_paths(waits, longest_channel(urgent, regions, build, terms, tc_entries), terms)
    maintenance = hold_paths(waits, channel_wait(urgent, build.maintenance, regions, build, terms, tc_entries),
                             terms).maintenance_hold
    back = back_invalidation(urgent, regions, build, terms, tc_entries) if region.shareable else 0
    if requester == build.maintenance:
        service = own.maintenance_hold
    else:
        service = own.service_data if write_data else own.service
    return TermFigures(bin(hosts & build.peers & ~(1 << requester)).count("1"), predecessor.hold, maintenance,
                       back, service)


# Whole-transaction bound (latency bound section, Whole-transaction bound).
# Every path of a chain entry is taken with no grant ahead of it and with its
# line passed, and every wait at a shared resource is counted once over the
# whole latency in the interference term.
LOOKUP_GRANT = 1
DRAM_GRANT = 2
SNOOP_WRITE = 5
VICTIM_ACCEPT = 1
PASS = 2
# Turn cycles on the critical path of one chain entry (buffer read, lookup,
# DRAM address, victim read and SLC write, and the victim read it may wait
# for before release) and of a back-invalidation with the lookup it sends back
ENTRY_TURNS = 1 + 1 + DRAM_GRANT + 2 + 1
BACK_INVAL_TURNS = 3 + 1
VICTIM_CLAIM = 2


@dataclass(frozen=True)
class ChainTerms:
    service: int
    service_write: int
    hold: int
    maintenance_hold: int
    back_invalidation: int
    retry: int
    dram: int


def chain_terms(channel, terms=TERMS):
    """Paths of one chain entry with no grant ahead, the line passed, and
    channel the wait of its response channel."""
    lookup = LOOKUP_GRANT + terms.lookup
    settled = lookup + max(terms.snoop_round, terms.slc_read)
    settled_write = settled + terms.buffer_read
    service_write = settled_write + terms.response + channel
    victim = lookup + VICTIM_ACCEPT
    hold = max(service_write + terms.compack, max(settled_write, victim) + SNOOP_WRITE,
               settled_write + terms.victim_path + SNOOP_WRITE, settled_write + lookup + 1, settled_write + PASS)
    maintenance = max(settled + terms.response + channel, max(settled, victim) + SNOOP_WRITE,
                      settled + terms.victim_path + SNOOP_WRITE, settled + lookup + 1, settled + PASS)
    back = terms.snoop_round + lookup + max(1, terms.victim_path) + SNOOP_WRITE
    return ChainTerms(settled + terms.response + channel, service_write, hold, maintenance, back, lookup,
                      max(DRAM_GRANT + terms.dram_read - terms.snoop_round, 0))


@dataclass(frozen=True)
class Cost:
    """Grant cycles at each shared resource."""
    buffer: int = 0
    lookup: int = 0
    round: int = 0
    slc: int = 0
    read: int = 0
    write: int = 0

    def __add__(self, other):
        return Cost(*(a + b for a, b in zip(self.fields(), other.fields())))

    def __mul__(self, count):
        return Cost(*(a * count for a in self.fields()))

    def fields(self):
        return (self.buffer, self.lookup, self.round, self.slc, self.read, self.write)

    @property
    def total(self):
        return sum(self.fields())

    def turns(self, terms=TERMS):
        """Best-effort turns that fall among these time-critical grants."""
        run = terms.urgent_run
        return (self.buffer // run + self.lookup // run + self.round // run + self.slc // run
                + (self.read // DRAM_GRANT) // run * DRAM_GRANT + self.write // run)


def off_chain_cost(build=HN):
    """Every use of an older transaction that is not on our chain, with the
    pass of its line to the entry behind it on the port buffer bus."""
    uses = transaction_uses(build)
    return Cost(uses.buffer + 1, uses.lookup, uses.round, uses.slc, DRAM_GRANT * uses.address, uses.queue)


def on_chain_cost(build=HN):
    """Uses of a chain predecessor outside its hold: its SLC write after the
    hand-over, and the back-invalidations it starts or gives its key to,
    with the pass of the second and the SLC read, write and victim read of
    the entry that started it."""
    if not build.cluster_entries:
        return Cost(slc=1)
    return Cost(buffer=1, lookup=2, round=2, slc=1 + 2 + 3, write=2)


def own_back_inval_cost(build=HN):
    return Cost(lookup=1, round=1, slc=1, write=1) if build.cluster_entries else Cost()


@dataclass(frozen=True)
class Seen:
    """What a transaction finds ahead of it on its chain."""
    peers: int = 0
    engine: int = 0
    dropping: int = 0
    back_inval: bool = False
    older: int = 0


def line_reads(seen):
    """n: the first read of the chain, and one more behind each dropper that
    has a reader behind it (a peer that drops nothing, or ourselves). A
    back-invalidation passes the line it took or its round data."""
    return min(1 + seen.dropping, seen.peers - seen.dropping + 1)


def transaction_bound(requester, urgent, seen, regions, build=HN, terms=TERMS, write_data=True, tc_entries=None):
    """Bound from the first cycle of the admitting slot to the last response
    beat, for the chain seen, as the whole-transaction check asserts it."""
    longest = longest_channel(urgent, regions, build, terms, tc_entries)
    own = chain_terms(channel_wait(urgent, requester, regions, build, terms, tc_entries), terms)
    peer = chain_terms(longest, terms)
    engine = chain_terms(channel_wait(urgent, build.maintenance, regions, build, terms, tc_entries), terms)
    chain = seen.peers + seen.engine
    off_chain = max(seen.older - chain, 0)
    reads = line_reads(seen)
    base = (terms.admission + seen.peers * peer.hold + seen.engine * engine.maintenance_hold + reads * own.dram
            + (chain + 1 + int(seen.back_inval)) * VICTIM_CLAIM)
    if seen.back_inval:
        base += own.back_invalidation + own.retry
    if requester == build.maintenance:
        base += own.maintenance_hold
    else:
        base += own.service_write if write_data else own.service
    interference = off_chain_cost(build) * off_chain + on_chain_cost(build) * chain + own_back_inval_cost(build)
    turns = (chain + 1) * ENTRY_TURNS + (BACK_INVAL_TURNS if seen.back_inval else 0)
    if urgent:
        return base + interference.total + turns + interference.turns(terms)
    return base + (terms.urgent_run + 1) * interference.total + terms.urgent_run * turns


@dataclass(frozen=True)
class LineBound:
    """The terms of one requester on a line of one region, in the worst case
    of the whole-transaction bound."""
    wait: int
    seen: Seen
    reads: int
    after_admission: int
    write_queue_wait: int

    @property
    def total(self):
        return self.wait + self.after_admission + self.write_queue_wait


def worst_seen(requester, region, regions, build=HN, tc_entries=None):
    """The longest chain a transaction of requester can find on a line of
    region, with the older transactions of its class."""
    urgent = bool(region.time_critical)
    hosts = hosts_of(region)
    peers = bin(hosts & build.peers & ~(1 << requester)).count("1")
    engine = int(bool((hosts >> build.maintenance) & 1) and requester != build.maintenance)
    back = bool(region.shareable) and bool(build.cluster_entries)
    clusters = bin(hosts & ((1 << NUM_CLUSTERS) - 1) & ~(1 << requester)).count("1") if build.cluster_entries else 0
    if urgent:
        older = max(time_critical_transactions(regions, build, tc_entries) - 1, peers + engine)
    else:
        older = NUM_ENTRIES - 1
    return [Seen(peers, engine, dropping, back, older) for dropping in range(clusters + 1)]


def line_terms(requester, region, regions, wait, build=HN, terms=TERMS, write_data=True, write_queue=False,
               tc_entries=None):
    """Terms of L(r) for a transaction on a line of region: the slot wait and
    the worst whole-transaction bound over the chains it can find."""
    urgent = bool(region.time_critical)
    best = None
    for seen in worst_seen(requester, region, regions, build, tc_entries):
        figure = transaction_bound(requester, urgent, seen, regions, build, terms, write_data, tc_entries)
        if best is None or figure > best[0]:
            best = (figure, seen)
    figure, seen = best
    return LineBound(wait, seen, line_reads(seen), figure, terms.write_queue_wait if write_queue else 0)


@dataclass(frozen=True)
class Refused:
    """A refused access has no region. We bound it as a best-effort access
    of a private region that only its requester reaches, which covers its
    lookup and response waits."""
    host_mask: int
    shareable: bool = False
    time_critical: bool = False


def line_bound(requester, region, table, regions=None, build=HN, terms=TERMS, write_data=True,
               write_queue=False, wait=None, tc_entries=None):
    """L(r) for a transaction on a line of region (None for a refused
    access), or None when the requester owns no slot. regions is the whole
    region table the contenders are counted from, region alone when not
    given. wait replaces W(r), as across a swap."""
    wait = slot_wait(table, requester) if wait is None else wait
    if wait is None:
        return None
    if region is None:
        region = Refused(1 << requester)
    regions = [region] if regions is None else regions
    return line_terms(requester, region, regions, wait, build, terms, write_data, write_queue, tc_entries).total


def register_bound(requester, regions, table, build=HN, terms=TERMS, write_queue_regions=(), wait=None,
                   tc_entries=None):
    """BOUND[r] as software programs it: the worst region the requester can
    reach, with write data, or a refused access when it reaches none."""
    wait = slot_wait(table, requester) if wait is None else wait
    if wait is None:
        return None
    reachable = [(index, region) for index, region in enumerate(regions)
                 if enabled(region) and (hosts_of(region) >> requester) & 1]
    if not reachable:
        return line_bound(requester, None, table, regions, build, terms, wait=wait, tc_entries=tc_entries)
    return max(line_terms(requester, region, regions, wait, build, terms, write_queue=index in write_queue_regions,
                          tc_entries=tc_entries).total for index, region in reachable)


def retire_allowance(requester, regions, build=HN, terms=TERMS, tc_entries=None):
    """R: how long an entry may stay busy after its last response beat. H of
    the classes the requester can use, or for an entry that can start a
    back-invalidation the lookup, the longer H of the two classes and B."""
    reachable = [region for region in regions if enabled(region) and (hosts_of(region) >> requester) & 1]

    def hold(urgent):
        waits = class_waits(urgent, regions, build, terms, tc_entries)
        return hold_paths(waits, longest_channel(urgent, regions, build, terms, tc_entries), terms).hold
    classes = {bool(region.time_critical) for region in reachable} or {True, False}
    if requester in build.reserved and set(build.reserved[requester]) & set(build.cluster_entries):
        lookup = max(class_waits(urgent, regions, build, terms, tc_entries).lookup for urgent in (True, False))
        return (lookup + terms.lookup + max(hold(True), hold(False))
                + max(back_invalidation(urgent, regions, build, terms, tc_entries) for urgent in (True, False)))
    return max(hold(urgent) for urgent in classes)
