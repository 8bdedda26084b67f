"""Latency bound of every requester, from the formula and terms of the latency bound section."""

from dataclasses import dataclass

from model.encodings import MAINT_REQUESTER, NUM_SLOTS, SLOT_CYCLES, reset_slot_owner

NUM_ENTRIES = 16
POOL_MAINT_REQUESTER = 8


@dataclass(frozen=True)
class Terms:
    """Components without any wait, in cycles (latency bound section,
    Terms), and the constants of the waits."""
    admission: int = 3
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
    # Wp, the wait of a clean to physical storage for the writes queued
    # ahead of its copy or token, in its own requester's bound
    write_queue_wait: int = 252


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


# TC_ENTRIES at reset: two time-critical transactions for every cluster
RESET_TC_ENTRIES = 2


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
class Contenders:
    entries: int
    rounds: int
    addresses: int
    transactions: int


def contenders(regions, build=HN, tc_entries=None):
    """uE, uR, uA and uT (Contenders), counted from the host masks of the
    time-critical regions and the fields of TC_ENTRIES."""
    hosts = time_critical_hosts(regions)
    own = set()
    for requester, entries in build.reserved.items():
        if (hosts >> requester) & 1:
            own.update(entries)
    transactions = sum(own_urgent(requester, regions, build, tc_entries) for requester in build.reserved)
    return Contenders(len(own | set(build.cluster_entries)), transactions + len(build.cluster_entries),
                      transactions, transactions)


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
    """b(n): best-effort turns that fall into n urgent grants."""
    return 1 + max(count, 0) // terms.urgent_run


def urgent_grants(count, terms=TERMS):
    """Grants ahead of an urgent request among count urgent contenders."""
    others = max(count - 1, 0)
    return others + turns(others, terms)


def class_waits(urgent, regions, build=HN, terms=TERMS, tc_entries=None):
    """The waits of one class at the shared resources (Waits of each
    class). Every entry can make an urgent victim read at the SLC data
    port. A best-effort request waits for 8 urgent grants before each grant
    of another entry where any request can be urgent there. A tracker write
    also waits for a victim of its own line still in the victim path."""
    counts = contenders(regions, build, tc_entries)
    slc = urgent_grants(NUM_ENTRIES, terms)
    victim = slc + 1
    if urgent:
        grants = urgent_grants(counts.entries, terms)
        transactions = urgent_grants(counts.transactions, terms)
        return Waits(transactions, 2 * grants + 1, urgent_grants(counts.rounds, terms), slc,
                     2 * (transactions + 1), grants + terms.victim_path, victim)
    others = NUM_ENTRIES - 1
    best_effort = (terms.urgent_run + 1) * (others + 1) - 1

    def grants(count):
        return best_effort if count else others
    entries = grants(counts.entries)
    return Waits(grants(counts.transactions), 2 * entries + 1, grants(counts.rounds), best_effort,
                 2 * (grants(counts.transactions) + 1), entries + terms.victim_path, victim)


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
                start + waits.lookup + terms.drop)

    service = settle + terms.response + channel
    service_data = settle_data + terms.response + channel
    hold = max((service_data + terms.compack,) + paths(settle_data))
    return Hold(settle, settle_data, service, service_data, hold, max((service,) + paths(settle)))


def back_invalidation(regions, build=HN, terms=TERMS, tc_entries=None):
    """B, always of the urgent class, or 0 where nothing can back-invalidate."""
    if not build.cluster_entries:
        return 0
    waits = class_waits(True, regions, build, terms, tc_entries)
    return (waits.round + terms.snoop_round + waits.lookup + terms.lookup + max(waits.slc, waits.queue)
            + terms.write)


@dataclass(frozen=True)
class LineBound:
    """The terms of one requester on a line of one region."""
    wait: int
    admission: int
    others: int
    hold: int
    maintenance_hold: int
    back_invalidation: int
    service: int
    write_queue_wait: int

    @property
    def total(self):
        return (self.wait + self.admission + self.others * self.hold + self.maintenance_hold
                + self.back_invalidation + self.service + self.write_queue_wait)


def line_terms(requester, region, regions, wait, build=HN, terms=TERMS, write_data=True, write_queue=False,
               tc_entries=None):
    """Terms of L(r) for a transaction on a line of region. Predecessors
    count with the longest hold of their class over every requester's
    response channel. No other maintenance operation can be ahead of one of
    the engine's own, and its service is its own line operation."""
    urgent = bool(region.time_critical)
    waits = class_waits(urgent, regions, build, terms, tc_entries)
    hosts = hosts_of(region)

    def hold(who):
        return hold_paths(waits, channel_wait(urgent, who, regions, build, terms, tc_entries), terms)
    own = hold(requester)
    predecessor = hold_paths(waits, longest_channel(urgent, regions, build, terms, tc_entries), terms)
    others = bin(hosts & build.peers & ~(1 << requester)).count("1")
    maintenance = 0
    if (hosts >> build.maintenance) & 1 and requester != build.maintenance:
        maintenance = hold(build.maintenance).maintenance_hold
    back = back_invalidation(regions, build, terms, tc_entries) if region.shareable else 0
    if requester == build.maintenance:
        service = own.maintenance_hold
    else:
        service = own.service_data if write_data else own.service
    return LineBound(wait, terms.admission, others, predecessor.hold, maintenance, back, service,
                     terms.write_queue_wait if write_queue else 0)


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
        lookup = class_waits(True, regions, build, terms, tc_entries).lookup
        return (lookup + terms.lookup + max(hold(True), hold(False))
                + back_invalidation(regions, build, terms, tc_entries))
    return max(hold(urgent) for urgent in classes)
