"""SNOOP_LOG and COMPACK_LOG, quarantine and its release, and the interrupt bits they raise."""

import cocotb

from lib.apb_access import ApbPins
from lib.cluster_agent import SnoopPlan
from lib.env import Env
from lib.registers import BOUND, COMPACK_LOG, IRQ_ENABLE, IRQ_STATUS, MAX_LATENCY, MONITOR_STRIDE, OVER_COUNT, \
    RegionSetting, SNOOP_LOG, SNOOP_TIMEOUT
from lib.steps import cluster_step
from model.encodings import Err, Req, State, address_of, line_of, tagged_line

SHARED_BASE = 0x0010_0000
SHARED_LIMIT = 0x001F_FFFF
IRQ_SNOOP = 1 << 0
IRQ_COMPACK = 1 << 1
IRQ_BOUND = 1 << 4
VALID = 1
OVERFLOW = 2
LATE_ANSWER = 300
CONTRACT = 24
FILTER_SETS = 512
FILTER_WAYS = 8
VICTIM_SET = 300


def line(index):
    return line_of(SHARED_BASE) + index


def own_snoop_id(entry):
    """Tracker entry in bits 4:1, 0 in bit 0 for the entry's own round."""
    return entry << 1


class LogReader:
    def __init__(self, env, apb):
        self.env = env
        self.apb = apb

    async def read(self, base):
        first = (await self.apb.read(base)).data
        low = (await self.apb.read(base + 4)).data
        high = (await self.apb.read(base + 8)).data
        return first, ((high & 0xFF) << 32) | (low & 0xFFFF_FFC0)

    async def expect(self, base, what, first, logged_line):
        seen, address = await self.read(base)
        if (seen, address) != (first, address_of(logged_line)):
            self.env.fail(f"{what}: log expected {first:#x} at {address_of(logged_line):#x}, "
                          f"seen {seen:#x} at {address:#x}")

    async def clear(self, base):
        await self.apb.write(base, VALID)
        seen = (await self.apb.read(base)).data
        if seen & (VALID | OVERFLOW):
            self.env.fail(f"log at {base:#x} reads {seen:#x} after its clear")


def snoop_log_value(late_mask, snoop_id, overflow=False):
    return VALID | (int(overflow) << 1) | (late_mask << 4) | (snoop_id << 8)


def answer_late(snooped_lines, delay=LATE_ANSWER):
    def hook(agent, snoop):
        if snoop.line in snooped_lines:
            return SnoopPlan(delay=delay, late=True)
        return None
    return hook


async def quarantine(env, apb, logs):
    """A timed-out round, a round on its quarantined pair and the release."""
    clusters = env.clusters

    # Cluster 1 owns A and B dirty and answers snoops of them far too late
    a, b = line(1), line(2)
    for target in (a, b):
        await cluster_step(env, 1, Req.READ_UNIQUE, target, store=tagged_line(1, 1, target))
    clusters[1].snoop_hooks = [answer_late({a, b})]

    # A round with cluster 1 late: ErrNonData, the log and IRQ_STATUS[0]
    start = env.cycle
    txn = await clusters[0].run_request(Req.READ_SHARED, a)
    env.model.cluster_request(0, Req.READ_SHARED, a, late=(1,))
    if (txn.err, txn.with_data) != (Err.NON_DATA, False):
        env.fail(f"ReadShared with a late owner answered {txn.err.name}")
    snoops = env.snoops_between(start, env.cycle, a)
    if [(cluster, snoop.snoop_id) for cluster, snoop in snoops] != [(1, own_snoop_id(0))]:
        env.fail(f"snoops of the first round: {[(cluster, snoop.snoop_id) for cluster, snoop in snoops]}")
    late_cycle = snoops[0][1].cycle + LATE_ANSWER
    await logs.expect(SNOOP_LOG, "timed-out round", snoop_log_value(1 << 1, own_snoop_id(0)), a)
    if not (await apb.read(IRQ_STATUS)).data & IRQ_SNOOP:
        env.fail("IRQ_STATUS[0] not set by a snoop timeout")
    await logs.clear(SNOOP_LOG)
    await apb.write(IRQ_STATUS, 0x7F)

    # While (cluster 1, identifier 0) waits for its late answer, the same pair
    # times out at once: cluster 1 sees no snoop, and the round is logged
    start = env.cycle
    txn = await clusters[0].run_request(Req.READ_SHARED, b)
    env.model.cluster_request(0, Req.READ_SHARED, b, late=(1,))
    if env.cycle >= late_cycle:
        env.fail("the quarantined round ran after the late answer, so the test proves nothing")
    if txn.err != Err.NON_DATA:
        env.fail(f"round on a quarantined pair answered {txn.err.name}")
    if env.snoops_between(start, env.cycle, b):
        env.fail("cluster 1 saw a snoop on a quarantined pair")
    await env.cycles(40)
    quarantine_status = (await apb.read(IRQ_STATUS)).data
    env.log.info(f"quarantined round answered in {txn.end_cycle - txn.issue_cycle} cycles, IRQ_STATUS "
                 f"{quarantine_status:#x}")
    if not quarantine_status & IRQ_SNOOP:
        env.deviation("IRQ_STATUS[0] not set by a round on a quarantined pair")
    if clusters[1].state(b) != State.UD:
        env.fail(f"cluster 1 holds B as {clusters[1].state(b).name} after a round it never saw")
    seen, address = await logs.read(SNOOP_LOG)
    if (seen, address) != (snoop_log_value(1 << 1, own_snoop_id(0)), address_of(b)):
        env.deviation(f"quarantined round: SNOOP_LOG expected {snoop_log_value(1 << 1, own_snoop_id(0)):#x} at "
                      f"{address_of(b):#x}, seen {seen:#x} at {address:#x}")
    await logs.clear(SNOOP_LOG)

    # The late answer ends the quarantine, and the pair works again
    clusters[1].snoop_hooks = []
    await env.wait_until(lambda: env.cycle > late_cycle + 8, LATE_ANSWER + 50, "the late answer")
    start = env.cycle
    txn = await clusters[0].run_request(Req.READ_SHARED, b)
    outcome = env.model.cluster_request(0, Req.READ_SHARED, b)
    if (txn.err, txn.state, txn.data) != (Err.OKAY, outcome.state, tagged_line(1, 1, b)):
        env.fail(f"ReadShared after the quarantine ended: {txn.err.name} {txn.state.name}")
    snoops = env.snoops_between(start, env.cycle, b)
    if [(cluster, snoop.snoop_id) for cluster, snoop in snoops] != [(1, own_snoop_id(0))]:
        env.fail(f"snoops after the quarantine: {[(cluster, snoop.snoop_id) for cluster, snoop in snoops]}")
    first, _ = await logs.read(SNOOP_LOG)
    if first & VALID:
        env.fail(f"SNOOP_LOG {first:#x} after a round answered in time")



async def logs_and_interrupts(env, apb, logs):
    """Rounds timing out together, late CompAcks, bound violations and irq_o."""
    clusters = env.clusters
    dut = env.dut

    # Two rounds open at once time out in one cycle when the contract is
    # lowered: one is logged, the other sets overflow
    c, d = line(3), line(4)
    for target in (c, d):
        await cluster_step(env, 3, Req.READ_UNIQUE, target, store=tagged_line(3, 1, target))
    await apb.write(IRQ_STATUS, 0x7F)
    await apb.write(SNOOP_TIMEOUT, 250)
    clusters[3].snoop_hooks = [answer_late({c, d})]
    start = env.cycle
    txns = [clusters[0].request(Req.READ_SHARED, c), clusters[1].request(Req.READ_SHARED, d)]
    await env.wait_until(lambda: len(env.snoops_between(start, None)) >= 2, 200, "both snoops")
    await apb.write(SNOOP_TIMEOUT, 1)
    for txn in txns:
        await txn.wait()
        if txn.err != Err.NON_DATA:
            env.fail(f"round closed by the lowered contract answered {txn.err.name}")
    env.model.cluster_request(0, Req.READ_SHARED, c, late=(3,))
    env.model.cluster_request(1, Req.READ_SHARED, d, late=(3,))
    await apb.write(SNOOP_TIMEOUT, CONTRACT)
    ids = {snoop.line: snoop.snoop_id for _, snoop in env.snoops_between(start, None)}
    expected = {ids[c]: c, ids[d]: d}
    if set(expected) != {own_snoop_id(0), own_snoop_id(2)}:
        env.fail(f"snoop identifiers {sorted(expected)}, expected entries 0 and 2")
    first, address = await logs.read(SNOOP_LOG)
    logged_id = (first >> 8) & 0x1F
    if logged_id not in expected or first != snoop_log_value(1 << 3, logged_id, overflow=True) \
            or address != address_of(expected[logged_id]):
        env.fail(f"two rounds timing out together logged {first:#x} at {address:#x}")
    if not (await apb.read(IRQ_STATUS)).data & IRQ_SNOOP:
        env.fail("IRQ_STATUS[0] not set by rounds timing out together")
    await logs.clear(SNOOP_LOG)
    clusters[3].snoop_hooks = []
    await env.cycles(LATE_ANSWER + 20)

    # A ReadUnique whose two sharers both answer late logs both clusters
    g = line(7)
    await cluster_step(env, 1, Req.READ_SHARED, g)
    await cluster_step(env, 2, Req.READ_SHARED, g)
    for index in (1, 2):
        clusters[index].snoop_hooks = [answer_late({g}, delay=60)]
    start = env.cycle
    txn = await clusters[0].run_request(Req.READ_UNIQUE, g)
    env.model.cluster_request(0, Req.READ_UNIQUE, g, late=(1, 2))
    if txn.err != Err.NON_DATA:
        env.fail(f"ReadUnique with two late sharers answered {txn.err.name}")
    ids = {snoop.snoop_id for _, snoop in env.snoops_between(start, env.cycle, g)}
    if ids != {own_snoop_id(0)}:
        env.fail(f"ReadUnique of cluster 0 snooped with identifiers {sorted(ids)}")
    await logs.expect(SNOOP_LOG, "two late sharers", snoop_log_value(0b0110, own_snoop_id(0)), g)
    await logs.clear(SNOOP_LOG)
    for index in (1, 2):
        clusters[index].snoop_hooks = []
    await env.cycles(80)

    # A back-invalidation that times out is logged with identifier bit 0 set
    # and the victim line. The reader's own response does not wait for it.
    held = [line(VICTIM_SET + FILTER_SETS * way) for way in range(FILTER_WAYS)]
    for target in held:
        await cluster_step(env, 1, Req.READ_SHARED, target)
    victims = []

    def late_back_invalidation(agent, snoop):
        if snoop.snoop_id & 1:
            victims.append(snoop)
            env.lost.add(snoop.line)
            env.unchecked.add(snoop.line)
            return SnoopPlan(delay=60, late=True)
        return None

    clusters[1].snoop_hooks = [late_back_invalidation]
    newcomer = line(VICTIM_SET + FILTER_SETS * FILTER_WAYS)
    env.track_model = False
    txn = await clusters[0].run_request(Req.READ_SHARED, newcomer)
    if txn.err != Err.OKAY:
        env.fail(f"read that started a late back-invalidation answered {txn.err.name}")
    await env.wait_until(lambda: victims, 100, "the back-invalidation")
    await env.cycles(CONTRACT + 40)
    if len(victims) != 1 or victims[0].line not in held or victims[0].snoop_id != own_snoop_id(0) | 1:
        env.fail(f"back-invalidations seen: {[(hex(snoop.line), snoop.snoop_id) for snoop in victims]}")
    await logs.expect(SNOOP_LOG, "late back-invalidation", snoop_log_value(1 << 1, own_snoop_id(0) | 1),
                      victims[0].line)
    await logs.clear(SNOOP_LOG)
    clusters[1].snoop_hooks = []
    await env.cycles(80)

    # A CompAck past its contract: COMPACK_LOG has the cluster number, the tag and the line
    await apb.write(IRQ_STATUS, 0x7F)
    e, f = line(5), line(6)
    clusters[2].compack_hook = lambda agent, txn: 6
    txn = await clusters[2].run_request(Req.READ_SHARED, e)
    env.model.cluster_request(2, Req.READ_SHARED, e)
    await env.cycles(10)
    await logs.expect(COMPACK_LOG, "late CompAck", VALID | (2 << 4) | (txn.txn_id << 8), e)
    if not (await apb.read(IRQ_STATUS)).data & IRQ_COMPACK:
        env.fail("IRQ_STATUS[1] not set by a late CompAck")
    second = await clusters[2].run_request(Req.READ_SHARED, f)
    env.model.cluster_request(2, Req.READ_SHARED, f)
    await env.cycles(10)
    await logs.expect(COMPACK_LOG, "second late CompAck", VALID | OVERFLOW | (2 << 4) | (txn.txn_id << 8), e)
    clusters[2].compack_hook = None
    await logs.clear(COMPACK_LOG)
    if second.txn_id is None:
        env.fail("second late CompAck never sent")

    # A bound of 1 cycle is exceeded by every transaction: OVER_COUNT and IRQ_STATUS[4]
    await apb.write(IRQ_STATUS, 0x7F)
    await apb.write(BOUND + MONITOR_STRIDE * 3, 1)
    await apb.write(OVER_COUNT + MONITOR_STRIDE * 3, 0)
    for index in range(3):
        await clusters[3].run_request(Req.READ_SHARED, line(20 + index))
        env.model.cluster_request(3, Req.READ_SHARED, line(20 + index))
    await env.cycles(8)
    if (await apb.read(OVER_COUNT + MONITOR_STRIDE * 3)).data != 3:
        env.fail("OVER_COUNT of cluster 3 is not 3 after three transactions over a bound of 1")
    await apb.write(BOUND + MONITOR_STRIDE * 3, 0xFFFF)
    await clusters[3].run_request(Req.READ_SHARED, line(30))
    env.model.cluster_request(3, Req.READ_SHARED, line(30))
    await env.cycles(8)
    if (await apb.read(OVER_COUNT + MONITOR_STRIDE * 3)).data != 3:
        env.fail("OVER_COUNT moved under a bound of 65535")

    # irq_o follows every set bit through IRQ_ENABLE, one bit at a time
    status = (await apb.read(IRQ_STATUS)).data
    if status & (IRQ_SNOOP | IRQ_COMPACK | IRQ_BOUND) != IRQ_BOUND:
        env.fail(f"IRQ_STATUS {status:#x} after the bound violations")
    await apb.write(IRQ_STATUS, 0x7F & ~IRQ_BOUND)
    for enable in range(7):
        await apb.write(IRQ_ENABLE, 1 << enable)
        await env.cycles(1)
        if int(dut.irq.value) != int(enable == 4):
            env.fail(f"irq_o {int(dut.irq.value)} with IRQ_ENABLE bit {enable} and IRQ_STATUS {IRQ_BOUND:#x}")
    await apb.write(IRQ_STATUS, IRQ_BOUND, strobe=0x0)
    if not (await apb.read(IRQ_STATUS)).data & IRQ_BOUND:
        env.fail("IRQ_STATUS write with no byte enabled cleared a bit")
    await apb.write(IRQ_STATUS, IRQ_BOUND)
    await env.cycles(1)
    if int(dut.irq.value):
        env.fail("irq_o still high after IRQ_STATUS was cleared")


@cocotb.test()
async def test_reg_logs(dut):
    """+part=quarantine or +part=logs runs one half."""
    part = cocotb.plusargs.get("part", "logs")
    env = Env(dut, seed=961, watchdog=60_000)
    await env.init([RegionSetting(0, SHARED_BASE, SHARED_LIMIT)])
    apb = ApbPins(env, env.seed)
    logs = LogReader(env, apb)
    if part == "quarantine":
        await quarantine(env, apb, logs)
    else:
        await logs_and_interrupts(env, apb, logs)
    env.finish()
