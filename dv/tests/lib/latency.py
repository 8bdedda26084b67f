"""Latency of every requester at the pins of the hn build, against its bound."""

import random
from dataclasses import dataclass

import cocotb
from cocotb.triggers import FallingEdge

from model.axi_burst import Burst
from model.encodings import FIRST_IO_REQUESTER, MAINT_REQUESTER, NUM_CLUSTERS, NUM_IO_PORTS, NUM_REQUESTERS, \
    line_of
from model.maint_model import MaintOp

from .bounds import PORT_DECODE, RESET_TC_ENTRIES, TERMS, enabled, line_bound, register_bound, reset_table, \
    retire_allowance
from .burst_traffic import BurstTraffic
from .env import SEED_STRIDE
from .maint import DONE, Maintenance, by_address
from .registers import BOUND, MAX_LATENCY, OVER_COUNT

# Measured latency (interface specification): a request on the pins in cycle
# t is eligible in t + 4 at the earliest, or three cycles after its last
# write-back data beat, and the last response beat is on the pins one cycle
# after the monitor's end
CLUSTER_ELIGIBLE = 4
WRITE_DATA_ELIGIBLE = 3
PIN_DELAY = 1

# A read piece is eligible four cycles after its AR handshake and a write
# piece three cycles after its last W beat at the earliest, and the last R beat
# of a four-beat piece or the B is on the pins at least 6 or 2 cycles after
# the monitor's end
AXI_ELIGIBLE = {"read": 4, "write": 3}
AXI_PIN_DELAY = {"read": 6, "write": 2}

# Wp of a clean to physical storage
WRITE_QUEUE_WAIT = TERMS.write_queue_wait

# Unseen delay from a request credit pulse to the next request's eligibility
ADMISSION_SLACK = 2

# Saturating AXI load: 16 bursts in flight on every port, of one to five
# lines, no longer, so that a port still turns over its bursts
SATURATING_BURSTS = 16
SATURATING_KINDS = [("incr", 70), ("wrap", 20), ("fixed", 10)]


@dataclass
class Access:
    """One line piece of an AXI burst seen at the pins. seen_end is False
    for a write piece answered by a later piece's B, whose own end the pins
    do not show."""
    kind: str
    ident: int
    line: int
    sequence: int
    address_cycle: int
    beats: int = 4
    first: bool = True
    complete_cycle: int = None
    end_cycle: int = None
    seen_end: bool = True
    beats_seen: int = 0

    def pin_delay(self):
        return 2 + self.beats if self.kind == "read" else AXI_PIN_DELAY["write"]


@dataclass
class Measured:
    """One transaction of one requester: the pin latency (start never
    before eligibility, None where the pins cannot place a start before the
    end), the upper limit of the monitor's value, and the bound of its
    line."""
    requester: int
    what: str
    line: int
    latency: int
    upper: int
    bound: int
    end_cycle: int


class AxiPins:
    """AW, W, B, AR and R handshakes of one hn AXI port, sampled at the
    falling edge in the cycle numbering of the cluster agents. Every burst
    is cut into its line pieces."""

    NAMES = ("awvalid", "awready", "awid", "awaddr", "awlen", "awsize", "awburst", "wvalid", "wready", "bvalid",
             "bready", "bid", "arvalid", "arready", "arid", "araddr", "arlen", "arsize", "arburst", "rvalid",
             "rready", "rid")

    def __init__(self, env, port):
        self.env = env
        self.port = port
        self.handles = {name: getattr(env.dut, f"io{port}_{name}") for name in self.NAMES}
        self.accesses = []
        self.reset_state()

    def reset_state(self):
        self.waiting_data = []
        self.beat_cycles = []
        self.open = {"read": {}, "write": {}}

    def value(self, name):
        return int(self.handles[name].value)

    def burst(self, kind, cycle, sequence):
        value = self.value
        prefix = "aw" if kind == "write" else "ar"
        burst = Burst(value(prefix + "addr"), value(prefix + "len") + 1, value(prefix + "size"),
                      value(prefix + "burst"))
        ident = value(prefix + "id")
        pieces = [Access(kind, ident, line, sequence, cycle, count, index == 0)
                  for index, (line, _, count) in enumerate(burst.pieces())]
        self.accesses.extend(pieces)
        self.open[kind].setdefault(ident, []).append(pieces)
        return pieces

    def sample(self, cycle, sequence):
        value = self.value
        if value("awvalid") and value("awready"):
            self.waiting_data.append([cycle, self.burst("write", cycle, sequence), 0])
        if value("wvalid") and value("wready"):
            self.beat_cycles.append(cycle)
        self.match_data()
        if value("arvalid") and value("arready"):
            for piece in self.burst("read", cycle, sequence):
                piece.complete_cycle = cycle
        if value("bvalid") and value("bready"):
            pieces = self.finish("write", value("bid"))
            for piece in pieces:
                piece.end_cycle = cycle
                piece.seen_end = piece is pieces[-1]
        if value("rvalid") and value("rready"):
            self.read_beat(value("rid"), cycle)

    def match_data(self):
        """W beats go to the oldest write burst in order, and may come before
        its AW. A piece is complete with its last beat, not before its AW."""
        while self.waiting_data and self.beat_cycles:
            entry = self.waiting_data[0]
            address_cycle, pieces, taken = entry
            taken += 1
            beat_cycle = self.beat_cycles.pop(0)
            counted = 0
            for piece in pieces:
                counted += piece.beats
                if counted == taken:
                    piece.complete_cycle = max(address_cycle, beat_cycle)
                if counted >= taken:
                    break
            entry[2] = taken
            if taken == sum(piece.beats for piece in pieces):
                self.waiting_data.pop(0)

    def finish(self, kind, ident):
        queue = self.open[kind].get(ident)
        if not queue:
            self.env.fail(f"io{self.port}: {kind} response with ID {ident} and nothing outstanding on it")
        return queue.pop(0)

    def read_beat(self, ident, cycle):
        queue = self.open["read"].get(ident)
        if not queue:
            self.env.fail(f"io{self.port}: R beat with ID {ident} and nothing outstanding on it")
        pieces = queue[0]
        for piece in pieces:
            if piece.end_cycle is None:
                piece.beats_seen += 1
                if piece.beats_seen == piece.beats:
                    piece.end_cycle = cycle
                break
        if pieces[-1].end_cycle is not None:
            queue.pop(0)


class ClusterPins:
    """Requests of one cluster in the order they went out, and the request
    credit pulses. A credit comes back when its request leaves the port's
    admission queue, so after the four credits of initialization the k-th
    pulse marks the admission of the k-th request. The cluster must not
    have sent a request before this is made."""

    INITIAL_CREDITS = 4

    def __init__(self, env, cluster):
        self.env = env
        self.cluster = cluster
        self.initial = self.INITIAL_CREDITS - env.clusters[cluster].request_credits
        self.requests = []
        self.pulses = []

    def on_reset(self):
        self.initial = self.INITIAL_CREDITS
        self.requests = []
        self.pulses = []

    def admitted(self, index):
        pulse = self.initial + index
        return self.pulses[pulse] if pulse < len(self.pulses) else None


class LatencyChecker:
    """Measures every cluster and AXI transaction at the pins and checks it
    against the bound of its line under the given schedule table. The bound
    of a line in one of write_queue_regions includes Wp. terms carries the
    contracts the test programs, when they differ from the reset values."""

    def __init__(self, env, table=None, write_queue_regions=(), terms=TERMS, tc_entries=None):
        self.env = env
        self.tc_entries = tc_entries
        self.table = reset_table() if table is None else list(table)
        self.write_queue_regions = set(write_queue_regions)
        self.terms = terms
        self.ports = [AxiPins(env, port) for port in range(NUM_IO_PORTS)]
        self.clusters = [ClusterPins(env, cluster) for cluster in range(NUM_CLUSTERS)]
        env.request_listeners.append(self.request_sent)
        self.engine = []
        self.sequence = 0
        self.since = 0
        self.running = True
        cocotb.start_soon(self.loop())

    def request_sent(self, cluster, txn):
        self.clusters[cluster].requests.append(txn)

    async def loop(self):
        env = self.env
        while self.running:
            await FallingEdge(env.clock)
            if not int(env.dut.rst_ni.value):
                for port in self.ports:
                    port.reset_state()
                for cluster in self.clusters:
                    cluster.on_reset()
                continue
            activity = int(env.dut.tb_cluster_activity.value)
            for cluster in self.clusters:
                if (activity >> (5 * cluster.cluster)) & 1:
                    cluster.pulses.append(env.cycle)
            for port in self.ports:
                self.sequence += 1
                port.sample(env.cycle, self.sequence)

    def start(self):
        """Measure only transactions that end from now on."""
        self.since = self.env.cycle

    def bound_of(self, requester, line, write_data=True):
        regions = self.env.model.regions
        index, region = self.env.model.region_for(line)
        if region is None or not (region.host_mask >> requester) & 1:
            return line_bound(requester, None, self.table, regions, terms=self.terms, tc_entries=self.tc_entries)
        return line_bound(requester, region, self.table, regions, terms=self.terms, write_data=write_data,
                          write_queue=index in self.write_queue_regions, tc_entries=self.tc_entries)

    def time_critical(self, requester, line):
        region = self.env.model.region_for(line)[1]
        return (region is not None and enabled(region) and bool(region.time_critical)
                and bool((region.host_mask >> requester) & 1))

    def retire_allowance(self, requester):
        return retire_allowance(requester, self.env.model.regions, terms=self.terms, tc_entries=self.tc_entries)

    def cluster_rows(self, since):
        """The monitor counts from eligibility to one cycle before the last
        response beat is on the pins. Eligibility is never before t + 3 for a
        request on the pins in cycle t, or t_d + 2 for its last write data
        beat, which gives the upper limit. For the pin latency we also wait for the
        credits, for the older request to leave the port, and for one of the
        two reserved entries, which an entry frees at most R cycles after its
        last response beat. A time-critical transaction of a cluster whose
        TC_ENTRIES field is 1 waits for the entry of its last time-critical
        transaction instead. A transaction is eligible by the time its own
        request credit comes back, because that marks its admission, so the
        earlier of the two starts is taken."""
        rows = []
        for cluster in self.clusters:
            retire = self.retire_allowance(cluster.cluster)
            limit = (self.tc_entries or {}).get(cluster.cluster, RESET_TC_ENTRIES)
            ends = []
            urgent_ends = []
            for index, txn in enumerate(cluster.requests):
                if txn.end_cycle is None or txn.reset or txn.cancelled:
                    continue
                earliest = txn.issue_cycle + CLUSTER_ELIGIBLE
                if txn.data_done_cycle is not None:
                    earliest = max(earliest, txn.data_done_cycle + WRITE_DATA_ELIGIBLE)
                start = earliest
                if txn.reserve_cycle is not None:
                    start = max(start, txn.reserve_cycle + CLUSTER_ELIGIBLE)
                if index:
                    older = cluster.admitted(index - 1)
                    start = max(start, older + 1) if older is not None else None
                if len(ends) >= 2 and start is not None:
                    start = max(start, sorted(ends)[-2] + retire)
                urgent = self.time_critical(cluster.cluster, txn.line)
                if urgent and limit == 1 and urgent_ends and start is not None:
                    start = max(start, max(urgent_ends) + retire)
                admitted = cluster.admitted(index)
                if admitted is not None:
                    start = admitted if start is None else min(start, admitted)
                ends.append(txn.end_cycle)
                if urgent:
                    urgent_ends.append(txn.end_cycle)
                end = txn.end_cycle - PIN_DELAY
                if txn.end_cycle < since:
                    continue
                latency = end - start if start is not None and start <= end else None
                bound = self.bound_of(cluster.cluster, txn.line, txn.data_done_cycle is not None)
                rows.append(Measured(cluster.cluster, f"{txn.opcode.name} of {txn.line:#x}", txn.line, latency,
                                     end - earliest, bound, txn.end_cycle))
        return rows

    def axi_rows(self, since):
        """Start at the latest of complete plus the port's decode, and R
        cycles after the last response of every earlier piece of the port
        (earlier in address order or complete earlier). A write piece whose
        end the pins do not show gets only the upper limit, from its own last
        W beat to the B of its burst."""
        rows = []
        for port in self.ports:
            requester = FIRST_IO_REQUESTER + port.port
            retire = self.retire_allowance(requester)
            done = [access for access in port.accesses if access.end_cycle is not None
                    and access.complete_cycle is not None]
            latest_end = None
            for access in sorted(done, key=lambda item: (item.complete_cycle, item.sequence)):
                start = access.complete_cycle + PORT_DECODE
                if latest_end is not None:
                    start = max(start, latest_end + retire)
                latest_end = access.end_cycle if latest_end is None else max(latest_end, access.end_cycle)
                if access.end_cycle < since:
                    continue
                upper = access.end_cycle - access.pin_delay() - (access.complete_cycle + AXI_ELIGIBLE[access.kind])
                latency = access.end_cycle - start if access.seen_end and start <= access.end_cycle else None
                rows.append(Measured(requester, f"{access.kind} ID {access.ident} of {access.line:#x}", access.line,
                                     latency, upper, self.bound_of(requester, access.line, access.kind == "write"),
                                     access.end_cycle))
        return rows

    def rows(self, since=None):
        since = self.since if since is None else since
        engine = [row for row in self.engine if row.end_cycle >= since]
        return self.cluster_rows(since) + self.axi_rows(since) + engine

    def engine_command(self, what, line, cycles, end_cycle):
        """A one-line engine command from its start write to the rise of
        irq_o. It holds the whole line operation, so its length is the upper
        limit and, taken as the latency, errs on the safe side."""
        self.engine.append(Measured(MAINT_REQUESTER, what, line, cycles, cycles,
                                    self.bound_of(MAINT_REQUESTER, line), end_cycle))

    def check(self, minimum=1, requesters=range(NUM_CLUSTERS + NUM_IO_PORTS)):
        """Fail on any transaction whose pin latency is over its bound, or on
        one of requesters with fewer than minimum transactions seen. A busy
        requester has few transactions with a pin latency, because a start
        must wait out the retire allowance, and the rest are checked through
        MAX_LATENCY. Returns {requester: (count, worst, bounds)} and logs it."""
        rows = self.rows()
        summary = {}
        for requester in requesters:
            mine = [row for row in rows if row.requester == requester]
            if len(mine) < minimum:
                self.env.fail(f"requester {requester}: only {len(mine)} transactions seen")
            timed = [row for row in mine if row.latency is not None]
            worst = max(timed, key=lambda row: row.latency, default=None)
            bounds = sorted({row.bound for row in mine if row.bound is not None})
            summary[requester] = (len(mine), worst.latency if worst else None, bounds)
            most = f"maximum {worst.latency} cycles ({worst.what})" if worst else "no pin latency"
            unproven = sum(1 for row in mine if row.bound is not None and row.upper > row.bound)
            self.env.log.info(f"latency requester {requester}: {len(mine):5} transactions, {len(timed)} timed at the "
                              f"pins, {most}, bound {'/'.join(map(str, bounds)) or 'none'}, largest upper limit "
                              f"{max(row.upper for row in mine)}, {unproven} with an upper limit over the bound")
        over = [row for row in rows if row.latency is not None and row.bound is not None and row.latency > row.bound]
        if over:
            row = max(over, key=lambda item: item.latency - item.bound)
            self.env.fail(f"{len(over)} transactions over their bound, worst requester {row.requester} "
                          f"{row.what} with {row.latency} cycles against {row.bound}, ending in cycle {row.end_cycle}")
        return summary

    async def program_bounds(self, regions, requesters=range(NUM_REQUESTERS)):
        regs = self.env.regs
        for requester in requesters:
            bound = register_bound(requester, regions, self.table, terms=self.terms,
                                   write_queue_regions=self.write_queue_regions, tc_entries=self.tc_entries)
            await regs.write(BOUND + 0x10 * requester, bound or 0)

    async def check_monitors(self):
        """Each MAX_LATENCY stays at or below the largest upper limit seen at
        the pins and within the largest bound of the lines the requester used.
        For a cluster it is also at least the largest pin latency, less two
        cycles for the unseen delay from a credit pulse to eligibility.
        OVER_COUNT stays zero, as BOUND holds the requester's largest bound.
        Transactions count from start(), which must follow the last clear of
        MAX_LATENCY, or from reset."""
        regs = self.env.regs
        rows = self.rows()
        for requester in range(NUM_REQUESTERS):
            mine = [row for row in rows if row.requester == requester]
            if not mine:
                continue
            value = await regs.read(MAX_LATENCY + 0x10 * requester)
            measured = [row.latency for row in mine if row.latency is not None]
            low = max(measured, default=0) - ADMISSION_SLACK if requester < NUM_CLUSTERS else 0
            high = max(row.upper for row in mine)
            bound = max(row.bound for row in mine if row.bound is not None)
            self.env.log.info(f"MAX_LATENCY[{requester}] = {value}, pins say {low} to {high}, bound {bound}")
            if not low <= value <= high:
                self.env.fail(f"MAX_LATENCY[{requester}] is {value}, the pins allow {low} to {high}")
            if value > bound:
                self.env.fail(f"MAX_LATENCY[{requester}] is {value}, over the bound of {bound}")
            over = await regs.read(OVER_COUNT + 0x10 * requester)
            if over:
                self.env.fail(f"OVER_COUNT[{requester}] is {over} below a bound of "
                              f"{await regs.read(BOUND + 0x10 * requester)}")


class EngineLoad:
    """One-line engine commands on a set of lines, back to back with random
    gaps, each recorded in the checker."""

    def __init__(self, env, checker, lines, seed, ops=(MaintOp.CLEAN_POC, MaintOp.CLEAN_INVALID), gap=(0, 200)):
        self.env = env
        self.checker = checker
        self.lines = list(lines)
        self.rng = random.Random(seed + SEED_STRIDE * env.seed_offset)
        self.ops = ops
        self.gap = gap
        self.maint = Maintenance(env)
        self.done = 0

    async def run(self, until):
        env, maint = self.env, self.maint
        await maint.enable_done_irq()
        while env.cycle < until:
            line = self.rng.choice(self.lines)
            op = self.rng.choice(self.ops)
            await maint.start(by_address(op, line, line))
            cycles = await maint.wait_done(limit=20_000)
            status = await maint.status()
            if status != DONE:
                env.fail(f"engine {op.name} of {line:#x} ended with status {status:#x}")
            self.checker.engine_command(f"{op.name} of {line:#x}", line, cycles, maint.watch.cycle)
            self.done += 1
            await env.cycles(self.rng.randint(*self.gap))


def saturate(env, drivers, lines, seed, until, workers=SATURATING_BURSTS, cluster_lines=(), kinds=SATURATING_KINDS):
    """Every AXI port keeps workers bursts in flight, one after another with
    no gap, over its own lines. Returns the traffic and its tasks."""
    traffic = [BurstTraffic(env, drivers[port], [(lines[port], 1)], seed + port, workers=workers, kinds=kinds,
                            cluster_lines=cluster_lines) for port in range(len(drivers))]
    return traffic, [cocotb.start_soon(agent.run(until)) for agent in traffic]
