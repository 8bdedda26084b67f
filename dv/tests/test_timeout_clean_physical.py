"""A clean to physical storage whose owner answers late writes nothing to DRAM and leaves the SLC line dirty."""

import cocotb

from lib.cluster_agent import SnoopPlan
from lib.maint import DONE, ERROR, Maintenance, by_address, region_walk
from lib.mem_queue import DramWrites
from lib.registers import IRQ_SNOOP_TIMEOUT, IRQ_STATUS, SNOOP_LOG
from lib.steps import cluster_step, expect_equal, expect_outcome, final_image, own_snoops, shared_line, start
from model.encodings import BEAT_BYTES, BEATS_PER_LINE, Err, Req, Snp, State, tagged_line
from model.maint_model import MaintOp

WRITER, OWNER, CLEANER, READER = 0, 2, 1, 3
SHARED_REGION = 0
LOG_VALID = 1

# Cycles after the SnpCleanInvalid of the owner's response and first data
# beat. The reset contract takes the answer up to t + 27, so the first three
# answers put three, two and one beats on the pins in time and the last two
# none.
ANSWERS = ((28, 25), (29, 26), (30, 27), (31, 28), (36, 33))
CONTRACT_END = 27
SETTLE = 100


def beats_in_time(first_beat):
    return max(0, min(BEATS_PER_LINE, CONTRACT_END + 1 - first_beat))


def named(data, values):
    """A line value by name, or the source of each beat where it is torn."""
    for name, value in values.items():
        if data == value:
            return name
    sources = []
    for beat in range(BEATS_PER_LINE):
        chunk = slice(BEAT_BYTES * beat, BEAT_BYTES * (beat + 1))
        found = [name for name, value in values.items() if value[chunk] == data[chunk]]
        sources.append(found[0] if found else "?")
    return f"torn line ({', '.join(sources)})"


class Trial:
    def __init__(self, env, number, answer, cleaner):
        self.env = env
        self.line = shared_line(800 + number)
        self.delay, self.first_beat = answer
        self.cleaner = cleaner
        self.what = (f"trial {number} ({cleaner} clean, answer in t+{self.delay}, "
                     f"{beats_in_time(self.first_beat)} beats in time)")
        self.v1 = tagged_line(0x30, 2 * number, self.line)
        self.v2 = tagged_line(0x30, 2 * number + 1, self.line)
        self.values = {"v1": self.v1, "v2": self.v2, "old": env.model.initial(self.line)}
        self.placed = []
        self.failures = []

    def note(self, message):
        self.env.log.error(f"{self.what}: {message}")
        self.failures.append(f"{self.what}: {message}")

    async def build(self):
        """v1 dirty in the SLC, v2 dirty in the owner, and the owner's answer
        to the SnpCleanInvalid placed late."""
        env = self.env
        line = self.line
        env.watch_lines([line])
        await cluster_step(env, WRITER, Req.READ_UNIQUE, line, store=self.v1)
        await cluster_step(env, WRITER, Req.WRITE_BACK_FULL, line)
        slc = env.model.slc.lookup(line)
        expect_equal(env, f"{self.what}: model SLC line before the clean", (slc[1], slc[2]) if slc else None,
                     (self.v1, True))
        await cluster_step(env, OWNER, Req.READ_UNIQUE, line, store=self.v2)
        expect_equal(env, f"{self.what}: owner's state", env.clusters[OWNER].state(line), State.UD)

        def hook(agent, snoop):
            if snoop.line != line or snoop.opcode != Snp.CLEAN_INVALID or self.placed:
                return None
            self.placed.append(snoop)
            return SnoopPlan(delay=self.delay, late=True, data_delay=self.first_beat)

        env.clusters[OWNER].snoop_hooks = [hook]

        # The line leaves the scoreboard while v2 is dropped, and comes back
        # with the model's value
        env.unchecked.add(line)
        self.writes = DramWrites(env, line)
        self.dram_before = env.dram.line(line)

    async def late_answer(self):
        env = self.env
        await env.wait_until(lambda: self.placed and self.placed[0].response_cycle is not None
                             and self.placed[0].last_beat_cycle is not None, 400, "late answer")
        env.clusters[OWNER].snoop_hooks = []
        snoop = self.placed[0]
        env.log.info(f"  SnpCleanInvalid in cycle {snoop.cycle}, response in {snoop.response_cycle}, "
                     f"last beat in {snoop.last_beat_cycle}")
        expect_equal(env, f"{self.what}: late response and last beat, cycles after the snoop",
                     (snoop.response_cycle - snoop.cycle, snoop.last_beat_cycle - snoop.cycle),
                     (self.delay, self.first_beat + BEATS_PER_LINE - 1))
        await env.cycles(SETTLE)

    async def timeout_logged(self):
        env = self.env
        status = await env.regs.read(IRQ_STATUS)
        snoop_log = await env.regs.read(SNOOP_LOG)
        expect_equal(env, f"{self.what}: snoop timeout raised", status & IRQ_SNOOP_TIMEOUT, IRQ_SNOOP_TIMEOUT)
        expect_equal(env, f"{self.what}: SNOOP_LOG valid, late clusters",
                     (snoop_log & LOG_VALID, (snoop_log >> 4) & 0xF), (LOG_VALID, 1 << OWNER))
        await env.regs.write(SNOOP_LOG, LOG_VALID)
        await env.regs.write(IRQ_STATUS, IRQ_SNOOP_TIMEOUT)

    async def after_clean(self, outcome):
        """DRAM against the model, then a read that must find v1 in the SLC."""
        env = self.env
        model = env.model
        line = self.line
        expected = [model.dram_line(line)] if outcome.persisted else []
        seen = [data for _, _, data in self.writes.writes()]
        if seen != expected:
            self.note(f"DRAM writes of {line:#x} were {[named(data, self.values) for data in seen]}, "
                      f"expected {[named(data, self.values) for data in expected]}")
        if env.dram.line(line) != model.dram_line(line):
            self.note(f"DRAM holds {named(env.dram.line(line), self.values)}, expected "
                      f"{named(model.dram_line(line), self.values)}")
        slc = model.slc.lookup(line)
        expect_equal(env, f"{self.what}: model SLC line after the clean", (slc[1], slc[2]) if slc else None,
                     (self.v1, True))

        # The owner answered late, so it has lost the line and the filter
        # still names it owner
        reads = env.dram.reads_by_line.get(line, 0)
        _, read = await cluster_step(env, READER, Req.READ_SHARED, line)
        expect_equal(env, f"{self.what}: model read", (read.data, read.dram_read), (self.v1, False))
        expect_equal(env, f"{self.what}: the read went to DRAM", env.dram.reads_by_line.get(line, 0) != reads,
                     read.dram_read)
        env.clusters[READER].silent_evict(line)
        env.track_again(line)


async def clean_by_cluster(env, trial):
    env.log.info(f"{trial.what}: line {trial.line:#x}")
    await trial.build()
    clean = await env.clusters[CLEANER].run_request(Req.CLEAN_PHYSICAL, trial.line)
    start_cycle = clean.issue_cycle
    await trial.late_answer()

    outcome = env.model.cluster_request(CLEANER, Req.CLEAN_PHYSICAL, trial.line, late={OWNER})
    expect_equal(env, f"{trial.what}: clean", (clean.err, clean.state, clean.with_data),
                 (Err.NON_DATA, State.I, False))
    expect_outcome(env, f"{trial.what}: clean", clean, outcome)
    expect_equal(env, f"{trial.what}: snoops of the clean", own_snoops(env, start_cycle, clean.end_cycle, trial.line),
                 outcome.snoops)
    env.check_copies_against_model([trial.line])
    await trial.timeout_logged()
    await trial.after_clean(outcome)


async def clean_by_engine(env, maint, trial):
    env.log.info(f"{trial.what}: line {trial.line:#x}")
    await trial.build()
    result, _ = await maint.run_checked(by_address(MaintOp.CLEAN_PHYSICAL, trial.line, trial.line),
                                        check_dram=False, late={trial.line: {OWNER}})
    outcome = result.results[0].outcome
    expect_equal(env, f"{trial.what}: engine line operation", (outcome.err, result.status_error),
                 (Err.NON_DATA, True))
    await trial.late_answer()
    await trial.timeout_logged()
    await trial.after_clean(outcome)


async def slc_clean(env, maint, trials):
    """An SLC clean of the shared region writes each trial's v1 to DRAM,
    once, because the timed-out clean left it dirty in the SLC."""
    command = region_walk(MaintOp.SLC_CLEAN_REGION, SHARED_REGION)
    writes = {trial.line: DramWrites(env, trial.line) for trial in trials}
    await maint.start(command)
    await maint.wait_done()
    await env.cycles(SETTLE)
    result = maint.model.run(command)
    for trial in trials:
        seen = [data for _, _, data in writes[trial.line].writes()]
        if seen != [trial.v1]:
            trial.note(f"the SLC clean wrote {[named(data, trial.values) for data in seen]} to DRAM, expected [v1]")

    # Line checks first, because a line left clean also changes the walk
    failures = [failure for trial in trials for failure in trial.failures]
    if failures:
        env.fail(f"{len(failures)} failed checks, first {failures[0]}")
    expect_equal(env, "SLC clean MAINT_STATUS", await maint.status(), DONE | (ERROR if result.errors else 0))
    lines, _, _, _ = await maint.counters()
    expect_equal(env, "SLC clean MAINT_LINES", lines, result.lines_done)
    for trial in trials:
        expect_equal(env, f"{trial.what}: DRAM after the SLC clean", env.dram.line(trial.line),
                     env.model.dram_line(trial.line))


async def run(dut, cleaner):
    env = await start(dut, seed=2805, watchdog=200_000)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    trials = []
    for number, answer in enumerate(ANSWERS):
        trial = Trial(env, number, answer, cleaner)
        if cleaner == "cluster":
            await clean_by_cluster(env, trial)
        else:
            await clean_by_engine(env, maint, trial)
        trials.append(trial)
    await slc_clean(env, maint, trials)
    await final_image(env)


@cocotb.test()
async def test_timeout_clean_physical(dut):
    """v1 is dirty in the SLC and v2 dirty in cluster 2, and cluster 1 cleans
    the line to physical storage. Cluster 2 answers the SnpCleanInvalid with
    v2 late, with three to none of its beats on the pins in time. The clean
    gets ErrNonData and writes nothing to DRAM, a later read returns v1 from
    the SLC, and an SLC clean then writes v1 to DRAM."""
    await run(dut, "cluster")


@cocotb.test()
async def test_timeout_clean_physical_engine(dut):
    """As above, with the maintenance engine's clean to physical storage of
    the line, which fails with a snoop timeout."""
    await run(dut, "engine")
