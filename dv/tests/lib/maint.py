"""Maintenance engine commands over APB, their end at the pins and the checks against the model."""

import cocotb
from cocotb.triggers import FallingEdge

from model.encodings import DIRTY_STATES, LINE_BYTES, MAINT_REQUESTER, NUM_CLUSTERS, NUM_SLOTS, SLOT_CYCLES, Err, \
    Req, State, address_of
from model.maint_model import Command, MaintModel, MaintOp

from .bounds import line_bound, reset_table
from .registers import CLUSTERS, IRQ_ENABLE, IRQ_STATUS, STATUS, RegionSetting
from .steps import cluster_step, expect_equal, expect_outcome, own_snoops
from .traffic import ClusterTraffic

MAINT_OP = 0xC00
MAINT_START_LO = 0xC04
MAINT_START_HI = 0xC08
MAINT_END_LO = 0xC0C
MAINT_END_HI = 0xC10
MAINT_CMD = 0xC14
MAINT_STATUS = 0xC18
MAINT_LINES = 0xC1C
MAINT_ERRORS = 0xC20
MAINT_ERROR_LO = 0xC24
MAINT_ERROR_HI = 0xC28
MAINT_LAST = MAINT_ERROR_HI
MAINT_WINDOW_END = 0xCFF

CMD_START = 1 << 0
CMD_ABORT = 1 << 1

BUSY = 1 << 0
DONE = 1 << 1
ABORTED = 1 << 2
REFUSED = 1 << 3
ERROR = 1 << 4

IRQ_MAINT_DONE = 1 << 5
IRQ_MAINT_ERROR = 1 << 6

ADDRESS_LOW_MASK = 0xFFFF_FFC0
MAINTENANCE = 1 << MAINT_REQUESTER

# The engine on a region of the four clusters and the engine, for every
# operation but clean to physical storage
ENGINE_BOUND = line_bound(MAINT_REQUESTER, RegionSetting(0, 0, 0, CLUSTERS | MAINTENANCE, shareable=True),
                          reset_table())

# Line conditions of the coverage table
CONDITIONS = ("absent", "clean", "dirty_cluster", "dirty_slc", "dirty_both", "shared")


def condition(home, line):
    """How the model holds a line before a line operation."""
    states = [home.copy_state(cluster, line) for cluster in range(NUM_CLUSTERS)]
    holders = [state for state in states if state != State.I]
    slc = home.slc.lookup(line)
    cluster_dirty = any(state in DIRTY_STATES for state in states)
    slc_dirty = slc is not None and slc[2]
    if len(holders) > 1:
        return "shared"
    if cluster_dirty and slc_dirty:
        return "dirty_both"
    if cluster_dirty:
        return "dirty_cluster"
    if slc_dirty:
        return "dirty_slc"
    if holders or slc is not None:
        return "clean"
    return "absent"


class Coverage:
    """Operation and line condition pairs that a test has run and checked."""

    def __init__(self):
        self.hits = {}

    def hit(self, op, what):
        key = (MaintOp(op).name, what)
        self.hits[key] = self.hits.get(key, 0) + 1

    def require(self, env, ops, conditions):
        missing = [(MaintOp(op).name, what) for op in ops for what in conditions
                   if (MaintOp(op).name, what) not in self.hits]
        if missing:
            env.fail(f"cover points not hit: {missing}")
        env.log.info(f"cover points: {len(self.hits)} hit, {sum(self.hits.values())} line operations")


class DoneWatch:
    """Records the cycle irq_o rises with only IRQ_STATUS[5] enabled, and
    what DRAM held and had answered in that cycle."""

    def __init__(self, env):
        self.env = env
        self.cycle = None
        self.memory = None
        self.responses = None
        self.writes = None
        self.armed = False
        cocotb.start_soon(self.loop())

    def arm(self):
        self.cycle = None
        self.armed = True

    async def loop(self):
        env = self.env
        while True:
            await FallingEdge(env.clock)
            if not self.armed or getattr(env, "in_reset", False):
                continue
            if int(env.dut.irq.value):
                self.cycle = env.cycle
                self.memory = dict(env.dram.memory)
                self.responses = list(env.dram.response_log)
                self.writes = list(env.dram.write_log)
                self.armed = False


class Maintenance:
    def __init__(self, env):
        self.env = env
        self.regs = env.regs
        self.model = MaintModel(env.model)
        self.watch = DoneWatch(env)
        self.coverage = Coverage()
        self.start_cycle = None

    async def enable_done_irq(self):
        await self.regs.write(IRQ_STATUS, IRQ_MAINT_DONE | IRQ_MAINT_ERROR)
        await self.regs.write(IRQ_ENABLE, IRQ_MAINT_DONE)

    async def program(self, command):
        first, last = address_of(command.first), address_of(command.last)
        await self.regs.write(MAINT_OP, int(command.op) | (command.region << 8) | (command.way_mask << 16))
        await self.regs.write(MAINT_START_LO, first & ADDRESS_LOW_MASK)
        await self.regs.write(MAINT_START_HI, first >> 32)
        await self.regs.write(MAINT_END_LO, last & ADDRESS_LOW_MASK)
        await self.regs.write(MAINT_END_HI, last >> 32)

    async def start(self, command):
        """Program and start a command. The done interrupt must be enabled."""
        await self.program(command)
        self.watch.arm()
        await self.regs.write(MAINT_CMD, CMD_START)
        self.start_cycle = self.env.cycle

    async def abort(self):
        await self.regs.write(MAINT_CMD, CMD_ABORT)

    async def status(self):
        return await self.regs.read(MAINT_STATUS)

    async def wait_done(self, limit=60_000):
        """Wait for the done interrupt, then clear it. Returns the cycles
        from the start write to the rise of irq_o."""
        await self.env.wait_until(lambda: self.watch.cycle is not None, limit, "maintenance done interrupt")
        await self.regs.write(IRQ_STATUS, IRQ_MAINT_DONE)
        return self.watch.cycle - self.start_cycle

    async def counters(self):
        lines = await self.regs.read(MAINT_LINES)
        errors = await self.regs.read(MAINT_ERRORS)
        low = await self.regs.read(MAINT_ERROR_LO)
        high = await self.regs.read(MAINT_ERROR_HI)
        return lines, errors, low, high

    # A command alone on its lines, checked line by line

    async def read_after_clean(self, walk, evictor, reader, line, before, what):
        """Evict the evictor's copy, run an SLC clean and invalidate walk,
        and read the line again. The read must return the data of the read
        before the walk and match the model, and DRAM must match the model."""
        env = self.env
        await cluster_step(env, evictor, Req.EVICT, line)
        await self.run_checked(walk, check_dram=False)
        reads = env.dram.reads_by_line.get(line, 0)
        start_cycle = env.cycle
        after = await env.clusters[reader].run_request(Req.READ_SHARED, line)
        expect_equal(env, f"{what}: ReadShared after the SLC clean, against the one before it",
                     after.data, before.data)
        outcome = env.model.cluster_request(reader, Req.READ_SHARED, line)
        expect_outcome(env, f"{what}: ReadShared after the clean", after, outcome)
        expect_equal(env, f"{what}: snoops of the ReadShared after the clean",
                     own_snoops(env, start_cycle, after.end_cycle, line), outcome.snoops)
        expect_equal(env, f"{what}: ReadShared after the clean went to DRAM",
                     env.dram.reads_by_line.get(line, 0) != reads, outcome.dram_read)
        await env.cycles(100)
        expect_equal(env, f"{what}: DRAM after the clean", env.dram.line(line), env.model.dram_line(line))
        env.check_copies_against_model([line])

    async def run_checked(self, command, dram_errors=(), check_dram=True, late=None):
        """Run one command with no other traffic and compare everything the
        pins and registers show with the model."""
        env = self.env
        home = env.model
        expected_lines = self.model.lines_of(command)
        before = {line: condition(home, line) for line in expected_lines}
        writes_before = len(env.dram.write_log)
        snoops_from = env.cycle
        await self.start(command)
        cycles = await self.wait_done()
        result = self.model.run(command, dram_errors=dram_errors, late=late)
        what = command.describe()

        status = await self.status()
        expect_equal(env, f"{what}: MAINT_STATUS", status, DONE | (ERROR if result.errors else 0))
        lines, errors, low, high = await self.counters()
        expect_equal(env, f"{what}: MAINT_LINES", lines, result.lines_done)
        expect_equal(env, f"{what}: MAINT_ERRORS", errors, result.errors)
        if result.first_error is not None:
            line, cause = result.first_error
            expect_equal(env, f"{what}: first failing line", (low, high),
                         ((address_of(line) & ADDRESS_LOW_MASK) | int(cause), address_of(line) >> 32))
        else:
            expect_equal(env, f"{what}: error log", (low, high), (0, 0))
        irq = await self.regs.read(IRQ_STATUS)
        expect_equal(env, f"{what}: maintenance error interrupt", bool(irq & IRQ_MAINT_ERROR),
                     bool(result.errors))
        await self.regs.write(IRQ_STATUS, IRQ_MAINT_ERROR)

        # Snoops of every line, and the copies the clusters keep. The pool
        # build has no clusters.
        if hasattr(env, "clusters"):
            for line_result in result.results:
                line = line_result.line
                seen = own_snoops(env, snoops_from, env.cycle, line)
                expect_equal(env, f"{what}: snoops of {line:#x}", seen, line_result.outcome.snoops)
                if line_result.dropped:
                    env.scoreboard.write("maint", line, home.poc_line(line))
            env.check_copies_against_model(result.lines)

        # Clean to physical storage: DRAM holds the newest data when done
        # rises, and every persisted line was written exactly once
        if command.op == MaintOp.CLEAN_PHYSICAL:
            self.check_persisted(result, writes_before, dram_errors)
        if check_dram:
            await env.cycles(100)
            for line in result.lines:
                expect_equal(env, f"{what}: DRAM of {line:#x} after the command", env.dram.line(line),
                             home.dram_line(line))
        for line in result.lines:
            self.coverage.hit(command.op, before[line])
        return result, cycles

    def check_persisted(self, result, writes_before, dram_errors=()):
        env = self.env
        watch = self.watch
        what = result.command.describe()
        for line_result in result.results:
            line = line_result.line
            if line_result.outcome.err not in (Err.OKAY, Err.DATA):
                continue
            writes = [item for item in watch.writes[writes_before:] if item[1] == line]
            if line_result.persisted:
                if len(writes) != 1:
                    env.fail(f"{what}: {len(writes)} DRAM writes of dirty line {line:#x} by done, expected one")
                answered = [cycle for cycle, written in watch.responses if written == line
                            and cycle >= writes[0][0]]
                if not answered:
                    env.fail(f"{what}: done in cycle {watch.cycle} before the DRAM write response of {line:#x}")
            elif len(writes) > 1:
                env.fail(f"{what}: {len(writes)} DRAM writes of clean line {line:#x}")
            if line in dram_errors:
                continue
            initial = env.model.initial(line)
            expect_equal(env, f"{what}: DRAM of {line:#x} in the cycle done rose",
                         watch.memory.get(line, initial), env.model.dram_line(line))

    # Reads that show whether a line is in the SLC

    async def probe(self, port, lines):
        """Non-snoopable reads of lines that no cluster holds dirty. Each
        must return the model's data and go to DRAM exactly when the model's
        SLC misses."""
        env = self.env
        for line in lines:
            reads = env.dram.reads_by_line.get(line, 0)
            result = await env.ports[port].read(address_of(line), LINE_BYTES, snoop=False, check=False)
            data, responses, outcomes = env.model.io_read(port, address_of(line), LINE_BYTES)
            expect_equal(env, f"probe read of {line:#x} response", int(result.resp), int(responses[0]))
            if int(result.resp) == 0 and result.data != data:
                env.fail(f"probe read of {line:#x}: expected {data[:16].hex()}.., seen {result.data[:16].hex()}..")
            went = env.dram.reads_by_line.get(line, 0) != reads
            expect_equal(env, f"probe read of {line:#x} went to DRAM", went, outcomes[0].dram_read)


def by_address(op, first, last):
    return Command(MaintOp(op), first=first, last=last)


def region_walk(op, region):
    return Command(MaintOp(op), region=region)


def way_walk(op, way_mask):
    return Command(MaintOp(op), way_mask=way_mask)


# Schedule tables and traffic that keeps every slot owner eligible

def cluster_table(engine_slots=()):
    """Slot s to cluster s mod 4, and the given slots to the engine. No slot is idle."""
    return [MAINT_REQUESTER if slot in engine_slots else slot % NUM_CLUSTERS for slot in range(NUM_SLOTS)]


# Traffic that runs until it is stopped
UNTIL_STOPPED = 1 << 40

# Each cluster reads its own lines and evicts them again, so no snoop and no
# DRAM read slows it once the lines are in the SLC
OWN_LINES = {
    State.I: [(Req.READ_SHARED, 100)],
    State.UC: [(Req.EVICT, 100)],
    State.SC: [(Req.EVICT, 100)],
}


class BusyOwners:
    """Every cluster keeps requests queued on lines of its own, so that it is
    eligible at the start of each slot it owns."""

    def __init__(self, env, lines_of_cluster, seed, workers=4):
        self.env = env
        self.agents = [ClusterTraffic(env, cluster, lines, seed + cluster, workers=workers, gap=(0, 0),
                                      choices=OWN_LINES)
                       for cluster, lines in enumerate(lines_of_cluster)]
        self.tasks = []

    def start(self):
        self.tasks = [cocotb.start_soon(agent.run(UNTIL_STOPPED)) for agent in self.agents]

    async def stop(self):
        for agent in self.agents:
            agent.stopped = True
        for task in self.tasks:
            await task
        await self.env.quiesce()

    @property
    def requests(self):
        return sum(agent.requests for agent in self.agents)


async def wait_for_slot(env, slot):
    """Return during the given slot of the active frame, as STATUS shows it."""
    while True:
        current = (await env.regs.read(STATUS) >> 8) & (NUM_SLOTS - 1)
        if current == slot:
            return
        ahead = ((slot - current) % NUM_SLOTS) * SLOT_CYCLES
        await env.cycles(max(1, ahead - 2 * SLOT_CYCLES))
