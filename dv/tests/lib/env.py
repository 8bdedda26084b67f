"""Top-level testbench environment: clock, reset, agents, model and checks."""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiMaster

from model.encodings import LINE_BYTES, NUM_CLUSTERS, NUM_IO_PORTS, Req, Snp, State, initial_line, line_of
from model.home_model import HomeModel
from model.scoreboard import Scoreboard, check_line_states

from .cluster_agent import ClusterAgent
from .dram import DramModel
from .registers import Registers

CLOCK_NS = 16
WATCH_LINES = 64
SEED_STRIDE = 7919
# Home credits go out from this many cycles after reset. The first cycles
# after reset are covered by a test of their own.
GRANT_DELAY = 4
STATE_BITS = 3
LINE_ADDR_BITS = 34


class TestbenchError(AssertionError):
    pass


class IoPort:
    """One AXI4 master with cycle stamps and the scoreboard hooked in."""

    def __init__(self, env, index):
        self.env = env
        self.index = index
        self.name = f"io{index}"
        self.master = AxiMaster(AxiBus.from_prefix(env.dut, self.name), env.clock, env.dut.rst_ni,
                                reset_active_level=False)
        for side in (self.master.write_if, self.master.read_if):
            side.log.setLevel(logging.WARNING)
        self.latencies = []

    def backpressure(self, seed, busy=0.3):
        """Random pauses on all five channels."""
        rng = random.Random(seed)

        def generator():
            while True:
                yield rng.random() < busy

        write, read = self.master.write_if, self.master.read_if
        for channel in (write.aw_channel, write.w_channel, write.b_channel, read.ar_channel, read.r_channel):
            channel.set_pause_generator(generator())

    async def read(self, address, length, snoop=True, arid=None, check=True):
        start = self.env.cycle
        since = self.env.version_index(address)
        cache, user = (0b0011, 1) if snoop else (0b0011, 0)
        result = await self.master.read(address, length, arid=arid, cache=cache, user=user)
        if result is None:
            return None
        self.latencies.append(self.env.cycle - start)
        if check and result.resp == 0:
            self.env.io_read_data(self.name, address, result.data, since)
        return result

    async def write(self, address, data, snoop=True, awid=None, check=True):
        start = self.env.cycle
        cache, user = (0b0011, 1) if snoop else (0b0011, 0)
        if check:
            self.env.io_write_begin(self.name, address, data)
        result = await self.master.write(address, data, awid=awid, cache=cache, user=user)
        if result is None:
            return None
        self.latencies.append(self.env.cycle - start)
        if check:
            self.env.io_write_end(address, result.resp == 0)
        return result


class Env:
    def __init__(self, dut, seed=1, slow_credits=False, dram_stalls=False, watchdog=200_000,
                 filter_entries=None, slc_kib=None):
        self.dut = dut
        self.clock = dut.clk_i
        # +seed_offset=N moves every seed of a test, to explore beyond the
        # fixed seeds of the test list
        self.seed_offset = int(cocotb.plusargs.get("seed_offset", 0))
        self.seed = seed + SEED_STRIDE * self.seed_offset
        self.log = logging.getLogger("cocotb.env")
        self.rng = random.Random(seed)
        self.cycle = 0
        self.watchdog = watchdog
        self.in_reset = True
        self.errors = []
        self.deviations = []
        self.grant_delay = GRANT_DELAY
        # Sizes not given follow the testbench's, which a netlist run sets to
        # the sizes it was synthesized at
        if filter_entries is None:
            filter_entries = int(dut.FilterEntries.value)
        if slc_kib is None:
            slc_kib = int(dut.SlcKib.value)
        self.model = HomeModel(filter_entries=filter_entries, slc_kib=slc_kib)
        self.scoreboard = Scoreboard(initial_line)
        self.unchecked = set()
        # Lines whose back-invalidation timed out, which the specification
        # gives up as lost, so their copies are no longer checked either
        self.lost = set()
        self.track_model = True
        self.check_states = True
        self.watch = {}
        self.state_vector = 0
        self.state_written = None
        self.address_vector = 0
        self.tracked_vector = 0
        self.watch_written = None
        self.snoop_listeners = []
        self.answer_listeners = []
        # Clean copies that a dropped dirty copy left behind, per line and
        # cluster, which keep their old data until the cluster drops them
        self.stale = {}
        self.response_listeners = []
        self.request_listeners = []
        self.snoops = []
        self.reset_count = 0
        self.reset_done = Event()
        self.trace = "trace" in cocotb.plusargs
        self.clusters = [ClusterAgent(self, index, seed * 16 + index, slow_credits=slow_credits)
                         for index in range(NUM_CLUSTERS)]
        self.dram = DramModel(self, seed * 16 + 8, stalls=dram_stalls)
        self.ports = []
        self.regs = None

    # Start-up

    async def start(self, reset_cycles=8):
        self.drive_idle()
        self.dut.rst_ni.value = 0
        self.dut.tb_state_check.value = 0
        self.dut.tb_line_state.value = 0
        self.dut.tb_line_addr.value = 0
        self.dut.tb_line_tracked.value = 0
        cocotb.start_soon(Clock(self.clock, CLOCK_NS, unit="ns").start())
        self.ports = [IoPort(self, index) for index in range(NUM_IO_PORTS)]
        self.regs = Registers(self, self.seed)
        cocotb.start_soon(self.rising_loop())
        cocotb.start_soon(self.falling_loop())
        await ClockCycles(self.clock, reset_cycles)
        await self.release_reset()

    async def release_reset(self, before_edge=None):
        """Release at a falling edge. before_edge() runs in the same half
        cycle, so that the masters can start in the first cycle."""
        await FallingEdge(self.clock)
        self.dut.rst_ni.value = 1
        self.dut.tb_state_check.value = int(self.check_states)
        if before_edge is not None:
            before_edge()
        await RisingEdge(self.clock)
        self.reset_cycle = self.cycle
        for agent in self.clusters:
            agent.grant_from = self.reset_cycle + self.grant_delay

    async def reset(self, cycles=6, at_falling=True, before_edge=None):
        """Assert reset for a few cycles. Every agent is reset with the home."""
        self.reset_count += 1
        if at_falling:
            await FallingEdge(self.clock)
        else:
            await Timer(CLOCK_NS // 4, unit="ns")
        self.dut.rst_ni.value = 0
        self.dut.tb_state_check.value = 0
        await ClockCycles(self.clock, cycles)
        self.after_reset()
        await self.release_reset(before_edge)

    def after_reset(self):
        """Memory keeps what DRAM completed. Everything else starts over."""
        lines = set(self.scoreboard.lines()) | set(self.dram.memory)
        image = self.dram.image(lines)
        self.scoreboard.reset(image)
        self.model.reset(dram_image=self.dram.memory)

    async def init(self, regions=()):
        """Reset, wait for init done and program the regions."""
        await self.start()
        await self.regs.wait_init()
        for region in regions:
            await self.regs.program_region(region)

    def drive_idle(self):
        for agent in self.clusters:
            agent.drive_idle()
        for name in ("arready", "awready", "wready", "rvalid", "bvalid"):
            self.dram.pins.write(name, 0)

    # Clock loops

    async def rising_loop(self):
        dut = self.dut
        while True:
            await RisingEdge(self.clock)
            self.cycle += 1
            if self.cycle > self.watchdog:
                self.fail(f"watchdog: still running after {self.watchdog} cycles")
            if not int(dut.rst_ni.value):
                self.dram.on_reset()
                continue
            self.dram.edge(self.cycle)

    async def falling_loop(self):
        dut = self.dut
        while True:
            await FallingEdge(self.clock)
            if not int(dut.rst_ni.value):
                if not self.in_reset:
                    for agent in self.clusters:
                        agent.on_reset()
                self.in_reset = True
                for agent in self.clusters:
                    agent.drive_idle()
                # The clusters lost their lines with the reset. Publish that
                # now, or the first edge after release checks the filter
                # against copies from before the reset.
                self.publish_watch()
                continue
            self.in_reset = False
            activity = int(dut.tb_cluster_activity.value)
            for agent in self.clusters:
                agent.cycle(self.cycle, (activity >> (5 * agent.index)) & 31)
            if int(dut.tb_error_count.value):
                self.fail("a testbench assertion failed (see the simulator log)")
            self.publish_watch()

    def publish_watch(self):
        dut = self.dut
        if self.state_written != self.state_vector:
            dut.tb_line_state.value = self.state_vector
            self.state_written = self.state_vector
        if self.watch_written != (self.address_vector, self.tracked_vector):
            dut.tb_line_addr.value = self.address_vector
            dut.tb_line_tracked.value = self.tracked_vector
            self.watch_written = (self.address_vector, self.tracked_vector)

    def deviation(self, message):
        """A departure from the specification that leaves the line coherent.
        The test goes on and fails in finish."""
        self.deviations.append(message)
        self.log.error(message)

    def finish(self):
        if self.deviations:
            self.fail(f"{len(self.deviations)} departures from the specification, first: {self.deviations[0]}")

    def fail(self, message):
        self.errors.append(message)
        self.log.error(message)
        raise TestbenchError(message)

    # Events from the agents

    def watch_lines(self, lines):
        """Publish up to WATCH_LINES lines for the line checks of tb_hn. The
        filter check takes only lines that a shareable region held when they
        were first watched."""
        for line in lines:
            if line not in self.watch and len(self.watch) < WATCH_LINES:
                slot = len(self.watch)
                self.watch[line] = slot
                self.address_vector |= line << (LINE_ADDR_BITS * slot)
                _, region = self.model.region_for(line)
                if region is not None and region.shareable:
                    self.tracked_vector |= 1 << slot

    def track_again(self, line):
        """Take a line that a test kept out of the checks back in, with the
        model's value as its newest version."""
        self.unchecked.discard(line)
        self.scoreboard.write("home", line, self.model.poc_line(line))

    def state_changed(self, cluster, line):
        states = [agent.cache.state(line) for agent in self.clusters]
        datas = [agent.cache.data(line) for agent in self.clusters]
        current = None if line in self.unchecked else self.scoreboard.current(line)
        if not isinstance(current, bytes):
            current = None
        stale = self.stale.get(line, {})
        for index in list(stale):
            if states[index] == State.I or datas[index] != stale[index]:
                del stale[index]
        if self.check_states and line not in self.lost:
            message = check_line_states(line, states, datas, current, exempt=stale)
            if message:
                self.fail(message)
        slot = self.watch.get(line)
        if slot is not None:
            for index, state in enumerate(states):
                offset = STATE_BITS * (index * WATCH_LINES + slot)
                self.state_vector &= ~(7 << offset)
                self.state_vector |= int(state) << offset

    def cluster_stored(self, cluster, line, data):
        self.scoreboard.write(f"cluster{cluster}", line, data)
        if self.track_model:
            self.model.note_store(cluster, line, data)

    def cluster_dropped(self, cluster, line):
        if self.track_model:
            self.model.note_silent_evict(cluster, line)

    def read_data(self, cluster, line, data, state):
        if line not in self.unchecked:
            self.scoreboard.read(f"cluster{cluster}", line, data)

    def version_index(self, address):
        return len(self.scoreboard.versions(line_of(address))) - 1

    def io_read_data(self, observer, address, data, since=None):
        line, offset = line_of(address), address % LINE_BYTES
        if line in self.unchecked or offset + len(data) > LINE_BYTES:
            return
        self.scoreboard.read_part(observer, line, offset, data, since=since)

    def io_write_begin(self, observer, address, data):
        line, offset = line_of(address), address % LINE_BYTES
        if offset + len(data) > LINE_BYTES:
            return
        new = bytearray(LINE_BYTES)
        new[offset:offset + len(data)] = data
        self.scoreboard.io_write_begin(observer, line, bytes(new), ((1 << len(data)) - 1) << offset)

    def io_write_end(self, address, okay):
        """A write answered OKAY has landed by its response, one refused
        never lands."""
        line = line_of(address)
        if okay:
            self.scoreboard.io_write_end(line)
        else:
            self.scoreboard.pending.pop(line, None)

    def io_write_done(self, observer, address, data):
        self.io_write_begin(observer, address, data)
        self.io_write_end(address, True)

    def note(self, message):
        if self.trace:
            self.log.info(f"[{self.cycle}] {message}")

    def snoop_seen(self, cluster, snoop):
        self.note(f"cluster{cluster} snoop {Snp(snoop.opcode).name} id {snoop.snoop_id} line {snoop.line:#x} "
                  f"in {snoop.state_before.name}")
        self.snoops.append((cluster, snoop))
        for listener in self.snoop_listeners:
            listener(cluster, snoop)

    def snoop_answered(self, cluster, snoop):
        """The cluster has taken the snoop into its state and chosen its answer."""
        for listener in self.answer_listeners:
            listener(cluster, snoop)

    def request_sent(self, cluster, txn):
        self.note(f"cluster{cluster} sends {txn.opcode.name} tag {txn.txn_id} line {txn.line:#x}")
        if self.track_model:
            if txn.opcode in (Req.WRITE_BACK_FULL, Req.WRITE_CLEAN_FULL):
                self.model.issue_write(cluster, txn.opcode, txn.line, txn.data, admitted=txn.admitted_before_crossing)
            elif txn.opcode == Req.EVICT:
                self.model.issue_evict(cluster, txn.line)
        for listener in self.request_listeners:
            listener(cluster, txn)

    def response_seen(self, cluster, txn):
        self.note(f"cluster{cluster} gets {txn.opcode.name} tag {txn.txn_id} line {txn.line:#x}: "
                  f"{txn.state.name} {txn.err.name} data {txn.with_data}")
        for listener in self.response_listeners:
            listener(cluster, txn)

    # Helpers for the tests

    async def cycles(self, count):
        await ClockCycles(self.clock, count)

    async def wait_until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                self.fail(f"{what} not reached within {limit} cycles")
            await RisingEdge(self.clock)

    async def quiesce(self, limit=5000):
        await self.wait_until(lambda: all(agent.idle() for agent in self.clusters) and
                              all(port.master.idle() for port in self.ports), limit, "idle")

    def snoops_between(self, start, end=None, line=None):
        return [(cluster, snoop) for cluster, snoop in self.snoops
                if snoop.cycle >= start and (end is None or snoop.cycle <= end)
                and (line is None or snoop.line == line)]

    def cluster_states(self, line):
        return [agent.cache.state(line) for agent in self.clusters]

    def check_copies_against_model(self, lines):
        """The cluster models and the reference model agree on every copy."""
        for line in lines:
            for agent in self.clusters:
                expected = self.model.copy_state(agent.index, line)
                seen = agent.cache.state(line)
                if expected != seen:
                    self.fail(f"cluster {agent.index} holds {line:#x} as {seen.name}, model says {expected.name}")

    async def flush_clusters(self, limit=20_000):
        """Write back every dirty line of every cluster and wait for all of it."""
        txns = []
        for agent in self.clusters:
            for line in agent.cache.dirty_lines():
                if not agent.line_busy(line):
                    txns.append(agent.request(Req.WRITE_BACK_FULL, line))
        for txn in txns:
            await txn.finished.wait()
        await self.quiesce(limit)

    def report_latency(self):
        rows = []
        for agent in self.clusters:
            values = [value for opcode in agent.latencies for value in agent.latencies[opcode]]
            if values:
                rows.append((agent.name, len(values), max(values)))
        for port in self.ports:
            if port.latencies:
                rows.append((port.name, len(port.latencies), max(port.latencies)))
        for name, count, worst in rows:
            self.log.info(f"latency {name:9} {count:6} transactions, maximum {worst} cycles")
        return rows
