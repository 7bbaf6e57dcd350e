import dataclasses

from cocotb.triggers import Timer

from .config import (CLOCK_PERIOD_PS, OPC_GET_FEATURES, OPC_SET_FEATURES, REG_MSIX_PBA, ST_SUCCESS, ST_UNWRITTEN,
                     status_name)
from .env import SESSION, SmTest
from .ticker import cycle_now

FID_INTERRUPT_COALESCING = 0x08
FID_INTERRUPT_VECTOR_CONFIG = 0x09
COALESCING_TICK = 57_500            # cycles of one 100 us time unit at 575 MHz
MESSAGE_LATENCY = 48                # cycles from the event that owes a message to its AW handshake
SET_SAVE = 1 << 31
DISABLE_SLACK = 100                 # cycles of the CC read and write behind a disable
TICK_SLACK = 16                     # cycles between rst_n rising and the tick counter starting
MASK_WINDOW = 100                   # cycles before a mask is set in which an owed message may still be written


@dataclasses.dataclass
class Event:
    cycle: int
    rank: int                       # order of events in one cycle
    kind: str
    vector: int = None
    value: object = None


@dataclasses.dataclass
class VectorState:
    count: int = 0
    first: int = None
    timer: int = 0                  # aggregation time taken when the count left 0
    pending: bool = False
    masked: bool = False
    owed: tuple = ()                # (cycle of the event, deadline) of each message still owed
    phase: frozenset = None         # tick phases that the timer messages so far allow
    late: int = 0                   # owed messages that a mask found inside MASK_WINDOW and may still be written
    timer_messages: int = 0

    def key(self):
        return (self.count, self.first, self.timer, self.pending, self.masked, len(self.owed), self.phase, self.late)

    def merge(self, other):
        """Take the looser deadline of each owed message, so the merged outcome allows what either did."""
        owed = tuple(max(mine, theirs, key=lambda entry: entry[1]) for mine, theirs in zip(self.owed, other.owed))
        return dataclasses.replace(self, owed=owed)


class InterruptModel:
    """Per-vector coalescing, mask and pending bit, replayed over recorded events.

    Acknowledged CQE writes, feature changes and mask writes drive the
    model. Each message seen on the host port must be owed by it, either at
    once (a threshold reached, coalescing off, an unmask with the pending
    bit set) or by the aggregation time, and every owed message must come
    within MESSAGE_LATENCY cycles of the one before. Every completion is
    counted, and owed messages are never merged, so message counts are
    exact. The only free outcomes are the tick phase and a message owed
    within MASK_WINDOW cycles before its vector is masked, which may be
    written or set the pending bit; the model follows both until later
    events rule one out.
    """

    # Ranks: a message and an acknowledgement in one cycle are never linked.
    RANK = {"message": 0, "config": 1, "cd": 1, "disable": 1, "mask": 2, "function": 2, "ack": 3}
    MAX_OUTCOMES = 256

    def __init__(self, vectors, latency=MESSAGE_LATENCY, reset_release=None):
        self.vectors = vectors
        self.latency = latency
        self.start_phase = None
        if reset_release is not None:
            # The tick counter runs from rst_n.
            self.start_phase = frozenset((reset_release + offset) % COALESCING_TICK
                                         for offset in range(-TICK_SLACK, TICK_SLACK + 1))
        self.errors = []
        self.worst_delay = 0          # longest wait of a message owed at once
        self.truncated = False

    def replay(self, events, now):
        """Return, per vector, the outcomes that every event so far allows."""
        self.errors = []
        self.worst_delay = 0
        self.truncated = False
        outcomes = {vector: [VectorState(phase=self.start_phase)] for vector in range(self.vectors)}
        threshold, time = 0, 0
        disabled = {0}
        vector_masks = set()
        function_mask = False
        for event in sorted(events, key=lambda item: (item.cycle, item.rank)):
            for vector in outcomes:
                outcomes[vector] = self._step(vector, outcomes[vector], self._expire, event.cycle)
            if event.kind == "config":
                threshold, time = event.value
            elif event.kind == "cd":
                if event.vector != 0:
                    (disabled.add if event.value else disabled.discard)(event.vector)
            elif event.kind == "disable":
                # Every count is signalled at once, and the features are back at their defaults.
                threshold, time = 0, 0
                disabled = {0}
                for vector in outcomes:
                    outcomes[vector] = self._step(vector, outcomes[vector], self._flush, event.cycle + event.value)
            elif event.kind in ("mask", "function"):
                # A vector is masked by its own bit or by the function mask.
                if event.kind == "mask":
                    (vector_masks.add if event.value else vector_masks.discard)(event.vector)
                else:
                    function_mask = bool(event.value)
                for vector in outcomes:
                    outcomes[vector] = self._step(vector, outcomes[vector], self._mask, event.cycle,
                                                  function_mask or vector in vector_masks)
            elif event.kind == "ack":
                coalesced = event.vector not in disabled and time != 0
                outcomes[event.vector] = self._step(event.vector, outcomes[event.vector], self._ack, event.cycle,
                                                    coalesced, threshold, time)
            elif event.kind == "message":
                outcomes[event.vector] = self._step(event.vector, outcomes[event.vector], self._message,
                                                    event.cycle)
        for vector in outcomes:
            outcomes[vector] = self._step(vector, outcomes[vector], self._expire, now)
        self._check_phase(outcomes)
        return outcomes

    def _step(self, vector, states, action, *arguments):
        """Apply one event to every outcome, keep those without an error, and record an error when none is left."""
        results = []
        for state in states:
            results += action(dataclasses.replace(state), *arguments)
        good = [state for state, error in results if error is None]
        if not good:
            self.errors.append(f"vector {vector}: {results[0][1]}")
            good = [state for state, _ in results]
        unique = {}
        for state in good:
            key = state.key()
            unique[key] = unique[key].merge(state) if key in unique else state
        if len(unique) > self.MAX_OUTCOMES:
            self.truncated = True
        return list(unique.values())[:self.MAX_OUTCOMES]

    # EVENTS
    def _owe(self, state, cycle):
        state.count = 0
        state.first = None
        if state.masked:
            state.pending = True
        else:
            state.owed = state.owed + ((cycle, cycle + self.latency * (1 + len(state.owed))),)

    def _ack(self, state, cycle, coalesced, threshold, time):
        if not coalesced:
            self._owe(state, cycle)
        else:
            state.count += 1
            if state.count == 1:
                state.first = cycle
                state.timer = time
            if state.count >= threshold + 1:
                self._owe(state, cycle)
        return [(state, None)]

    def _flush(self, state, cycle):
        if state.count:
            self._owe(state, cycle)
        return [(state, None)]

    def _mask(self, state, cycle, masked):
        was_masked, state.masked = state.masked, masked
        if masked == was_masked:
            return [(state, None)]
        if masked and not was_masked and state.owed:
            # Owed messages set the pending bit. One owed just before the mask may still be written.
            late = sum(1 for origin, _ in state.owed if origin >= cycle - MASK_WINDOW)
            pended = dataclasses.replace(state, owed=(), pending=True, late=0)
            if not late:
                return [(pended, None)]
            kept = dataclasses.replace(state, owed=state.owed[-late:], pending=True, late=late)
            return [(pended, None), (kept, None)]
        if not masked and state.pending:
            state.pending = False
            state.late = 0
            state.owed = state.owed + ((cycle, cycle + self.latency * (1 + len(state.owed))),)
        return [(state, None)]

    @staticmethod
    def _timer_window(state):
        """Earliest and latest cycle of the tick that ends the aggregation time, for the phases still possible."""
        if state.phase is None:
            return (state.first + (state.timer - 1) * COALESCING_TICK + 1,
                    state.first + state.timer * COALESCING_TICK)
        ticks = [state.first + ((phase - state.first - 1) % COALESCING_TICK) + 1
                 + (state.timer - 1) * COALESCING_TICK for phase in state.phase]
        return min(ticks), max(ticks)

    def _expire(self, state, cycle):
        error = None
        if state.owed and state.owed[0][1] < cycle:
            (origin, deadline), state.owed = state.owed[0], state.owed[1:]
            if state.masked and state.late:
                state.late -= 1
            else:
                error = f"no MSI-X message by cycle {deadline} for the event of cycle {origin}"
        if not state.count:
            return [(state, error)]
        earliest, latest = self._timer_window(state)
        if not state.masked:
            if cycle > latest + self.latency:
                error = error or (f"{state.count} completions from cycle {state.first} not signalled by cycle "
                                  f"{latest + self.latency} (aggregation time {state.timer})")
                state.count = 0
                state.first = None
            return [(state, error)]
        if cycle <= earliest:
            return [(state, error)]

        # The tick set the pending bit instead of sending, or may have.
        fired = dataclasses.replace(state, count=0, first=None, pending=True)
        if cycle > latest + self.latency:
            return [(fired, error)]
        return [(fired, error), (state, error)]

    def _message(self, state, cycle):
        if state.masked and state.owed and state.late:
            state.owed = state.owed[1:]
            state.late -= 1
            return [(state, None)]
        if state.masked:
            return [(state, f"MSI-X message at cycle {cycle} while the vector is masked")]
        if state.owed:
            (origin, _), state.owed = state.owed[0], state.owed[1:]
            self.worst_delay = max(self.worst_delay, cycle - origin)
            return [(state, None)]
        if state.count:
            earliest, latest = self._timer_window(state)
            if not earliest < cycle <= latest + self.latency:
                return [(state, f"message at cycle {cycle} for {state.count} completions from cycle {state.first}, "
                                f"outside the aggregation time window [{earliest + 1}, {latest + self.latency}]")]
            # The tick runs free, so every timer message must agree on its phase.
            phases = frozenset(tick % COALESCING_TICK for tick in range(max(earliest, cycle - self.latency),
                                                                         min(latest, cycle - 1) + 1))
            state.phase = phases if state.phase is None else state.phase & phases
            state.timer_messages += 1
            state.count = 0
            state.first = None
            if not state.phase:
                return [(state, f"timer message at cycle {cycle} fits no tick phase of rst_n and the earlier timer "
                                f"messages (ticks every {COALESCING_TICK} cycles)")]
            return [(state, None)]
        return [(state, f"MSI-X message at cycle {cycle} that no completion owes")]

    def _check_phase(self, outcomes):
        phase = self.start_phase
        for states in outcomes.values():
            allowed = [state.phase for state in states if state.phase is not None]
            if not allowed or any(state.phase is None for state in states):
                continue
            union = frozenset().union(*allowed)
            phase = union if phase is None else phase & union
        if phase is not None and not phase:
            self.errors.append(f"the timer messages of different vectors fit no common tick phase (ticks every "
                               f"{COALESCING_TICK} cycles)")


class InterruptMonitor:
    """Records CQE acknowledgements, MSI-X messages, features and masks, and checks them against the model."""

    def __init__(self, env, latency=MESSAGE_LATENCY):
        self.env = env
        self.host = env.host
        self.start = cycle_now()
        self.vectors = env.build.io_queues + 1
        self.model = InterruptModel(self.vectors, latency, SESSION.get("reset_release"))
        self.queues = {}
        self.ack_marks = {}
        self.message_mark = len(self.host.msi_messages)
        self.events = []
        self.states = None
        self.track()

    # RECORDING
    def track(self):
        """Follow every CQ the host has now, from the acknowledgements it has not yet seen."""
        for cq in self.host.cqs.values():
            key = id(cq)
            if key not in self.queues:
                self.queues[key] = cq
                self.ack_marks[key] = sum(1 for cycle in cq.ack_cycles if cycle < self.start)

    def _add(self, kind, vector=None, value=None, cycle=None):
        cycle = cycle_now() if cycle is None else cycle
        self.events.append(Event(cycle, InterruptModel.RANK.get(kind, 1), kind, vector, value))

    async def disable(self):
        """Clear CC.EN and wait for CSTS.RDY to fall."""
        # The event is taken before the register access, so the messages of
        # the counts flushed by the clear get the access time as slack.
        self._add("disable", value=DISABLE_SLACK)
        return await self.host.disable()

    def timeline(self):
        self.track()
        events = list(self.events)
        for key, cq in self.queues.items():
            if not cq.interrupts:
                continue
            for cycle in cq.ack_cycles[self.ack_marks[key]:]:
                events.append(Event(cycle, InterruptModel.RANK["ack"], "ack", cq.vector))
        for vector, accept, _ in self.host.msi_messages[self.message_mark:]:
            events.append(Event(accept, InterruptModel.RANK["message"], "message", vector))
        return events

    # FEATURES
    async def set_coalescing(self, threshold, time, save=False):
        value = (threshold & 0xFF) | ((time & 0xFF) << 8)
        command = await self.host.admin(OPC_SET_FEATURES, {10: FID_INTERRUPT_COALESCING | (SET_SAVE if save else 0),
                                                           11: value})
        if command.status == 0:
            self._add("config", value=(threshold & 0xFF, time & 0xFF), cycle=command.complete_cycle)
        return command

    async def set_vector(self, vector, disable, save=False):
        value = (vector & 0xFFFF) | (int(disable) << 16)
        command = await self.host.admin(OPC_SET_FEATURES,
                                        {10: FID_INTERRUPT_VECTOR_CONFIG | (SET_SAVE if save else 0), 11: value})
        if command.status == 0:
            self._add("cd", vector, bool(disable), cycle=command.complete_cycle)
        return command

    async def get_feature(self, fid, select=0, vector=0):
        command = await self.host.admin(OPC_GET_FEATURES, {10: fid | (select << 8), 11: vector & 0xFFFF})
        return command

    async def mask(self, vector, masked=True):
        # The model takes the change when the write response is back, so a
        # test keeps completions and timer expiries of the vector away from it.
        await self.host.mask(vector, masked)
        self._add("mask", vector, masked)

    async def function_mask(self, masked=True):
        """Drive the endpoint's function mask, which takes effect two cycles later."""
        self.env.tb.msix_function_mask.value = int(masked)
        if masked:
            self.host.masked_ever.update(range(self.vectors))
        await cycles(2)
        self._add("function", value=masked)

    # CHECKS
    def check(self):
        """Replay everything recorded so far and fail on the first difference."""
        now = cycle_now()
        self.states = self.model.replay(self.timeline(), now)
        if self.model.errors:
            self.env.fail("; ".join(self.model.errors[:4]))
        if self.model.truncated:
            self.env.fail(f"test setup: more than {self.model.MAX_OUTCOMES} outcomes of messages owed at a mask")
        return self.states

    def messages(self, vector, since=None):
        since = self.start if since is None else since
        return [accept for number, accept, _ in self.host.msi_messages[self.message_mark:]
                if number == vector and accept >= since]

    def acks(self, vector, since=None):
        since = self.start if since is None else since
        self.track()
        return sorted(cycle for key, cq in self.queues.items() if cq.interrupts and cq.vector == vector
                      for cycle in cq.ack_cycles[self.ack_marks[key]:] if cycle >= since)

    def expect_count(self, vector, expected, since=None, what=""):
        seen = len(self.messages(vector, since))
        if seen != expected:
            acks = len(self.acks(vector, since))
            self.env.fail(f"vector {vector}: {seen} MSI-X messages for {acks} completions{' ' + what if what else ''}, "
                          f"expected {expected}")

    def settled(self, vector, field):
        """A field of the model's state of a vector, the same in every outcome the events allow."""
        values = {getattr(state, field) for state in self.check()[vector]}
        if len(values) != 1:
            self.env.fail(f"test setup: vector {vector} has {field} {sorted(values)} depending on whether a message "
                          f"owed just before a mask was written")
        return values.pop()

    def expected_pending(self):
        return sum(1 << vector for vector in range(self.vectors) if self.settled(vector, "pending"))

    async def check_pending(self, vectors=None):
        """Compare the PBA with the model's pending bits of the given vectors."""
        vectors = range(self.vectors) if vectors is None else vectors
        words = (self.vectors + 31) // 32
        seen = 0
        for word in range(words):
            seen |= (await self.env.regs.read(REG_MSIX_PBA + 4 * word)) << (32 * word)
        expected = self.expected_pending()
        mask = sum(1 << vector for vector in vectors)
        if seen & mask != expected & mask:
            self.env.fail(f"PBA reads 0x{seen & mask:x} over the vectors checked, the model expects "
                          f"0x{expected & mask:x}")

    def counted(self, vector):
        """Completions the model holds counted and not yet signalled on a vector."""
        return self.settled(vector, "count")

    def settle(self):
        """Check, then tell the host that no message is owed for what the model has accounted for."""
        for vector, states in self.check().items():
            if not any(not state.count and not state.pending and not state.owed for state in states):
                state = states[0]
                self.env.fail(f"vector {vector} ends the test with {state.count} completions counted, pending bit "
                              f"{int(state.pending)} and {len(state.owed)} messages owed")
        host = self.host
        for vector in range(self.vectors):
            acked = host.msi_credit.get(vector, 0) + sum(len(cq.ack_cycles) for cq in host.cqs.values()
                                                         if cq.interrupts and cq.vector == vector)
            sent = sum(1 for message in host.msi_messages if message[0] == vector)
            host.msi_credit[vector] = host.msi_credit.get(vector, 0) + sent - acked
            host.masked_ever.discard(vector)


async def cycles(count):
    if count > 0:
        await Timer(count * CLOCK_PERIOD_PS, unit="ps")


class IrqTest(SmTest):
    """Queues on chosen vectors, completions of reads at unwritten sectors, and the interrupt model."""

    watchdog_cycles = 3_000_000

    def unwritten_lba(self, number):
        build = self.env.build
        return build.lba(number % build.channels, (number // build.channels) % build.dies, 10 + number % 20, 0)

    async def open(self, queues, size=64, sq_size=None, **monitor_options):
        """Bring the controller up with one SQ per CQ, each CQ on the vector the map gives (None: no interrupts)."""
        env = self.env
        host = env.host
        await env.start(pairs=0)
        for vector in sorted({vector for vector in queues.values() if vector}):
            await host.program_msix(vector)
        for qid, vector in queues.items():
            command = await host.create_cq(qid, size, vector=vector or 0, interrupts=vector is not None)
            self.expect(command, ST_SUCCESS, f"create CQ {qid}")
            command = await host.create_sq(qid, sq_size or size, qid)
            self.expect(command, ST_SUCCESS, f"create SQ {qid}")
        self.serial = 0
        # Let the messages of the queue commands go out before the model starts.
        await cycles(300)
        self.monitor = InterruptMonitor(self.env, **monitor_options)
        return self.monitor

    def expect(self, command, status, what=""):
        if command.status != status:
            self.env.fail(f"{what or command}: status {status_name(command.status)}, expected {status_name(status)}")

    async def expect_feature(self, fid, value, select=0, vector=0, what=""):
        command = await self.monitor.get_feature(fid, select, vector)
        self.expect(command, ST_SUCCESS, what or f"Get Features 0x{fid:02x} SEL {select}")
        if command.completion.dw0 != value:
            self.env.fail(f"{what or f'Get Features 0x{fid:02x}'} SEL {select} IV {vector}: DW0 "
                          f"0x{command.completion.dw0:x}, expected 0x{value:x}")

    async def complete(self, sqid, count=1, gap=0):
        """Completions one after the other, each acknowledged before the next is submitted."""
        for _ in range(count):
            self.serial += 1
            command = await self.env.read([self.unwritten_lba(self.serial)], sqid=sqid)
            self.expect(command, ST_UNWRITTEN)
            await self.acknowledged(command.sqid)
            if gap:
                await cycles(gap)

    async def burst(self, sqid, count):
        """Completions of commands submitted together behind one doorbell."""
        env = self.env
        commands = []
        for _ in range(count):
            self.serial += 1
            commands.append(await env.read([self.unwritten_lba(self.serial)], sqid=sqid, ring=False, wait=False))
        await env.host.ring(sqid)
        await env.host.wait_all(commands)
        for command in commands:
            self.expect(command, ST_UNWRITTEN)
        await self.acknowledged(sqid)
        return commands

    async def acknowledged(self, sqid, limit=2000):
        # The host takes a CQE from its write data, so wait for the write
        # response before the next step counts on it.
        cq = self.env.host.cqs[self.env.host.sqs[sqid].cqid]
        start = cycle_now()
        while len(cq.ack_cycles) < cq.written:
            if cycle_now() - start > limit:
                self.env.fail(f"CQ {cq.qid}: CQE write not acknowledged in {limit} cycles")
            await cycles(4)

    async def wait_messages(self, vector, count, limit, since=None):
        """Wait until the vector has sent count messages since the given cycle, or limit cycles have passed."""
        start = cycle_now()
        while len(self.monitor.messages(vector, since)) < count and cycle_now() - start < limit:
            await cycles(min(500, max(1, limit // 20)))
        return self.monitor.messages(vector, since)

    async def after_tick(self, offset):
        """Wait until the given number of cycles after a tick of the coalescing time."""
        release = SESSION.get("reset_release")
        if release is None:
            self.env.fail("test setup: the cycle of rst_n is not known")
        await cycles((offset - (cycle_now() - release)) % COALESCING_TICK)

    async def close(self):
        """Features back to their defaults, the model settled, then the usual end checks."""
        monitor = self.monitor
        if any(event.kind == "config" for event in monitor.events):
            command = await monitor.set_coalescing(0, 0)
            self.expect(command, ST_SUCCESS, "Set Features 0x08 to the default")
        await cycles(4 * MESSAGE_LATENCY)
        monitor.settle()
        self.env.log.info("longest wait of a message owed at once: %d cycles", monitor.model.worst_delay)
        await self.env.finish()
