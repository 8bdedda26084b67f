"""Latency bound of every requester, from the formula and terms of the latency bound section."""

from dataclasses import dataclass

from model.encodings import MAINT_REQUESTER, NUM_SLOTS, SLOT_CYCLES, reset_slot_owner

HN_PEERS = 0x0FF
POOL_PEERS = 0x0FF
POOL_MAINT_REQUESTER = 8


@dataclass(frozen=True)
class Terms:
    """Term figures in cycles (latency bound section, Terms)."""
    admission: int = 3
    service: int = 51
    hold: int = 63
    maintenance_hold: int = 40
    back_invalidation: int = 37
    write_queue_wait: int = 104


TERMS = Terms()

# Measuring at the pins: an AXI piece's decode time, and how long an entry
# may stay busy after its last response beat
PORT_DECODE = 2
RETIRE_ALLOWANCE = 46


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


@dataclass(frozen=True)
class Build:
    """What the bound of one build counts: the requesters that can be ahead
    on a line, whether a back-invalidation can be, and the engine."""
    peers: int
    maintenance: int
    filter: bool


HN = Build(HN_PEERS, MAINT_REQUESTER, True)
POOL = Build(POOL_PEERS, POOL_MAINT_REQUESTER, False)


def chain_terms(requester, region, build=HN, terms=TERMS, write_queue=False):
    """P(r) * H + Hm + B, and Wp where asked, for a line of one region. No
    other maintenance operation can be ahead of one of the engine's own."""
    hosts = hosts_of(region)
    others = bin(hosts & build.peers & ~(1 << requester)).count("1")
    total = others * terms.hold + (terms.write_queue_wait if write_queue else 0)
    if (hosts >> build.maintenance) & 1 and requester != build.maintenance:
        total += terms.maintenance_hold
    if build.filter and region.shareable:
        total += terms.back_invalidation
    return total


def service(requester, build=HN, terms=TERMS):
    """S, or for the engine its own line operation."""
    return terms.maintenance_hold if requester == build.maintenance else terms.service


def line_bound(requester, region, table, build=HN, terms=TERMS, write_queue=False, wait=None):
    """L(r) for a transaction on a line of region (None for a refused
    access), or None when the requester owns no slot. wait replaces W(r),
    as across a swap."""
    wait = slot_wait(table, requester) if wait is None else wait
    if wait is None:
        return None
    chain = chain_terms(requester, region, build, terms, write_queue) if region is not None else 0
    return wait + terms.admission + chain + service(requester, build, terms)


def register_bound(requester, regions, table, build=HN, terms=TERMS, write_queue_regions=(), wait=None):
    """BOUND[r] as software programs it: the worst region the requester can
    reach, or a refused access when it reaches none."""
    wait = slot_wait(table, requester) if wait is None else wait
    if wait is None:
        return None
    reachable = [(index, region) for index, region in enumerate(regions)
                 if enabled(region) and (hosts_of(region) >> requester) & 1]
    chain = max((chain_terms(requester, region, build, terms, index in write_queue_regions)
                 for index, region in reachable), default=0)
    return wait + terms.admission + chain + service(requester, build, terms)
