"""Transaction-level reference model of the home: regions, snoop filter, SLC and memory."""

from dataclasses import dataclass, field

from .cluster_cache import SnoopAnswer, snoop_answer, write_clean_state
from .encodings import (
    AXI_CACHE_MODIFIABLE_BIT, AXI_USER_SNOOP_BIT, FILTER_WAYS, FIRST_IO_REQUESTER,
    LINE_BYTES, NUM_CLUSTERS, NUM_REGIONS, REGION_GRANULE_SHIFT, SLC_WAYS, AxiResp, Err,
    Req, Snp, State, initial_line, merge,
)

FULL_STROBE = (1 << LINE_BYTES) - 1
GRANULE_LINE_SHIFT = REGION_GRANULE_SHIFT - 6


@dataclass
class Region:
    enable: bool = False
    base: int = 0
    limit: int = 0
    host_mask: int = 0
    shareable: bool = False
    time_critical: bool = False
    way_mask: int = 0xFF

    def matches(self, line):
        granule = line >> GRANULE_LINE_SHIFT
        return self.enable and self.base <= granule <= self.limit


@dataclass
class FilterEntry:
    line: int
    presence: set = field(default_factory=set)
    owner: int = None


@dataclass
class PortWrite:
    opcode: Req
    data: bytes
    superseded: bool = False
    stale: bool = False
    admitted: object = None

    def admitted_before_crossing(self):
        return self.admitted is not None and self.admitted()


@dataclass
class Outcome:
    """What one transaction returns, which snoops it sends and what it changes."""
    err: Err = Err.OKAY
    state: State = State.I
    data: bytes = None
    snoops: dict = field(default_factory=dict)
    back_invalidation: tuple = None
    superseded: bool = False
    lost_copy: bool = False
    timed_out: set = field(default_factory=set)
    persisted: bool = False
    kept: set = field(default_factory=set)
    dram_read: bool = False
    slc_fill: bool = False
    region: int = None

    @property
    def with_data(self):
        return self.data is not None and self.err == Err.OKAY


class FilterModel:
    def __init__(self, entries):
        self.sets = entries // FILTER_WAYS
        self.ways = [[None] * FILTER_WAYS for _ in range(self.sets)]
        self.pointer = [0] * self.sets
        self.index = {}

    def set_of(self, line):
        return line % self.sets

    def entry(self, line):
        return self.index.get(line)

    def allocate(self, line, waiting=()):
        """Place a new entry and return the entry it evicted, if any. A line
        with a transaction waiting on it is never the victim."""
        ways = self.ways[self.set_of(line)]
        victim = None
        if None in ways:
            way = ways.index(None)
        else:
            set_index = self.set_of(line)
            start = self.pointer[set_index]
            choices = [(start + step) % FILTER_WAYS for step in range(FILTER_WAYS)]
            choices = [way for way in choices if ways[way].line not in waiting]
            if not choices:
                raise AssertionError(f"every line of the filter set of {line:#x} has a waiting transaction")
            way = choices[0]
            self.pointer[set_index] = (way + 1) % FILTER_WAYS
            victim = ways[way]
            del self.index[victim.line]
        entry = FilterEntry(line)
        ways[way] = entry
        self.index[line] = entry
        return entry, victim

    def remove(self, line):
        entry = self.index.pop(line, None)
        if entry is not None:
            ways = self.ways[self.set_of(line)]
            ways[ways.index(entry)] = None

    def lines(self):
        return list(self.index)


class SlcModel:
    """Write-back SLC with region way masks and locked ways. Victims go to DRAM."""

    def __init__(self, kib):
        self.sets = kib * 1024 // (LINE_BYTES * SLC_WAYS)
        self.ways = [[None] * SLC_WAYS for _ in range(self.sets)]
        self.pointer = [0] * self.sets
        self.index = {}

    def set_of(self, line):
        return line % self.sets

    def lookup(self, line):
        return self.index.get(line)

    def allowed_ways(self, region, locked_ways):
        mask = region.way_mask if region is not None else 0xFF
        if region is not None and not region.time_critical:
            mask &= ~locked_ways
        return [way for way in range(SLC_WAYS) if (mask >> way) & 1]

    def fill(self, line, data, dirty, region, locked_ways):
        """Allocate a way. Returns (allocated, victim) where victim is (line, data, dirty)."""
        allowed = self.allowed_ways(region, locked_ways)
        if not allowed:
            return False, None
        set_index = self.set_of(line)
        ways = self.ways[set_index]
        free = [way for way in allowed if ways[way] is None]
        if free:
            way = free[0]
            victim = None
        else:
            way = allowed[self.pointer[set_index] % len(allowed)]
            self.pointer[set_index] += 1
            victim = ways[way]
            del self.index[victim[0]]
        ways[way] = [line, bytes(data), dirty]
        self.index[line] = ways[way]
        return True, victim

    def dirty_lines(self):
        return {line: entry[1] for line, entry in self.index.items() if entry[2]}

    def clear(self):
        self.ways = [[None] * SLC_WAYS for _ in range(self.sets)]
        self.pointer = [0] * self.sets
        self.index = {}


class HomeModel:
    def __init__(self, filter_entries=4096, slc_kib=128, initial=initial_line):
        self.initial = initial
        self.filter_entries = filter_entries
        self.slc_kib = slc_kib
        self.regions = [Region() for _ in range(NUM_REGIONS)]
        self.locked_ways = 0
        self.filter = FilterModel(filter_entries)
        self.slc = SlcModel(slc_kib)
        self.dram = {}
        self.copies = [dict() for _ in range(NUM_CLUSTERS)]
        self.port_writes = [dict() for _ in range(NUM_CLUSTERS)]
        self.back_invalidations = []
        self.snoop_count = 0
        self.late = set()
        self.waiting = set()
        self.dram_error = False
        self.passed = None
        self.ways_busy = False
        # Lines whose DRAM writes fail: DRAM keeps its old data
        self.write_errors = set()

    # Reset and configuration

    def reset(self, dram_image=None):
        """Everything but DRAM is lost. The DRAM image after a reset is what the
        DRAM model holds, because writes cut by the reset may or may not land."""
        if dram_image is not None:
            self.dram = dict(dram_image)
        self.regions = [Region() for _ in range(NUM_REGIONS)]
        self.locked_ways = 0
        self.filter = FilterModel(self.filter_entries)
        self.slc.clear()
        self.copies = [dict() for _ in range(NUM_CLUSTERS)]
        self.port_writes = [dict() for _ in range(NUM_CLUSTERS)]

    def set_region(self, index, region):
        self.regions[index] = region

    def region_for(self, line):
        for index, region in enumerate(self.regions):
            if region.matches(line):
                return index, region
        return None, None

    def check_region(self, requester, line):
        index, region = self.region_for(line)
        if region is None:
            return Err.DECODE, None, None
        if not (region.host_mask >> requester) & 1:
            return Err.NON_DATA, index, region
        return Err.OKAY, index, region

    # Memory image

    def dram_line(self, line):
        return self.dram.get(line, self.initial(line))

    def write_dram(self, line, data):
        if line not in self.write_errors:
            self.dram[line] = data

    def poc_line(self, line):
        """The value at the point of coherence: the SLC, else DRAM."""
        entry = self.slc.lookup(line)
        return entry[1] if entry else self.dram_line(line)

    def read_poc(self, line, region, outcome, snoop_data=None, owner_snooped=False, passed=None,
                 ways_busy=False):
        """The line a read returns: the owner's snoop data, else the line
        passed on by the transaction ahead, else the SLC, else DRAM. A read
        that misses the SLC fills a way with that line, dirty when its round
        snooped the line's owner or it holds a passed line, either of which
        DRAM may lack. With ways_busy every allowed way had pending work at
        the lookup, so a miss fills nothing."""
        entry = self.slc.lookup(line)
        newer = snoop_data if snoop_data is not None else passed
        if entry:
            return entry[1] if newer is None else newer
        data = newer
        if data is None:
            outcome.dram_read = True
            data = self.dram_line(line)
        if ways_busy:
            return data
        dirty = owner_snooped or passed is not None
        allocated, victim = self.slc.fill(line, data, dirty, region, self.locked_ways)
        outcome.slc_fill = allocated
        self.retire_victim(victim)
        return data

    def write_poc(self, line, data, region, strobe=FULL_STROBE):
        entry = self.slc.lookup(line)
        if entry:
            entry[1] = merge(entry[1], data, strobe)
            entry[2] = True
            return
        merged = merge(self.dram_line(line), data, strobe)
        allocated, victim = self.slc.fill(line, merged, True, region, self.locked_ways)
        self.retire_victim(victim)
        if not allocated:
            self.write_dram(line, merged)

    def retire_victim(self, victim):
        if victim is not None and victim[2]:
            self.write_dram(victim[0], victim[1])

    def clean_slc(self):
        """Write every dirty SLC line to DRAM, as a full SLC clean does."""
        for line, data in self.slc.dirty_lines().items():
            self.write_dram(line, data)
            self.slc.lookup(line)[2] = False

    def image(self, lines):
        return {line: self.poc_line(line) for line in lines}

    # Cluster copies, as the clusters report silent changes

    def copy_state(self, cluster, line):
        return self.copies[cluster].get(line, (State.I, None))[0]

    def copy_data(self, cluster, line):
        return self.copies[cluster].get(line, (State.I, None))[1]

    def set_copy(self, cluster, line, state, data=None):
        if cluster is None:
            return
        if state == State.I:
            self.copies[cluster].pop(line, None)
        else:
            self.copies[cluster][line] = (State(state), data)

    def note_store(self, cluster, line, data):
        state = self.copy_state(cluster, line)
        if state not in (State.UC, State.UD, State.UCE):
            raise AssertionError(f"cluster {cluster} stores to {line:#x} in {state.name}")
        self.set_copy(cluster, line, State.UD, bytes(data))

    def note_silent_evict(self, cluster, line):
        if self.copy_state(cluster, line) not in (State.SC, State.UC, State.UCE, State.I):
            raise AssertionError(f"cluster {cluster} drops dirty line {line:#x}")
        self.set_copy(cluster, line, State.I)

    # Snoops, with the port's write-back crossing

    def snoop(self, cluster, line, opcode, late=False):
        """A late answer reaches the port after its round timed out, so it
        passes unchanged and never supersedes a write-back."""
        self.snoop_count += 1
        state = self.copy_state(cluster, line)
        pending = self.port_writes[cluster].get(line)
        answer = snoop_answer(state, opcode, self.copy_data(cluster, line))
        if pending is not None and not pending.superseded and not late:
            if opcode == Snp.SHARED:
                answer = SnoopAnswer(answer.state, pending.data, False)
            else:
                # An admitted write-back keeps its place on the chain, but its
                # data is now older than what the snooper may write before it
                answer = SnoopAnswer(State.I, pending.data, True)
                if pending.admitted_before_crossing():
                    pending.stale = True
                else:
                    pending.superseded = True
        self.set_copy(cluster, line, answer.state, self.copy_data(cluster, line))
        return answer

    def back_invalidate(self, victim, outcome):
        present = set(victim.presence)
        outcome.back_invalidation = (victim.line, present)
        self.back_invalidations.append((victim.line, present))
        for cluster in sorted(present):
            late = cluster in self.late
            answer = self.snoop(cluster, victim.line, Snp.CLEAN_INVALID, late=late)
            if late:
                # The cluster gives the line up and its answer is dropped.
                # The request's own round and response do not wait for it.
                continue
            if answer.data is not None and answer.pass_dirty:
                if self.slc.lookup(victim.line):
                    self.write_poc(victim.line, answer.data, None)
                else:
                    self.write_dram(victim.line, answer.data)

    def filter_entry(self, line, outcome):
        entry = self.filter.entry(line)
        if entry is None:
            entry, victim = self.filter.allocate(line, self.waiting)
            if victim is not None and victim.presence:
                self.back_invalidate(victim, outcome)
        return entry

    def release_presence(self, cluster, line):
        entry = self.filter.entry(line)
        if entry is None:
            return
        entry.presence.discard(cluster)
        if entry.owner == cluster:
            entry.owner = None
        if not entry.presence:
            self.filter.remove(line)

    # Cluster requests

    def issue_write(self, cluster, opcode, line, data, admitted=None):
        """A write-back or write-clean leaves the cluster with its data.
        admitted tells, once asked, whether the write-back had left the
        port's admission queue when an invalidating snoop crossed it."""
        state = self.copy_state(cluster, line)
        self.port_writes[cluster][line] = PortWrite(Req(opcode), bytes(data), admitted=admitted)
        if opcode == Req.WRITE_BACK_FULL:
            self.set_copy(cluster, line, State.I)
        elif state == State.UD:
            self.set_copy(cluster, line, State.UC, bytes(data))
        elif state == State.SD:
            self.set_copy(cluster, line, State.SC, bytes(data))

    def admit_write(self, cluster, line):
        """The write-back has left its port's admission queue, so a later
        invalidating snoop no longer supersedes it."""
        self.port_writes[cluster][line].admitted = lambda: True

    def issue_evict(self, cluster, line):
        self.set_copy(cluster, line, State.I)

    def cluster_request(self, cluster, opcode, line, late=(), dram_error=False, write_error=False, waiting=(),
                        passed=None, ways_busy=False):
        """Serve one cluster request at its point of serialization. Clusters
        in late miss the snoop contract on this request and on its
        back-invalidation, dram_error makes its DRAM read fail, and
        write_error makes the DRAM write that a clean to physical storage
        waits for fail (its own copy or an older queued write of the line).
        Lines in waiting have a transaction queued on them that has not been
        looked up, so the filter does not evict them. A read takes passed,
        the line that the transaction ahead of it on the chain passed on,
        and with ways_busy its lookup found no allowed way free."""
        opcode = Req(opcode)
        err, index, region = self.check_region(cluster, line)
        outcome = Outcome(region=index)
        self.late = set(late)
        self.waiting = set(waiting)
        self.dram_error = dram_error
        self.passed = passed
        self.ways_busy = ways_busy
        if err != Err.OKAY:
            outcome.err = err
            self.port_writes[cluster].pop(line, None)
            return outcome
        handler = {
            Req.READ_SHARED: self.read_shared,
            Req.READ_UNIQUE: self.read_unique,
            Req.CLEAN_UNIQUE: self.clean_unique,
            Req.MAKE_UNIQUE: self.make_unique,
            Req.WRITE_BACK_FULL: self.write_back,
            Req.WRITE_CLEAN_FULL: self.write_clean,
            Req.EVICT: self.evict,
            Req.CLEAN_SHARED: self.clean_shared,
            Req.CLEAN_OUTER: self.clean_shared,
            Req.CLEAN_PHYSICAL: self.clean_physical,
            Req.CLEAN_INVALID: self.clean_invalid,
            Req.MAKE_INVALID: self.make_invalid,
        }.get(opcode)
        if handler is None:
            raise NotImplementedError(f"{opcode.name} is not in this release")
        held = (self.copy_state(cluster, line), self.copy_data(cluster, line))
        dram_before = self.dram.get(line)
        handler(cluster, line, region, outcome)
        if dram_error and outcome.dram_read:
            self.fail_dram_read(cluster, line, held, outcome)
        if write_error and opcode == Req.CLEAN_PHYSICAL and outcome.err == Err.OKAY:
            self.fail_persist(line, dram_before, outcome)
        return outcome

    def fail_persist(self, line, dram_before, outcome):
        """DRAM keeps what it had and the SLC way stays clean, so a later read
        returns what DRAM returns once the SLC drops the line."""
        outcome.err = Err.DATA
        outcome.state = State.I
        outcome.data = None
        if dram_before is None:
            self.dram.pop(line, None)
        else:
            self.dram[line] = dram_before

    def fail_dram_read(self, cluster, line, held, outcome):
        """The filter keeps what lookup wrote, but the requester gets ErrData,
        keeps what it held, and the SLC keeps no copy of the failed fill."""
        outcome.err = Err.DATA
        outcome.state = State.I
        outcome.data = None
        self.set_copy(cluster, line, *held)
        entry = self.slc.lookup(line)
        if entry is not None and outcome.slc_fill:
            ways = self.slc.ways[self.slc.set_of(line)]
            ways[ways.index(entry)] = None
            del self.slc.index[line]

    def read_shared(self, cluster, line, region, outcome):
        if not region.shareable:
            outcome.data = self.read_poc(line, region, outcome, passed=self.passed, ways_busy=self.ways_busy)
            outcome.state = State.UC
            self.set_copy(cluster, line, outcome.state, outcome.data)
            return
        entry = self.filter_entry(line, outcome)
        before = (set(entry.presence), entry.owner)
        owner_snooped = entry.owner is not None and entry.owner != cluster
        if owner_snooped:
            answer = self.round_snoop(entry.owner, line, Snp.SHARED, outcome)
            outcome.data = answer.data
        if self.finish_timeout(cluster, line, entry, before, outcome):
            return
        outcome.data = self.read_poc(line, region, outcome, outcome.data, owner_snooped, self.passed, self.ways_busy)
        others = entry.presence - {cluster}
        outcome.state = State.SC if others else State.UC
        entry.presence.add(cluster)
        if outcome.state == State.UC:
            entry.owner = cluster
        self.set_copy(cluster, line, outcome.state, outcome.data)

    def round_snoop(self, cluster, line, opcode, outcome):
        """One target of a round. A late target changes its own state, but its
        answer never reaches the home in time."""
        answer = self.snoop(cluster, line, opcode, late=cluster in self.late)
        outcome.snoops[cluster] = opcode
        if cluster in self.late:
            outcome.timed_out.add(cluster)
            return SnoopAnswer(answer.state)
        if answer.state != State.I:
            outcome.kept.add(cluster)
        return answer

    def finish_timeout(self, cluster, line, entry, before, outcome):
        """A round that timed out: error to the requester. Presence keeps the
        clusters the round did not snoop, the late ones and those that kept a
        copy. The owner stays if it was not snooped, was late or kept a copy."""
        if not outcome.timed_out:
            return False
        presence, owner = before
        snooped = set(outcome.snoops)
        kept = set(outcome.timed_out) | set(outcome.kept)
        outcome.err = Err.NON_DATA
        outcome.state = State.I
        outcome.data = None
        entry.presence = (presence - snooped) | kept
        entry.owner = owner if owner is not None and (owner not in snooped or owner in kept) else None
        if not entry.presence:
            self.filter.remove(line)
        return True

    def read_unique(self, cluster, line, region, outcome):
        if not region.shareable:
            outcome.data = self.read_poc(line, region, outcome, passed=self.passed, ways_busy=self.ways_busy)
            outcome.state = State.UC
            self.set_copy(cluster, line, outcome.state, outcome.data)
            return
        entry = self.filter_entry(line, outcome)
        before = (set(entry.presence), entry.owner)
        owner_snooped = entry.owner is not None and entry.owner != cluster
        dirty = False
        for other in sorted(entry.presence - {cluster}):
            answer = self.round_snoop(other, line, Snp.UNIQUE, outcome)
            if answer.data is not None:
                outcome.data = answer.data
                dirty = dirty or answer.pass_dirty
        if outcome.timed_out:
            if dirty:
                self.write_poc(line, outcome.data, region)
            self.finish_timeout(cluster, line, entry, before, outcome)
            return
        outcome.data = self.read_poc(line, region, outcome, outcome.data, owner_snooped, self.passed, self.ways_busy)
        outcome.state = State.UD if dirty else State.UC
        entry.presence = {cluster}
        entry.owner = cluster
        self.set_copy(cluster, line, outcome.state, outcome.data)

    def invalidate_others(self, cluster, line, entry, region, outcome):
        for other in sorted(entry.presence - {cluster}):
            answer = self.round_snoop(other, line, Snp.CLEAN_INVALID, outcome)
            if answer.data is not None and answer.pass_dirty:
                self.write_poc(line, answer.data, region)

    def clean_unique(self, cluster, line, region, outcome):
        entry = self.filter.entry(line) if region.shareable else None
        if region.shareable and (entry is None or cluster not in entry.presence):
            outcome.lost_copy = True
            self.read_unique(cluster, line, region, outcome)
            return
        outcome.state = State.UD if not region.shareable else State.UC
        if region.shareable:
            before = (set(entry.presence), entry.owner)
            if entry.owner == cluster:
                outcome.state = State.UD
            self.invalidate_others(cluster, line, entry, region, outcome)
            if self.finish_timeout(cluster, line, entry, before, outcome):
                return
            entry.presence = {cluster}
            entry.owner = cluster
        self.set_copy(cluster, line, outcome.state, self.copy_data(cluster, line))

    def make_unique(self, cluster, line, region, outcome):
        if region.shareable:
            entry = self.filter_entry(line, outcome)
            before = (set(entry.presence), entry.owner)
            self.invalidate_others(cluster, line, entry, region, outcome)
            if self.finish_timeout(cluster, line, entry, before, outcome):
                return
            entry.presence = {cluster}
            entry.owner = cluster
        outcome.state = State.UCE
        self.set_copy(cluster, line, State.UCE, None)

    def write_back(self, cluster, line, region, outcome):
        pending = self.port_writes[cluster].pop(line)
        if pending.superseded:
            outcome.superseded = True
            return
        if not pending.stale:
            self.write_poc(line, pending.data, region)
        if region.shareable:
            self.release_presence(cluster, line)

    def write_clean(self, cluster, line, region, outcome):
        pending = self.port_writes[cluster].pop(line)
        if pending.superseded:
            outcome.superseded = True
            return
        if not pending.stale:
            self.write_poc(line, pending.data, region)
        outcome.state = State.UC
        entry = self.filter.entry(line) if region.shareable else None
        if region.shareable and (entry is None or cluster not in entry.presence):
            # A back-invalidation took the copy after the port's buffer was read
            outcome.state = State.I
        elif entry is not None and entry.presence - {cluster}:
            outcome.state = State.SC
        held = self.copy_state(cluster, line)
        self.set_copy(cluster, line, write_clean_state(held, outcome.state), self.copy_data(cluster, line))

    def evict(self, cluster, line, region, outcome):
        if region.shareable:
            self.release_presence(cluster, line)

    def clean_shared(self, cluster, line, region, outcome):
        """Clean to the PoC or to the outer cache: the owner, if another
        cluster, gives up its line and any dirty data goes to the SLC."""
        if not region.shareable:
            return
        entry = self.filter.entry(line)
        if entry is None:
            return
        owner = entry.owner
        before = (set(entry.presence), owner)
        if owner is not None and owner != cluster:
            answer = self.round_snoop(owner, line, Snp.CLEAN_INVALID, outcome)
            if answer.data is not None and answer.pass_dirty:
                self.write_poc(line, answer.data, region)
            if self.finish_timeout(cluster, line, entry, before, outcome):
                return
            entry.presence.discard(owner)
        entry.owner = None
        if not entry.presence:
            self.filter.remove(line)

    def clean_physical(self, cluster, line, region, outcome):
        """As clean_shared, then the SLC line goes to DRAM, once. After a
        timeout nothing goes to DRAM and a dirty SLC line stays dirty."""
        self.clean_shared(cluster, line, region, outcome)

        # The round has one target, so a late round brings no dirty data
        if outcome.timed_out:
            return

        entry = self.slc.lookup(line)
        if entry is not None and entry[2]:
            self.write_dram(line, entry[1])
            entry[2] = False
            outcome.persisted = True

    def invalidate_line(self, cluster, line, region, outcome, keep_dirty):
        if not region.shareable:
            return
        entry = self.filter.entry(line)
        if entry is None:
            return
        before = (set(entry.presence), entry.owner)
        for other in sorted(entry.presence - {cluster}):
            answer = self.round_snoop(other, line, Snp.CLEAN_INVALID, outcome)
            if keep_dirty and answer.data is not None and answer.pass_dirty:
                self.write_poc(line, answer.data, region)
        if self.finish_timeout(cluster, line, entry, before, outcome):
            return
        self.filter.remove(line)

    def clean_invalid(self, cluster, line, region, outcome):
        self.invalidate_line(cluster, line, region, outcome, keep_dirty=True)

    def make_invalid(self, cluster, line, region, outcome):
        """Dirty data returned to MakeInvalid is dropped, so the line goes
        back to what the SLC or DRAM holds."""
        self.invalidate_line(cluster, line, region, outcome, keep_dirty=False)

    # IO-coherent and non-coherent accesses, one line piece at a time

    @staticmethod
    def snoopable(cache, user):
        return bool((user >> AXI_USER_SNOOP_BIT) & 1) and bool((cache >> AXI_CACHE_MODIFIABLE_BIT) & 1)

    def io_check(self, port, line):
        err, index, region = self.check_region(FIRST_IO_REQUESTER + port, line)
        resp = {Err.OKAY: AxiResp.OKAY, Err.DECODE: AxiResp.DECERR}.get(err, AxiResp.SLVERR)
        return resp, index, region

    def io_read_line(self, port, line, snoopable, dram_error=False, passed=None, ways_busy=False):
        """One line piece of a read. passed and ways_busy are as for a
        cluster request."""
        resp, index, region = self.io_check(port, line)
        outcome = Outcome(region=index)
        if resp != AxiResp.OKAY:
            outcome.err = Err.DECODE if resp == AxiResp.DECERR else Err.NON_DATA
            return resp, outcome
        owner_snooped = False
        if snoopable and region.shareable:
            entry = self.filter.entry(line)
            if entry is not None and entry.owner is not None:
                owner_snooped = True
                answer = self.snoop(entry.owner, line, Snp.SHARED)
                outcome.snoops[entry.owner] = Snp.SHARED
                outcome.data = answer.data
        outcome.data = self.read_poc(line, region, outcome, outcome.data, owner_snooped, passed, ways_busy)
        if dram_error and outcome.dram_read:
            self.fail_dram_read(None, line, (State.I, None), outcome)
            resp = AxiResp.SLVERR
        return resp, outcome

    def io_write_line(self, port, line, data, strobe, snoopable, dram_error=False):
        """A partial piece is merged into the whole line (owner, else SLC,
        else DRAM) before it is written. If it had to read DRAM and that read
        fails, nothing is written and it answers SLVERR."""
        resp, index, region = self.io_check(port, line)
        outcome = Outcome(region=index)
        if resp != AxiResp.OKAY:
            outcome.err = Err.DECODE if resp == AxiResp.DECERR else Err.NON_DATA
            return resp, outcome
        base = None
        if snoopable and region.shareable:
            entry = self.filter.entry(line)
            if entry is not None:
                for cluster in sorted(entry.presence):
                    answer = self.snoop(cluster, line, Snp.CLEAN_INVALID)
                    outcome.snoops[cluster] = Snp.CLEAN_INVALID
                    if answer.data is not None and answer.pass_dirty:
                        base = answer.data
                self.filter.remove(line)
        if strobe != FULL_STROBE and base is not None:
            data = merge(base, data, strobe)
            strobe = FULL_STROBE
        if strobe != FULL_STROBE and not self.slc.lookup(line):
            outcome.dram_read = True
            if dram_error:
                outcome.err = Err.DATA
                return AxiResp.SLVERR, outcome
        self.write_poc(line, data, region, strobe)
        return resp, outcome

    def io_read(self, port, address, length, cache=0b0011, user=0, dram_error=False, passed=None, ways_busy=()):
        """A read of consecutive bytes, one line piece at a time. Bursts of
        every type are in axi_burst.py. passed maps a line to the line its
        piece took from the transaction ahead, and the pieces of the lines
        in ways_busy found no allowed way free."""
        snoopable = self.snoopable(cache, user)
        passed = passed or {}
        data = bytearray()
        responses, outcomes = [], []
        for line, offset, size in pieces(address, length):
            resp, outcome = self.io_read_line(port, line, snoopable, dram_error, passed.get(line),
                                              line in ways_busy)
            responses.append(resp)
            outcomes.append(outcome)
            chunk = outcome.data if outcome.data is not None else bytes(LINE_BYTES)
            data += chunk[offset:offset + size]
        return bytes(data), responses, outcomes

    def io_write(self, port, address, data, cache=0b0011, user=0, dram_errors=()):
        snoopable = self.snoopable(cache, user)
        responses, outcomes = [], []
        position = 0
        for line, offset, size in pieces(address, len(data)):
            line_data = bytearray(LINE_BYTES)
            line_data[offset:offset + size] = data[position:position + size]
            strobe = ((1 << size) - 1) << offset
            resp, outcome = self.io_write_line(port, line, bytes(line_data), strobe, snoopable,
                                               dram_error=line in dram_errors)
            responses.append(resp)
            outcomes.append(outcome)
            position += size
        return responses, outcomes


def pieces(address, length):
    """Split a byte range into (line, offset, size) pieces."""
    result = []
    end = address + length
    while address < end:
        line = address >> 6
        offset = address & (LINE_BYTES - 1)
        size = min(LINE_BYTES - offset, end - address)
        result.append((line, offset, size))
        address += size
    return result


def worst_response(responses):
    """One response for a burst: DECERR over SLVERR over OKAY."""
    if AxiResp.DECERR in responses:
        return AxiResp.DECERR
    if AxiResp.SLVERR in responses:
        return AxiResp.SLVERR
    return AxiResp.OKAY
