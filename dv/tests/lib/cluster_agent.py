"""Cluster model on one coherent port: a 512-line cache, its requests and its snoop answers."""

import random
from dataclasses import dataclass, field

from cocotb.triggers import Event

from model.cluster_cache import ClusterCache, SnoopAnswer, write_clean_state
from model.encodings import (
    BEATS_PER_LINE, CLEAN_REQUESTS, COMPACK_REQUESTS, DATA_REQUESTS, TXN_ID_COUNT,
    WRITE_REQUESTS, DatKind, Err, Req, RspKind, Snp, State,
)

SNOOP_CONTRACT = 24
COMPACK_CONTRACT = 2
REQUEST_CREDITS = 4
WRITE_CREDITS = 2
HOME_CREDIT_LIMIT = 15

PORT_DECODE_CYCLES = 2
RETIRE_ALLOWANCE = 46
HISTORY = 8

RESERVE_RESPONSE_AND_DATA = (Req.READ_SHARED, Req.READ_UNIQUE, Req.CLEAN_UNIQUE, Req.MAKE_UNIQUE)


class ProtocolError(AssertionError):
    pass


@dataclass
class Txn:
    opcode: Req
    line: int
    data: bytes = None
    store: bytes = None
    txn_id: int = None
    queued_cycle: int = None
    issue_cycle: int = None
    data_done_cycle: int = None
    reserve_cycle: int = None
    end_cycle: int = None
    response_pin_cycle: int = None
    compack_cycle: int = None
    state: State = State.I
    err: Err = Err.OKAY
    with_data: bool = False
    beats: list = field(default_factory=list)
    pin_latency: int = None
    late_compack: bool = False
    reserved_response: bool = False
    reserved_data: bool = False
    pause_after_beat: int = None
    admit_credit_cycle: int = None
    crossing_cycle: int = None
    cancelled: bool = False
    reset: bool = False
    answered: Event = field(default_factory=Event)
    finished: Event = field(default_factory=Event)

    @property
    def complete_cycle(self):
        """The request is complete once the request, its data and its response
        room are all at the port."""
        cycles = [self.issue_cycle]
        if self.data_done_cycle is not None:
            cycles.append(self.data_done_cycle)
        if self.reserve_cycle is not None:
            cycles.append(self.reserve_cycle)
        return max(cycles)

    def admitted_before_crossing(self):
        """The port decides a crossing in the cycle after the answer, and a
        write-back that left its admission queue by then is admitted. Its
        request credit comes back one cycle after it leaves."""
        return self.admit_credit_cycle is not None and self.crossing_cycle is not None \
            and self.admit_credit_cycle <= self.crossing_cycle + 2

    @property
    def latency(self):
        return self.end_cycle - self.complete_cycle

    async def wait(self):
        await self.finished.wait()
        return self


@dataclass
class SnoopPlan:
    """How a cluster answers one snoop: after delay cycles, late on purpose
    (breaking the contract), with a write-back of the line sent first, or
    keeping its state until it answers, as a stalled cluster does. With
    exact set, the response and the first data beat go out at the delay
    itself, so a delay of 21 puts the last beat on the contract's edge.
    With data_delay set, the answer is placed: the response goes out
    exactly delay cycles after the snoop and the first data beat exactly
    data_delay cycles after it, and other answers move around them."""
    delay: int
    late: bool = False
    write_back_first: bool = False
    hold_state: bool = False
    exact: bool = False
    data_delay: int = None


@dataclass
class Snoop:
    cycle: int
    opcode: Snp
    snoop_id: int
    line: int
    state_before: State
    answer: SnoopAnswer = None
    response_cycle: int = None
    last_beat_cycle: int = None
    late_on_purpose: bool = False


@dataclass
class Transfer:
    kind: DatKind
    ident: int
    data: bytes
    earliest: int
    deadline: int
    snoop: Snoop = None
    txn: Txn = None
    next_beat: int = 0
    pause_after_beat: int = None
    resume_cycle: int = None


@dataclass
class ResponseItem:
    kind: RspKind
    ident: int
    earliest: int
    deadline: int
    state: State = State.I
    data: bool = False
    pass_dirty: bool = False
    snoop: Snoop = None
    txn: Txn = None
    deferred: bool = False


class Pins:
    """Flat testbench signals of one cluster, written only when they change."""

    def __init__(self, dut, index):
        self.dut = dut
        self.prefix = f"c{index}_"
        self.handles = {}
        self.last = {}

    def handle(self, name):
        if name not in self.handles:
            self.handles[name] = getattr(self.dut, self.prefix + name)
        return self.handles[name]

    def read(self, name):
        return int(self.handle(name).value)

    def write(self, name, value):
        if self.last.get(name) != value:
            self.handle(name).value = value
            self.last[name] = value


class ClusterAgent:
    def __init__(self, env, index, seed, slow_credits=False, response_credits=HOME_CREDIT_LIMIT,
                 data_credits=HOME_CREDIT_LIMIT, snoop_delay=(1, 14), compack_delay=(1, COMPACK_CONTRACT)):
        self.manual_credits = False
        self.grant_from = 0
        self.env = env
        self.index = index
        self.name = f"cluster{index}"
        self.rng = random.Random(seed)
        self.pins = Pins(env.dut, index)
        self.cache = ClusterCache(rng=random.Random(seed + 1))
        self.slow_credits = slow_credits
        self.response_credits = response_credits
        self.data_credits = data_credits
        self.snoop_delay = snoop_delay
        self.compack_delay = compack_delay
        self.snoop_hooks = []
        self.measured = []
        self.compack_hook = None
        self.response_hook = None
        self.stores = 0
        self.latencies = {}
        self.reset_state()

    # State

    def reset_state(self):
        self.cache.reset()
        self.request_credits = 0
        self.initial_request_credits = REQUEST_CREDITS
        self.awaiting_admission = []
        self.write_credits = 0
        self.home_response_held = 0
        self.home_data_held = 0
        self.response_grants_owed = [0] * self.response_credits
        self.data_grants_owed = [0] * self.data_credits
        self.queue = []
        self.outstanding = {}
        self.sent_order = []
        self.busy = {}
        self.writes_pending = {}
        self.response_items = []
        self.held_responses = []
        self.transfers = []
        self.current_transfer = None
        self.compack_wait = {}
        self.snoops_open = {}
        self.lost_late = {}
        self.snoop_log = []
        self.free_ids = list(range(TXN_ID_COUNT))
        self.request_cycle = None
        self.history = []
        self.request_credit_cycles = []
        self.write_credit_cycles = []

    def on_reset(self):
        """The cluster is reset with the home: every line and credit is gone."""
        for txn in list(self.outstanding.values()) + self.queue:
            txn.reset = True
            txn.answered.set()
            txn.finished.set()
        lines = list(self.cache.lines)
        self.reset_state()
        for line in lines:
            self.env.state_changed(self.index, line)

    def state(self, line):
        return self.cache.state(line)

    def data(self, line):
        return self.cache.data(line)

    def line_busy(self, line):
        return line in self.busy

    def idle(self):
        return not self.busy and not self.queue and not self.outstanding and not self.current_transfer \
            and not self.transfers and not self.response_items

    def fail(self, message):
        self.env.fail(f"{self.name}: {message}")

    # Requests from the tests

    def request(self, opcode, line, data=None, store=None):
        """Queue a request. data is the line a write-back carries, store a line
        written as soon as a unique grant arrives."""
        opcode = Req(opcode)
        if line in self.busy:
            raise ProtocolError(f"{self.name}: second request to line {line:#x} in flight")
        if opcode == Req.MAKE_UNIQUE and self.cache.state(line) not in (State.I, State.SC):
            raise ProtocolError(f"{self.name}: MakeUnique of {line:#x} from {self.cache.state(line).name}")
        txn = Txn(opcode, line, data=data, store=store, queued_cycle=self.env.cycle)
        self.busy[line] = txn
        self.queue.append(txn)
        return txn

    async def run_request(self, opcode, line, data=None, store=None):
        txn = self.request(opcode, line, data=data, store=store)
        await txn.finished.wait()
        return txn

    async def read_shared(self, line):
        return await self.run_request(Req.READ_SHARED, line)

    async def read_unique(self, line, store=None):
        return await self.run_request(Req.READ_UNIQUE, line, store=store)

    async def clean_unique(self, line, store=None):
        return await self.run_request(Req.CLEAN_UNIQUE, line, store=store)

    async def make_unique(self, line, store=None):
        return await self.run_request(Req.MAKE_UNIQUE, line, store=store)

    async def write_back(self, line):
        return await self.run_request(Req.WRITE_BACK_FULL, line)

    async def write_clean(self, line):
        return await self.run_request(Req.WRITE_CLEAN_FULL, line)

    async def evict(self, line):
        return await self.run_request(Req.EVICT, line)

    def store(self, line, data):
        """A silent store to a line held unique."""
        self.cache.store(line, data)
        self.stores += 1
        self.env.cluster_stored(self.index, line, data)
        self.env.state_changed(self.index, line)

    def silent_evict(self, line):
        state = self.cache.state(line)
        if state not in (State.SC, State.UC, State.UCE):
            raise ProtocolError(f"{self.name}: silent eviction of {line:#x} in {state.name}")
        pending = self.busy.get(line)
        if pending is not None and pending.opcode == Req.CLEAN_UNIQUE:
            raise ProtocolError(f"{self.name}: silent eviction of {line:#x} with its CleanUnique in flight")
        self.cache.drop(line)
        self.env.cluster_dropped(self.index, line)
        self.env.state_changed(self.index, line)

    def make_room(self, line, exclude=()):
        """Free a way for line: drop a clean victim silently, or queue a
        write-back of a dirty one."""
        if not self.cache.needs_victim(line):
            return None
        victim = self.cache.choose_victim(line, exclude=set(self.busy) | set(exclude))
        if victim is None:
            return None
        if self.cache.state(victim) in (State.UD, State.SD):
            return self.request(Req.WRITE_BACK_FULL, victim)
        self.silent_evict(victim)
        return None

    # Cycle loop, called at the falling edge

    def cycle(self, cycle, activity):
        if self.held_responses:
            self.apply_held_responses(cycle)
        if activity:
            self.sample(cycle, activity)
        self.drive(cycle)

    def drive_idle(self):
        for name in ("req_valid", "rsp_valid", "dat_valid", "home_rsp_credit", "home_dat_credit"):
            self.pins.write(name, 0)

    def sample(self, cycle, activity):
        pins = self.pins
        if activity & 1:
            # After the first four, each request credit marks the oldest
            # request leaving the admission queue
            if self.initial_request_credits:
                self.initial_request_credits -= 1
            elif self.awaiting_admission:
                self.awaiting_admission.pop(0).admit_credit_cycle = cycle
            self.request_credits += 1
            self.request_credit_cycles.append(cycle)
            if self.request_credits > REQUEST_CREDITS:
                self.fail(f"holds {self.request_credits} request credits, more than the port's {REQUEST_CREDITS}")
        if activity & 2:
            self.write_credits += 1
            self.write_credit_cycles.append(cycle)
            if self.write_credits > WRITE_CREDITS:
                self.fail(f"holds {self.write_credits} write-back credits, more than the port's {WRITE_CREDITS}")
        if activity & 4:
            self.take_snoop(cycle, Snp(pins.read("snp_opcode")), pins.read("snp_id"), pins.read("snp_line"))
        if activity & 8:
            self.take_response(cycle, pins.read("home_rsp_txn_id"), State(pins.read("home_rsp_state")),
                               Err(pins.read("home_rsp_err")))
        if activity & 16:
            self.take_data(cycle, pins.read("home_dat_txn_id"), State(pins.read("home_dat_state")),
                           Err(pins.read("home_dat_err")), pins.read("home_dat_beat"),
                           pins.read("home_dat_data"))

    # Snoops

    def take_snoop(self, cycle, opcode, snoop_id, line):
        if snoop_id in self.snoops_open:
            self.fail(f"snoop id {snoop_id} reused before it was answered")
        waiting = self.compack_wait.get(line)
        if waiting is not None and not (waiting.late_compack and cycle > waiting.end_cycle + COMPACK_CONTRACT):
            self.fail(f"snoop of line {line:#x} before the CompAck of its response")
        snoop = Snoop(cycle, opcode, snoop_id, line, self.cache.state(line))
        self.snoops_open[snoop_id] = snoop
        self.snoop_log.append(snoop)
        self.env.snoop_seen(self.index, snoop)

        plan = SnoopPlan(delay=self.rng.randint(*self.snoop_delay))
        for hook in self.snoop_hooks:
            result = hook(self, snoop)
            if result is not None:
                plan = result
                break
        deadline = cycle + SNOOP_CONTRACT - 1
        if plan.exact:
            deadline = cycle + SNOOP_CONTRACT
        if plan.late:
            snoop.late_on_purpose = True
            deadline = cycle + plan.delay + 8

        queued = self.busy.get(line)
        if plan.write_back_first:
            # The write-back leaves in this very cycle, so it crosses the snoop
            # on the wires and the snoop is answered without data.
            if queued is None:
                queued = self.request(Req.WRITE_BACK_FULL, line)
            if queued not in self.queue or not self.send_request(cycle, queued):
                self.fail(f"could not send the write-back of {line:#x} with the snoop")
        elif queued in self.queue and queued.opcode == Req.WRITE_BACK_FULL:
            # A victim write-back not yet sent is dropped and the snoop is
            # answered from the cache.
            self.cancel_queued(queued)

        if plan.hold_state:
            self.response_items.append(ResponseItem(RspKind.SNOOP, snoop_id, cycle + plan.delay, deadline,
                                                    snoop=snoop, deferred=True))
            return

        write_pending = line in self.writes_pending
        snoop.answer = self.cache.snoop(line, opcode, write_pending)
        self.env.snoop_answered(self.index, snoop)
        self.env.state_changed(self.index, line)
        if write_pending:
            pending = self.writes_pending[line]
            for transfer in self.transfers:
                if transfer.txn is pending:
                    transfer.deadline = min(transfer.deadline, cycle + SNOOP_CONTRACT - 4)

        earliest = cycle + plan.delay
        answer = snoop.answer
        placed = plan.data_delay is not None
        self.response_items.append(ResponseItem(
            RspKind.SNOOP, snoop_id, earliest, earliest if placed else deadline, state=answer.state,
            data=answer.data is not None, pass_dirty=answer.pass_dirty, snoop=snoop))
        if answer.data is not None:
            if placed:
                start = cycle + plan.data_delay
            elif plan.exact:
                start = earliest
            else:
                start = self.clear_of_fixed(max(cycle + 1, earliest + self.rng.randint(-1, 1)), cycle)
            self.transfers.append(Transfer(DatKind.SNOOP, snoop_id, answer.data, start,
                                           start if placed else deadline - 3, snoop=snoop))

    def move_answer(self, snoop, at, window=8):
        """Move a held snoop answer and its data to start in cycle at."""
        for item in self.response_items:
            if item.snoop is snoop:
                item.earliest = at
                item.deadline = at + window
        for transfer in self.transfers:
            if transfer.snoop is snoop:
                transfer.earliest = at
                transfer.deadline = at + window

    def clear_of_fixed(self, start, cycle):
        """A line started within four cycles of a transfer that must start in
        one exact cycle could not meet both deadlines, so it goes before that
        transfer where there is time, and otherwise after it."""
        for other in [self.current_transfer] + self.transfers:
            fixed = other is not None and other.earliest == other.deadline
            if fixed and abs(start - other.earliest) < BEATS_PER_LINE:
                before = other.earliest - BEATS_PER_LINE
                start = before if before > cycle else other.earliest + BEATS_PER_LINE
        return start

    def cancel_queued(self, txn):
        """A queued write-back whose line a snoop reaches first is dropped, and
        the snoop is answered from the cache."""
        self.queue.remove(txn)
        del self.busy[txn.line]
        txn.cancelled = True
        txn.answered.set()
        txn.finished.set()

    # Home responses

    def take_response(self, cycle, txn_id, state, err):
        if self.home_response_held <= 0:
            self.fail(f"response for tag {txn_id} without a response credit")
        self.home_response_held -= 1
        txn = self.outstanding.get(txn_id)
        if txn is None:
            self.fail(f"response for tag {txn_id}, which is not in flight")
        txn.response_pin_cycle = cycle
        delay = self.response_hook(self, txn, state) if self.response_hook is not None else None
        if delay:
            # A slow response path inside the cluster: the response and its
            # credit wait while snoops are still taken at once.
            self.held_responses.append([cycle + delay, txn, state, err])
            return
        self.apply_response(cycle, txn, state, err)

    def release_response(self, txn, cycle):
        for item in self.held_responses:
            if item[1] is txn:
                item[0] = min(item[0], cycle)

    def apply_held_responses(self, cycle):
        due = [item for item in self.held_responses if item[0] <= cycle]
        for item in due:
            self.held_responses.remove(item)
            _, txn, state, err = item
            self.apply_response(cycle, txn, state, err)

    def apply_response(self, cycle, txn, state, err):
        self.return_credit(self.response_grants_owed, cycle)
        if txn.opcode in DATA_REQUESTS and err == Err.OKAY:
            self.fail(f"{txn.opcode.name} of {txn.line:#x} answered without data and without error")
        txn.reserved_response = False
        if txn.reserved_data:
            txn.reserved_data = False
        txn.state, txn.err, txn.end_cycle = state, err, txn.response_pin_cycle
        if err == Err.OKAY:
            self.apply_dataless(txn, state, cycle)
        elif state != State.I:
            self.fail(f"error response for {txn.line:#x} carries state {state.name}")
        self.answer(txn, cycle)

    def apply_dataless(self, txn, state, cycle):
        line = txn.line
        held = self.cache.state(line)
        if txn.opcode == Req.CLEAN_UNIQUE:
            if state not in (State.UC, State.UD):
                self.fail(f"CleanUnique of {line:#x} granted {state.name}")
            if held not in (State.SC, State.SD) and self.lost_late.pop(line, None) is txn:
                # The home still counts the copy that a late answer gave
                # up, so the line is lost to this cluster
                return
            if held not in (State.SC, State.SD):
                self.fail(f"CleanUnique of {line:#x} answered without data although the copy was lost ({held.name})")
            self.cache.set_state(line, state)
        elif txn.opcode == Req.MAKE_UNIQUE:
            if state != State.UCE:
                self.fail(f"MakeUnique of {line:#x} granted {state.name}")
            self.cache.install(line, State.UCE, None)
        elif txn.opcode == Req.WRITE_CLEAN_FULL:
            # A superseded write-clean grants nothing and the line is gone
            # anyway. A wrong grant is coherent either way, so the test goes
            # on with the granted state and fails at its end.
            if state not in (State.UC, State.SC, State.I):
                self.fail(f"WriteCleanFull of {line:#x} answered with {state.name}")
            if state == State.I and held != State.I:
                self.env.deviation(f"{self.name}: WriteCleanFull of {line:#x} granted I while the "
                                   f"cluster holds {held.name}, expected UC or SC")
            self.cache.set_state(line, write_clean_state(held, state))
            self.writes_pending.pop(line, None)
        elif txn.opcode in (Req.WRITE_BACK_FULL, Req.EVICT) or txn.opcode in CLEAN_REQUESTS:
            if state != State.I:
                self.fail(f"{txn.opcode.name} of {line:#x} answered with state {state.name}")
            self.writes_pending.pop(line, None)
        self.env.state_changed(self.index, line)
        if txn.store is not None and self.cache.state(line) in (State.UC, State.UD, State.UCE):
            self.store(line, txn.store)

    def take_data(self, cycle, txn_id, state, err, beat, value):
        txn = self.outstanding.get(txn_id)
        if txn is None:
            self.fail(f"data beat for tag {txn_id}, which is not in flight")
        if beat == 0:
            if self.home_data_held <= 0:
                self.fail(f"read data for tag {txn_id} without a data credit")
            self.home_data_held -= 1
            txn.beats = []
        if txn.opcode not in DATA_REQUESTS and txn.opcode != Req.CLEAN_UNIQUE:
            self.fail(f"data beat for {txn.opcode.name} of {txn.line:#x}")
        if beat != len(txn.beats):
            self.fail(f"beat {beat} of {txn.line:#x} out of order")
        txn.beats.append(value)
        if beat != BEATS_PER_LINE - 1:
            return
        self.return_credit(self.data_grants_owed, cycle)
        data = b"".join(part.to_bytes(16, "little") for part in txn.beats)
        txn.data, txn.state, txn.err, txn.end_cycle, txn.with_data = data, state, err, cycle, True
        txn.reserved_response = False
        txn.reserved_data = False
        if txn.opcode == Req.READ_SHARED and state not in (State.SC, State.UC):
            self.fail(f"ReadShared of {txn.line:#x} granted {state.name}")
        if txn.opcode in (Req.READ_UNIQUE, Req.CLEAN_UNIQUE) and state not in (State.UC, State.UD):
            self.fail(f"{txn.opcode.name} of {txn.line:#x} granted {state.name}")
        if txn.opcode == Req.CLEAN_UNIQUE and self.cache.state(txn.line) != State.I:
            self.fail(f"CleanUnique of {txn.line:#x} answered with data while the copy is still held")
        self.env.read_data(self.index, txn.line, data, state)
        self.cache.install(txn.line, state, data)
        self.env.state_changed(self.index, txn.line)
        if txn.store is not None and state in (State.UC, State.UD):
            self.store(txn.line, txn.store)
        self.answer(txn, cycle)

    def answer(self, txn, cycle):
        self.env.response_seen(self.index, txn)
        if txn.opcode in COMPACK_REQUESTS:
            delay = self.rng.randint(*self.compack_delay)
            chosen = self.compack_hook(self, txn) if self.compack_hook is not None else None
            if chosen is not None:
                delay = chosen
                txn.late_compack = delay > COMPACK_CONTRACT
            if chosen is None:
                # CompAck and snoop answers share the response channel, so a
                # CompAck moves off a cycle that an answer is fixed to
                fixed = {item.earliest for item in self.response_items if item.earliest >= item.deadline}
                free = [when for when in range(cycle + 1, cycle + COMPACK_CONTRACT + 1) if when not in fixed]
                if cycle + delay in fixed and free:
                    delay = free[-1] - cycle
            self.compack_wait[txn.line] = txn
            self.response_items.append(ResponseItem(RspKind.COMPACK, txn.txn_id, cycle + delay,
                                                    cycle + COMPACK_CONTRACT, txn=txn))
        else:
            self.retire(txn)
        txn.answered.set()

    def measure(self, txn):
        """Latency at the pins: from the latest of the request being complete
        plus the port's two cycles, the end of every earlier transaction, and
        46 cycles after the end of the second most recent one."""
        earlier = [other for other in self.history if other is not txn]
        start = txn.complete_cycle + PORT_DECODE_CYCLES
        for other in earlier:
            if other.end_cycle is None:
                return None
            start = max(start, other.end_cycle)
        if len(earlier) >= 2:
            start = max(start, earlier[-2].end_cycle + RETIRE_ALLOWANCE)
        return txn.end_cycle - start

    def retire(self, txn):
        txn.pin_latency = self.measure(txn)
        if txn.pin_latency is not None:
            self.latencies.setdefault(txn.opcode, []).append(txn.pin_latency)
            self.measured.append(txn)
        self.outstanding.pop(txn.txn_id, None)
        if txn in self.sent_order:
            self.sent_order.remove(txn)
        self.free_ids.append(txn.txn_id)
        if self.busy.get(txn.line) is txn:
            del self.busy[txn.line]
        txn.finished.set()

    def set_manual_credits(self, response, data):
        """Grant exactly what the test gives from now on. Credits the home
        hands back are kept by the cluster until give_credits."""
        self.manual_credits = True
        self.response_grants_owed = [0] * response
        self.data_grants_owed = [0] * data

    def give_credits(self, response=0, data=0):
        self.response_grants_owed += [0] * response
        self.data_grants_owed += [0] * data

    def return_credit(self, owed, cycle):
        if self.manual_credits:
            return
        if self.slow_credits:
            delay = self.rng.randint(20, 90)
        else:
            delay = self.rng.randint(1, 3)
        owed.append(cycle + delay)

    # Driving

    def drive(self, cycle):
        pins = self.pins
        self.grant_credits(cycle)
        self.reserve(cycle)

        self.send_request(cycle)
        if self.request_cycle != cycle:
            pins.write("req_valid", 0)

        item = self.pick(self.response_items, cycle)
        if item is None:
            pins.write("rsp_valid", 0)
        else:
            self.send_response(item, cycle)

        self.send_beat(cycle)

    def grant_credits(self, cycle):
        if cycle < self.grant_from:
            self.pins.write("home_rsp_credit", 0)
            self.pins.write("home_dat_credit", 0)
            return
        due = [when for when in self.response_grants_owed if when <= cycle]
        if due:
            self.response_grants_owed.remove(min(due))
            self.home_response_held += 1
            self.pins.write("home_rsp_credit", 1)
        else:
            self.pins.write("home_rsp_credit", 0)
        due = [when for when in self.data_grants_owed if when <= cycle]
        if due:
            self.data_grants_owed.remove(min(due))
            self.home_data_held += 1
            self.pins.write("home_dat_credit", 1)
        else:
            self.pins.write("home_dat_credit", 0)

    def reserve(self, cycle):
        """Track when the home has the response room of each request, taking
        requests in the order they were sent."""
        free_response = self.home_response_held - sum(1 for txn in self.sent_order if txn.reserved_response)
        free_data = self.home_data_held - sum(1 for txn in self.sent_order if txn.reserved_data)
        for txn in self.sent_order:
            if txn.reserve_cycle is not None:
                continue
            need_data = txn.opcode in RESERVE_RESPONSE_AND_DATA
            if free_response < 1 or (need_data and free_data < 1):
                break
            free_response -= 1
            txn.reserved_response = True
            if need_data:
                free_data -= 1
                txn.reserved_data = True
            txn.reserve_cycle = cycle

    def send_request(self, cycle, txn=None):
        """Send the head of the queue, or txn, unless a request already went
        out in this cycle."""
        if self.request_cycle == cycle or not self.queue or self.request_credits == 0:
            return False
        txn = txn or self.queue[0]
        writes = txn.opcode in WRITE_REQUESTS
        if writes and self.write_credits == 0:
            return False
        if writes and self.cache.state(txn.line) not in (State.UD, State.SD):
            # a snoop took the dirty line while the request waited
            self.queue.remove(txn)
            self.cancel_txn(txn)
            return False
        self.queue.remove(txn)
        self.request_credits -= 1
        self.request_cycle = cycle
        txn.txn_id = self.free_ids.pop(0)
        txn.issue_cycle = cycle
        self.outstanding[txn.txn_id] = txn
        self.sent_order.append(txn)
        self.awaiting_admission.append(txn)
        self.history.append(txn)
        del self.history[:-HISTORY]
        line = txn.line
        if writes:
            self.write_credits -= 1
            txn.data = self.cache.data(line)
            if txn.data is None or self.cache.state(line) not in (State.UD, State.SD):
                self.fail(f"{txn.opcode.name} of {line:#x} from {self.cache.state(line).name}")
            if txn.opcode == Req.WRITE_BACK_FULL:
                self.cache.drop(line)
            else:
                self.cache.set_state(line, State.UC if self.cache.state(line) == State.UD else State.SC)
            self.writes_pending[line] = txn
            self.transfers.append(Transfer(DatKind.WRITE, txn.txn_id, txn.data, cycle,
                                           cycle + 10_000, txn=txn, pause_after_beat=txn.pause_after_beat))
        elif txn.opcode == Req.EVICT:
            self.cache.drop(line)
        self.env.request_sent(self.index, txn)
        self.env.state_changed(self.index, line)
        pins = self.pins
        pins.write("req_valid", 1)
        pins.write("req_opcode", int(txn.opcode))
        pins.write("req_txn_id", txn.txn_id)
        pins.write("req_line", line)
        return True

    def resume_write_data(self, txn, cycle):
        """Let a write-back paused after pause_after_beat send its other beats
        from cycle on."""
        for transfer in [self.current_transfer] + self.transfers:
            if transfer is not None and transfer.txn is txn:
                transfer.resume_cycle = cycle
                return
        self.fail(f"no paused write data for {txn.opcode.name} of {txn.line:#x}")

    def cancel_txn(self, txn):
        del self.busy[txn.line]
        txn.cancelled = True
        txn.answered.set()
        txn.finished.set()

    @staticmethod
    def pick(items, cycle):
        ready = [item for item in items if item.earliest <= cycle]
        if not ready:
            return None
        # An item already past its deadline is late on purpose, so it must
        # not push an answer that is still in time past its own deadline
        return min(ready, key=lambda item: (item.deadline < cycle, item.deadline))

    def answer_deferred(self, item, cycle):
        """A stalled cluster takes the snoop only now, so its state and data
        are those at the answer."""
        snoop = item.snoop
        held = self.cache.state(snoop.line)
        snoop.answer = self.cache.snoop(snoop.line, snoop.opcode, snoop.line in self.writes_pending)
        pending = self.busy.get(snoop.line)
        if held != State.I and snoop.answer.state == State.I and pending is not None \
                and pending.opcode == Req.CLEAN_UNIQUE:
            self.lost_late[snoop.line] = pending
        self.env.snoop_answered(self.index, snoop)
        self.env.state_changed(self.index, snoop.line)
        answer = snoop.answer
        self.pins.write("rsp_state", int(answer.state))
        self.pins.write("rsp_data", int(answer.data is not None))
        self.pins.write("rsp_pass_dirty", int(answer.pass_dirty))
        if answer.data is not None:
            self.transfers.append(Transfer(DatKind.SNOOP, snoop.snoop_id, answer.data, cycle + 1,
                                           cycle + 1, snoop=snoop))

    def send_response(self, item, cycle):
        self.response_items.remove(item)
        if cycle > item.deadline and item.kind == RspKind.COMPACK and not item.txn.late_compack:
            self.fail(f"CompAck for tag {item.ident} sent late by the testbench")
        pins = self.pins
        pins.write("rsp_valid", 1)
        pins.write("rsp_kind", int(item.kind))
        pins.write("rsp_id", item.ident)
        pins.write("rsp_state", int(item.state))
        pins.write("rsp_data", int(item.data))
        pins.write("rsp_pass_dirty", int(item.pass_dirty))
        if item.kind == RspKind.COMPACK:
            txn = item.txn
            txn.compack_cycle = cycle
            if self.compack_wait.get(txn.line) is txn:
                del self.compack_wait[txn.line]
            self.retire(txn)
        else:
            snoop = item.snoop
            snoop.response_cycle = cycle
            if item.deferred:
                self.answer_deferred(item, cycle)
            crossed = self.writes_pending.get(snoop.line)
            if crossed is not None and snoop.opcode != Snp.SHARED and snoop.answer.data is None \
                    and crossed.crossing_cycle is None:
                crossed.crossing_cycle = cycle
            self.close_snoop(snoop)

    def close_snoop(self, snoop):
        done = snoop.response_cycle is not None and (snoop.answer.data is None or snoop.last_beat_cycle is not None)
        if not done:
            return
        self.snoops_open.pop(snoop.snoop_id, None)
        last = max(snoop.response_cycle, snoop.last_beat_cycle or 0)
        if last > snoop.cycle + SNOOP_CONTRACT and not snoop.late_on_purpose:
            self.fail(f"testbench answered snoop {snoop.snoop_id} of {snoop.line:#x} after "
                      f"{last - snoop.cycle} cycles (snoop {snoop.cycle}, response {snoop.response_cycle}, "
                      f"last beat {snoop.last_beat_cycle})")

    def send_beat(self, cycle):
        pins = self.pins
        transfer = self.current_transfer
        if transfer is None:
            ready = [item for item in self.transfers if item.earliest <= cycle]
            transfer = min(ready, key=lambda item: item.deadline) if ready else None
            # Four beats hold the channel, so wait rather than push a more
            # urgent transfer that is not ready yet past its deadline.
            if transfer is not None and any(other.deadline < cycle + BEATS_PER_LINE for other in self.transfers
                                            if other is not transfer and other.earliest > cycle):
                transfer = None
            if transfer is None:
                pins.write("dat_valid", 0)
                return
            self.transfers.remove(transfer)
            self.current_transfer = transfer
        beat = transfer.next_beat
        if transfer.pause_after_beat is not None and beat > transfer.pause_after_beat and \
                (transfer.resume_cycle is None or cycle < transfer.resume_cycle):
            # idle cycles inside the transfer, which keeps the channel
            pins.write("dat_valid", 0)
            return
        pins.write("dat_valid", 1)
        pins.write("dat_kind", int(transfer.kind))
        pins.write("dat_id", transfer.ident)
        pins.write("dat_beat", beat)
        pins.write("dat_data", int.from_bytes(transfer.data[16 * beat:16 * beat + 16], "little"))
        transfer.next_beat += 1
        if transfer.next_beat < BEATS_PER_LINE:
            return
        self.current_transfer = None
        if transfer.snoop is not None:
            transfer.snoop.last_beat_cycle = cycle
            self.close_snoop(transfer.snoop)
        if transfer.txn is not None:
            transfer.txn.data_done_cycle = cycle
