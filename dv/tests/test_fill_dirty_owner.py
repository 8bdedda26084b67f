"""A read that fills the SLC from a dirty owner's snoop, followed by a MakeInvalid of the line."""

import cocotb

from lib.chain_cases import at_cycle, expect_no_timeouts
from lib.maint import Maintenance, way_walk
from lib.steps import best_effort_line, cluster_step, expect_equal, expect_outcome, final_image, \
    start
from model.encodings import LINE_BYTES, AxiResp, Req, Snp, address_of, tagged_line
from model.home_model import worst_response
from model.maint_model import MaintOp

OWNER, READER, DROPPER, LATE_READER = 0, 1, 2, 3
PORT = 0
SNOOPABLE = (0b0011, 1)
OFFSETS = (0, 1, 3, 7, 12, 18, 25, 33, 39)
CLEAN_ALL = way_walk(MaintOp.SLC_CLEAN_INVALID_WAYS, 0xFF)
WATCHDOG = 200_000


class Reader:
    """The read of the trial, by cluster 1 or by AXI port 0, and its model step."""

    def __init__(self, env, kind):
        self.env = env
        self.kind = kind
        self.txn = None
        self.task = None

    def send(self, line):
        if self.kind == "axi":
            port = self.env.ports[PORT]
            self.task = cocotb.start_soon(port.read(address_of(line), LINE_BYTES, snoop=True, check=False))
        else:
            self.txn = self.env.clusters[READER].request(self.kind, line)

    async def wait(self):
        if self.task is not None:
            return await self.task
        return await self.txn.wait()

    def check(self, what, line):
        """Compare the finished read with the model and return its data."""
        env = self.env
        if self.kind == "axi":
            result = self.task.result()
            data, responses, outcomes = env.model.io_read(PORT, address_of(line), LINE_BYTES, *SNOOPABLE)
            expect_equal(env, f"{what} response", AxiResp(int(result.resp)), worst_response(responses))
            if result.data != data:
                env.fail(f"{what} data: expected {data[:16].hex()}.., seen {result.data[:16].hex()}..")
            return outcomes[0].snoops
        outcome = env.model.cluster_request(READER, self.kind, line)
        expect_outcome(env, what, self.txn, outcome)
        return outcome.snoops


def read_went_first(env, line, since):
    """The read's round reaches cluster 0 only if the read was serialized
    before the MakeInvalid, which otherwise takes cluster 0's copy first."""
    return any(cluster == OWNER and Snp(snoop.opcode) != Snp.CLEAN_INVALID and not snoop.snoop_id & 1
               for cluster, snoop in env.snoops_between(since, line=line))


async def dram_read_step(env, cluster, opcode, line, what):
    """A cluster step that must read DRAM exactly when the model's SLC misses."""
    reads = env.dram.reads_by_line.get(line, 0)
    txn, outcome = await cluster_step(env, cluster, opcode, line)
    went = env.dram.reads_by_line.get(line, 0) != reads
    expect_equal(env, f"{what} went to DRAM", went, outcome.dram_read)
    return txn


async def trial(env, maint, kind, line, offset, sequence):
    what = f"{Req(kind).name if kind != 'axi' else 'AXI read'} of {line:#x}, MakeInvalid {offset} cycles later"
    env.watch_lines([line])
    v1 = tagged_line(0x27, sequence, line)

    # Cluster 0 holds v1 dirty and the SLC holds nothing
    await cluster_step(env, OWNER, Req.READ_UNIQUE, line, store=v1)
    await maint.run_checked(CLEAN_ALL)

    # The line leaves the scoreboard while the MakeInvalid may drop the
    # dirty copy, and the reads below are checked here instead
    env.unchecked.add(line)
    reader = Reader(env, kind)
    begin = env.cycle + 4
    await at_cycle(env, begin)
    reader.send(line)
    if offset:
        await at_cycle(env, begin + offset)
    dropper = env.clusters[DROPPER].request(Req.MAKE_INVALID, line)
    await reader.wait()
    await dropper.wait()
    await env.cycles(4)

    # Both answers and their snoops, in the order they were serialized
    read_first = read_went_first(env, line, begin)
    env.log.info(f"{what}: {'the read' if read_first else 'the MakeInvalid'} was serialized first")
    drop_outcome = None
    if not read_first:
        drop_outcome = env.model.cluster_request(DROPPER, Req.MAKE_INVALID, line)
    snoops = list(reader.check(f"{what}: the read", line).items())
    if read_first:
        drop_outcome = env.model.cluster_request(DROPPER, Req.MAKE_INVALID, line)
    expect_outcome(env, f"{what}: MakeInvalid", dropper, drop_outcome)
    snoops += list(drop_outcome.snoops.items())
    seen = sorted((cluster, Snp(snoop.opcode)) for cluster, snoop in env.snoops_between(begin, line=line)
                  if not snoop.snoop_id & 1)
    expect_equal(env, f"{what}: snoops of the read and the MakeInvalid", seen, sorted(snoops))
    env.check_copies_against_model([line])

    # Read, evict, clean and invalidate the SLC, read again
    before = await dram_read_step(env, LATE_READER, Req.READ_SHARED, line, f"{what}: ReadShared before the clean")
    await maint.read_after_clean(CLEAN_ALL, LATE_READER, DROPPER, line, before, what)

    # Back in the scoreboard, at the value the home now holds
    env.unchecked.discard(line)
    if env.scoreboard.current(line) != env.model.poc_line(line):
        env.scoreboard.write(f"cluster{DROPPER}", line, env.model.poc_line(line))
    env.state_changed(DROPPER, line)
    return read_first


async def run_trials(dut, kind, seed, first_line):
    """Steps of the case for one reader, once per MakeInvalid offset. The
    read must come first in at least one trial, or the case was not built."""
    env = await start(dut, seed=seed, watchdog=WATCHDOG)
    maint = Maintenance(env)
    await maint.enable_done_irq()
    orders = []
    for number, offset in enumerate(OFFSETS):
        orders.append(await trial(env, maint, kind, best_effort_line(first_line + number), offset, number))
    if not any(orders):
        env.fail("the MakeInvalid went first in every trial, so no read filled the SLC from the owner")
    await expect_no_timeouts(env)
    await final_image(env)


@cocotb.test()
async def test_fill_read_unique(dut):
    """Cluster 1's ReadUnique takes v1 from dirty cluster 0 and misses the
    SLC. Cluster 2's MakeInvalid then drops the dirty copy. The reads before
    and after an SLC clean and invalidate must return the same value."""
    await run_trials(dut, Req.READ_UNIQUE, 1270, 0x100)


@cocotb.test()
async def test_fill_read_shared(dut):
    """As above with a ReadShared, which cluster 0 answers with data while
    it keeps the dirty line as SD."""
    await run_trials(dut, Req.READ_SHARED, 1271, 0x200)


@cocotb.test()
async def test_fill_axi_read(dut):
    """As above with a snoopable read of AXI port 0."""
    await run_trials(dut, "axi", 1272, 0x300)
