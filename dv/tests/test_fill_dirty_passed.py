"""A read that fills the SLC with a line passed on along the chain, followed by a MakeInvalid of the line."""

import copy
import itertools

import cocotb
from cocotb.triggers import FallingEdge

from lib.chain_cases import at_cycle, expect_no_timeouts
from lib.cluster_agent import SnoopPlan
from lib.maint import Maintenance, way_walk
from lib.registers import ALL_REQUESTERS, RegionSetting
from lib.steps import BEST_EFFORT_BASE, BEST_EFFORT_LIMIT, best_effort_line, cluster_step, expect_equal, \
    expect_outcome, final_image, own_snoops, standard_regions, start
from model.encodings import LINE_BYTES, AxiResp, Req, Snp, address_of, tagged_line
from model.home_model import worst_response
from model.maint_model import MaintOp

OWNER, READER, DROPPER, LATE_READER = 0, 1, 2, 3
FILL_PORT, PASSED_PORT = 0, 1
BEST_EFFORT_REGION = 1
ONE_WAY = 0x01
CLEAN_ALL = way_walk(MaintOp.SLC_CLEAN_INVALID_WAYS, 0xFF)
TRIALS = 40
GAP_LIMIT = 70
LAGS = 6
ANSWER_DELAY = 16
# A lookup sends its snoop to the pins no earlier than its pipeline allows,
# and the fill of N is written no earlier than the cycle after its last DRAM
# beat and no later than FILL_MARGIN cycles after it (the beat into the
# tracker and the SLC write of the latency bound, with grants to spare)
LOOKUP_CYCLES = 3
FILL_MARGIN = 16
WATCHDOG = 600_000


def regions():
    """The best-effort region fills SLC way 0 only, so L and N, one set
    apart, compete for one way."""
    table = standard_regions()
    table[BEST_EFFORT_REGION] = RegionSetting(BEST_EFFORT_REGION, BEST_EFFORT_BASE, BEST_EFFORT_LIMIT,
                                              ALL_REQUESTERS, shareable=True, time_critical=False,
                                              way_mask=ONE_WAY)
    return table


class LastBeats:
    """Cycle of the last R beat of every DRAM read, by line."""

    def __init__(self, env):
        self.env = env
        self.cycles = {}
        cocotb.start_soon(self.run())

    async def run(self):
        env = self.env
        while True:
            await FallingEdge(env.clock)
            current = env.dram.current
            if current is not None and int(env.dut.dram_rvalid.value) and int(env.dut.dram_rlast.value):
                self.cycles.setdefault(current.line, []).append(env.cycle)

    def first_after(self, line, cycle):
        return min(end for end in self.cycles.get(line, []) if end > cycle)


def dram_reads(env, line, first, last=None):
    return [cycle for cycle, _, read in env.dram.ar_log
            if read == line and cycle >= first and (last is None or cycle <= last)]


async def timed(env, read):
    """A read and the cycle it ended in."""
    result = await read
    return result, env.cycle


async def dram_read_seen(env, line, since, limit=2000):
    """Return in the cycle after the first DRAM read of line since a cycle."""
    while not dram_reads(env, line, since):
        if env.cycle - since > limit:
            env.fail(f"no DRAM read of {line:#x} within {limit} cycles")
        await at_cycle(env, env.cycle + 1)
    return dram_reads(env, line, since)[0]


def serve(model, line, other, behind, unique_busy, passed_busy):
    """Model steps 2 to 6 in the order they were serialized. The read of N
    always finds way 0 free, and a read behind another takes its line."""
    steps = {"fill": model.io_read(FILL_PORT, address_of(other), LINE_BYTES)}
    if behind:
        steps["unique"] = model.cluster_request(READER, Req.READ_UNIQUE, line, ways_busy=unique_busy)
        steps["passed"] = model.io_read(PASSED_PORT, address_of(line), LINE_BYTES,
                                        passed={line: steps["unique"].data},
                                        ways_busy={line} if passed_busy else ())
    else:
        steps["passed"] = model.io_read(PASSED_PORT, address_of(line), LINE_BYTES,
                                        ways_busy={line} if passed_busy else ())
        steps["unique"] = model.cluster_request(READER, Req.READ_UNIQUE, line, passed=steps["passed"][0],
                                                ways_busy=unique_busy)
    steps["drop"] = model.cluster_request(DROPPER, Req.MAKE_INVALID, line)
    steps["before"] = model.cluster_request(LATE_READER, Req.READ_SHARED, line)
    return steps


def way_choices(unique_busy, passed_busy):
    """Every pair of lookup results that the pins leave open. None stands
    for a lookup that may or may not have found way 0 pending, and a free
    way is tried first."""
    options = [(False, True) if busy is None else (busy,) for busy in (unique_busy, passed_busy)]
    return list(itertools.product(*options))


def check_io(env, what, result, served):
    data, responses, _ = served
    expect_equal(env, f"{what} response", AxiResp(int(result.resp)), worst_response(responses))
    if result.data != data:
        env.fail(f"{what} data: expected {data[:16].hex()}.., seen {result.data[:16].hex()}..")


class Trial:
    def __init__(self, env, maint, beats, number):
        self.env = env
        self.maint = maint
        self.beats = beats
        self.number = number
        self.line = best_effort_line(number)
        self.other = self.line + env.model.slc.sets
        self.gap = number * GAP_LIMIT // (TRIALS - 1)
        self.lag = 1 + number % LAGS
        self.v1 = tagged_line(0x33, number, self.line)
        self.what = f"trial {number}, ReadUnique {self.gap} and AXI read {self.gap + self.lag} cycles after N's read"
        self.built = False

    async def run(self):
        env = self.env
        line, other = self.line, self.other
        env.watch_lines([line])

        # Cluster 0 holds v1 dirty and the SLC holds nothing
        await cluster_step(env, OWNER, Req.READ_UNIQUE, line, store=self.v1)
        await self.maint.run_checked(CLEAN_ALL)

        # N allocates way 0, then the ReadUnique and the AXI read of L
        env.unchecked.add(line)
        env.clusters[OWNER].snoop_hooks = [lambda agent, snoop: SnoopPlan(ANSWER_DELAY, exact=True)
                                           if snoop.line == line else None]
        begin = env.cycle + 4
        await at_cycle(env, begin)
        fill = cocotb.start_soon(env.ports[FILL_PORT].read(address_of(other), LINE_BYTES, snoop=False))
        self.fill_read = await dram_read_seen(env, other, begin)
        await at_cycle(env, self.fill_read + 2 + self.gap)
        unique = env.clusters[READER].request(Req.READ_UNIQUE, line)
        await at_cycle(env, self.fill_read + 2 + self.gap + self.lag)
        passed_start = env.cycle
        passed = cocotb.start_soon(timed(env, env.ports[PASSED_PORT].read(address_of(line), LINE_BYTES,
                                                                          snoop=False, check=False)))
        await unique.wait()
        fill_result = await fill
        passed_result, passed_end = await passed
        env.clusters[OWNER].snoop_hooks = []

        # MakeInvalid, then a ReadShared that shows whether the SLC holds L
        drop_start = env.cycle
        drop = await env.clusters[DROPPER].run_request(Req.MAKE_INVALID, line)
        before_start = env.cycle
        before = await env.clusters[LATE_READER].run_request(Req.READ_SHARED, line)
        before_dram = bool(dram_reads(env, line, before_start, before.end_cycle))

        # Order and lookups, as far as the pins tell them
        fill_end = self.beats.first_after(other, self.fill_read)
        snoops = [snoop for cluster, snoop in env.snoops_between(begin, drop_start, line)
                  if cluster == OWNER and not snoop.snoop_id & 1]
        if len(snoops) != 1 or Snp(snoops[0].opcode) != Snp.UNIQUE:
            env.fail(f"{self.what}: expected one SnpUnique of {line:#x} to cluster {OWNER}, seen {snoops}")
        snooped = snoops[0].cycle
        if unique.compack_cycle is None:
            env.fail(f"{self.what}: the ReadUnique of {line:#x} ended without CompAck ({unique.err.name})")
        behind = passed_end > unique.compack_cycle
        unique_busy, passed_busy = self.lookups(behind, unique, snooped, passed_start, fill_end)

        # The model under every open choice, keeping the first that the
        # ReadShared agrees with
        choices = way_choices(unique_busy, passed_busy)
        chosen = choices[0]
        for choice in choices:
            trial_model = copy.deepcopy(env.model)
            predicted = serve(trial_model, line, other, behind, *choice)["before"]
            if (predicted.dram_read, predicted.data) == (before_dram, before.data):
                chosen = choice
                break
        steps = serve(env.model, line, other, behind, *chosen)

        # Every step against the model
        check_io(env, f"{self.what}: AXI read of N", fill_result, steps["fill"])
        expect_equal(env, f"{self.what}: AXI read of N went to DRAM", True, steps["fill"][2][0].dram_read)
        expect_outcome(env, f"{self.what}: ReadUnique", unique, steps["unique"])
        check_io(env, f"{self.what}: AXI read of L", passed_result, steps["passed"])
        window = (unique.compack_cycle, passed_end) if behind else (passed_start, passed_end)
        expect_equal(env, f"{self.what}: AXI read of L went to DRAM", bool(dram_reads(env, line, *window)),
                     steps["passed"][2][0].dram_read)
        expect_equal(env, f"{self.what}: snoops of the ReadUnique and the AXI reads",
                     own_snoops(env, begin, drop_start - 1, line), steps["unique"].snoops)
        expect_equal(env, f"{self.what}: snoops of N", own_snoops(env, begin, drop_start - 1, other), {})
        expect_outcome(env, f"{self.what}: MakeInvalid", drop, steps["drop"])
        expect_equal(env, f"{self.what}: snoops of the MakeInvalid",
                     own_snoops(env, drop_start, drop.end_cycle, line), steps["drop"].snoops)
        expect_outcome(env, f"{self.what}: ReadShared before the clean", before, steps["before"])
        expect_equal(env, f"{self.what}: snoops of the ReadShared before the clean",
                     own_snoops(env, before_start, before.end_cycle, line), steps["before"].snoops)
        expect_equal(env, f"{self.what}: ReadShared before the clean went to DRAM", before_dram,
                     steps["before"].dram_read)
        env.check_copies_against_model([line, other])

        # Built when the AXI read took v1 from the ReadUnique, whose lookup
        # surely found way 0 pending, and filled the way with it
        self.built = behind and unique_busy is True and steps["passed"][2][0].slc_fill
        env.log.info(f"{self.what}: N's DRAM read {self.fill_read} to {fill_end}, SnpUnique {snooped}, "
                     f"CompAck {unique.compack_cycle}, AXI read of L {passed_start} to {passed_end} "
                     f"{'behind' if behind else 'ahead of'} the ReadUnique, ways busy {chosen} of "
                     f"{(unique_busy, passed_busy)}, {'built' if self.built else 'not built'}")

        # Evict, clean and invalidate the SLC, read again
        await self.maint.read_after_clean(CLEAN_ALL, LATE_READER, DROPPER, line, before, self.what)

        env.track_again(line)
        env.state_changed(DROPPER, line)

    def lookups(self, behind, unique, snooped, passed_start, fill_end):
        """Whether the lookups of the ReadUnique and the AXI read of L found
        way 0 pending with the fill of N: True, False or None when the pins
        do not tell. A lookup comes before the snoop or DRAM read that it
        sends, after its admission (a cycle before the request credit) and,
        behind another transaction, after the hand-over."""
        surely_written = fill_end + FILL_MARGIN
        unique_busy = None
        if snooped - LOOKUP_CYCLES <= fill_end:
            unique_busy = True
        elif unique.admit_credit_cycle - 1 > surely_written:
            unique_busy = False
        if behind:
            return unique_busy, False if unique.compack_cycle > surely_written else None
        own = dram_reads(self.env, self.line, passed_start, snooped)
        if own and own[0] <= fill_end:
            return unique_busy, True
        return unique_busy, False if passed_start > surely_written else None


@cocotb.test()
async def test_fill_dirty_passed(dut):
    """Cluster 1's ReadUnique takes v1 from dirty cluster 0 while way 0 of
    its set waits for the fill of N, so it does not allocate. A
    non-snoopable AXI read of L behind it takes v1 as the passed line and
    fills way 0. Cluster 2's MakeInvalid then drops the dirty copy. The
    reads before and after an SLC clean and invalidate must return the same
    value. The two requests move over 40 trials, and at least one must
    build the case."""
    env = await start(dut, regions=regions(), seed=3301, watchdog=WATCHDOG)
    env.dram.at_limit = True
    beats = LastBeats(env)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    if TRIALS > env.model.slc.sets:
        env.fail(f"{TRIALS} trials need as many SLC sets, the SLC has {env.model.slc.sets}")

    trials = []
    for number in range(TRIALS):
        trial = Trial(env, maint, beats, number)
        await trial.run()
        trials.append(trial)
    built = [trial.number for trial in trials if trial.built]
    env.log.info(f"the AXI read filled the SLC with the passed line in {len(built)} of {TRIALS} trials: {built}")
    if not built:
        env.fail("no AXI read filled the SLC with a line passed on by the ReadUnique ahead of it")
    await expect_no_timeouts(env)
    await final_image(env)
