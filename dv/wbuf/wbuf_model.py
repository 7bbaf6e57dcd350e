import copy
import dataclasses

SECTORS_PER_WL = 12
WL_PER_CHUNK = 64
NUM_SLOTS = 8192
SAFE_DISTANCE = 3


class ModelError(AssertionError):
    pass


@dataclasses.dataclass
class Window:
    attached: bool = False
    chunk: int = 0
    empty: bool = True
    safe: int = 0      # word lines below are safe
    passed: int = 0    # word lines below have passed
    ring: dict = dataclasses.field(default_factory=dict)

    def lookup(self, chunk, sector):
        if not self.attached or self.empty or chunk != self.chunk:
            return False, None
        wl, index = divmod(sector, SECTORS_PER_WL)
        if self.safe <= wl < self.passed:
            return True, self.ring[wl][index]
        return False, None


@dataclasses.dataclass
class Slot:
    where: str = "initial"   # initial, held, live, returned
    residency: int = 0
    fill: int = 0
    readers: int = 0
    op: int = None
    zero_since: int = None
    trail: list = dataclasses.field(default_factory=list)

    def note(self, cycle, what):
        self.trail = self.trail[-9:] + [f"{cycle}:{what}"]

    @property
    def total(self):
        return self.residency + self.fill + self.readers


@dataclasses.dataclass
class Op:
    window: int
    wl: int
    slots: list
    ended: int = 0
    failed: bool = False
    reported: bool = False   # fill report seen
    done: bool = False       # done notice seen


class WbufModel:
    """Reference counts, windows and fill records as the buffer's rules define them.

    Every call carries the cycle at which the DUT accepted the stimulus or
    produced the output, and calls arrive in cycle order. Decrements are applied
    at the earliest cycle they may take effect, so a slot may never be freed
    before its count is zero here, and must be freed within `latency` cycles of it.
    """

    def __init__(self, latency, lookup_window):
        self.latency = latency
        self.lookup_window = lookup_window
        self.slots = [Slot() for _ in range(NUM_SLOTS)]
        self.windows = {}
        self.history = {}
        self.ops = {}
        self.expect_fill = {}
        self.expect_release = {}
        self.expect_done = []   # (op, cycle) in event order
        self.zero = set()
        self.next_initial = 0
        self.frees = 0
        self.hits = 0
        self.misses = 0

    # SLOTS
    def slot_offered(self, cycle, slot):
        state = self.slots[slot]
        if state.where == "initial":
            if slot != self.next_initial:
                raise ModelError(f"slot {slot} offered at start, expected {self.next_initial}")
            self.next_initial += 1
        elif state.where == "live":
            if state.total != 0:
                raise ModelError(
                    f"cycle {cycle}: slot {slot} freed while referenced "
                    f"(residency {state.residency}, fill {state.fill}, readers {state.readers})")
            if cycle - state.zero_since > self.latency:
                raise ModelError(f"cycle {cycle}: slot {slot} freed {cycle - state.zero_since} cycles late")
            state.zero_since = None
            self.zero.discard(slot)
            self.frees += 1
            state.note(cycle, "freed")
        else:
            raise ModelError(f"cycle {cycle}: slot {slot} offered while {state.where}")
        state.where = "held"

    def reserve(self, cycle, op, window, wl, index, slot):
        state = self.slots[slot]
        if state.where != "held":
            raise ModelError(f"cycle {cycle}: slot {slot} reserved while {state.where}")
        record = self.ops.setdefault(op, Op(window=window, wl=wl, slots=[None] * SECTORS_PER_WL))
        if record.wl != wl or record.window != window or record.slots[index] is not None:
            raise ModelError(f"cycle {cycle}: op {op} reserve does not fit its record")
        record.slots[index] = slot
        state.where = "live"
        state.residency = 1
        state.fill = 1
        state.readers = 0
        state.op = op
        state.note(cycle, f"reserved op {op} wl {wl}")

    def _owe_done(self, cycle, op):
        if any(owed == op for owed, _ in self.expect_done):
            raise ModelError(f"cycle {cycle}: second event for op {op} before its done notice")
        self.expect_done.append((op, cycle))

    def op_done(self, cycle, op):
        """The buffer has read the op's records for the last time; the id may be reserved again."""
        if not self.expect_done:
            raise ModelError(f"cycle {cycle}: done notice for op {op} with no event open")
        want, since = self.expect_done.pop(0)
        if op != want:
            raise ModelError(f"cycle {cycle}: done notice for op {op}, expected op {want}")
        if cycle - since > self.latency:
            raise ModelError(f"cycle {cycle}: op {op} done {cycle - since} cycles after its event")
        self.ops[op].done = True
        self._retire(op)

    def _retire(self, op):
        # The op id is free again once the buffer has read its records and its fills have ended.
        record = self.ops[op]
        if record.done and record.reported:
            del self.ops[op]

    def _drop(self, cycle, slot, part):
        state = self.slots[slot]
        if state.where != "live" or getattr(state, part) == 0:
            raise ModelError(f"cycle {cycle}: {part} drop on slot {slot} with none held")
        setattr(state, part, getattr(state, part) - 1)
        state.note(cycle, f"{part} drop")
        if state.total == 0:
            state.zero_since = cycle
            self.zero.add(slot)

    # FILLS
    def fill_end(self, cycle, slot, cancelled):
        op = self.slots[slot].op
        self._drop(cycle, slot, "fill")
        record = self.ops[op]
        record.ended += 1
        record.failed |= cancelled
        if record.ended == SECTORS_PER_WL:
            self.expect_fill[op] = (record.failed, cycle)

    def fill_reported(self, cycle, op, failed):
        if op not in self.expect_fill:
            raise ModelError(f"cycle {cycle}: fill report for op {op} before its 12 fills ended")
        want, since = self.expect_fill.pop(op)
        self.ops[op].reported = True
        self._retire(op)
        if failed != want:
            raise ModelError(f"cycle {cycle}: op {op} fill reported failed={failed}, expected {want}")
        if cycle - since > self.latency:
            raise ModelError(f"cycle {cycle}: op {op} fill reported {cycle - since} cycles late")

    # WINDOWS
    def _record(self, cycle, window):
        self.history.setdefault(window, []).append((cycle, copy.deepcopy(self.windows[window])))

    def attach(self, cycle, window, chunk):
        state = self.windows.get(window, Window())
        if state.attached and state.chunk == chunk:
            # the chunk asks for its window back
            self._release_ring(cycle, window)
            return
        if state.attached:
            raise ModelError(f"cycle {cycle}: window {window} attached twice")
        self.windows[window] = Window(attached=True, chunk=chunk)
        self._record(cycle, window)

    def program_pass(self, cycle, op, window, chunk):
        self._owe_done(cycle, op)
        record = self.ops[op]
        state = self.windows[window]
        if record.window != window:
            raise ModelError(f"cycle {cycle}: pass of op {op} on window {window}, reserved on {record.window}")
        if not state.attached or state.chunk != chunk:
            # The chunk no longer holds the window (its erase start went
            # first, or the reset of the offline chunk released it and the
            # window may serve another chunk): the word line only drops residency.
            for slot in record.slots:
                self._drop(cycle, slot, "residency")
            return
        if state.empty:
            state.empty = False
            state.safe = record.wl
            state.passed = record.wl
        if record.wl != state.passed:
            raise ModelError(f"cycle {cycle}: op {op} passes word line {record.wl}, expected {state.passed}")
        state.ring[record.wl] = list(record.slots)
        state.passed += 1
        if state.passed == WL_PER_CHUNK:
            safe = WL_PER_CHUNK
        else:
            safe = max(state.safe, state.passed - SAFE_DISTANCE)
        for wl in range(state.safe, safe):
            for slot in state.ring.pop(wl):
                self._drop(cycle, slot, "residency")
        state.safe = safe
        if state.passed == WL_PER_CHUNK:
            state.attached = False
            self.expect_release[window] = (state.chunk, cycle)
        self._record(cycle, window)

    def erase_start(self, cycle, window, chunk):
        state = self.windows.get(window, Window())
        if state.attached and state.chunk == chunk:
            self._release_ring(cycle, window)

    def _release_ring(self, cycle, window):
        state = self.windows[window]
        for wl in sorted(state.ring):
            for slot in state.ring.pop(wl):
                self._drop(cycle, slot, "residency")
        state.attached = False
        self.expect_release[window] = (state.chunk, cycle)
        self._record(cycle, window)

    def drop_op(self, cycle, op):
        self._owe_done(cycle, op)
        for slot in self.ops[op].slots:
            self._drop(cycle, slot, "residency")

    def released(self, cycle, window, chunk):
        if window not in self.expect_release:
            raise ModelError(f"cycle {cycle}: window {window} released unexpectedly")
        want, since = self.expect_release.pop(window)
        if chunk != want:
            raise ModelError(f"cycle {cycle}: window {window} released with chunk {chunk:#x}, expected {want:#x}")
        if cycle - since > self.latency:
            raise ModelError(f"cycle {cycle}: window {window} released {cycle - since} cycles late")

    # LOOKUPS AND READERS
    def _states_near(self, window, cycle):
        """Window states in effect at any time within lookup_window of cycle."""
        start = cycle - self.lookup_window
        stop = cycle + self.lookup_window
        states = [Window()]
        for when, state in self.history.get(window, []):
            if when <= start:
                states = [state]
            elif when <= stop:
                states.append(state)
        return states

    def lookup(self, cycle, window, chunk, sector, hit, slot):
        answers = [state.lookup(chunk, sector) for state in self._states_near(window, cycle)]
        if (hit, slot if hit else None) not in answers:
            raise ModelError(
                f"cycle {cycle}: lookup window {window} chunk {chunk:#x} sector {sector} "
                f"answered hit={hit} slot={slot}, allowed {answers}")
        if hit:
            state = self.slots[slot]
            # A count at zero whose slot is not yet back in the free list may
            # still take the reference: the lookup went ahead of the drop.
            if state.where != "live":
                raise ModelError(f"cycle {cycle}: lookup took a reference on slot {slot}, already free: {state.trail}")
            state.readers += 1
            state.note(cycle, "reader")
            state.zero_since = None
            self.zero.discard(slot)
            self.hits += 1
        else:
            self.misses += 1

    def reader_drop(self, cycle, slot):
        self._drop(cycle, slot, "readers")

    # LIVENESS
    def check_late(self, cycle):
        for slot in self.zero:
            if cycle - self.slots[slot].zero_since > self.latency:
                raise ModelError(f"cycle {cycle}: slot {slot} not freed {self.latency} cycles after its count reached zero")
        for op, (_, since) in self.expect_fill.items():
            if cycle - since > self.latency:
                raise ModelError(f"cycle {cycle}: fill of op {op} not reported")
        for window, (_, since) in self.expect_release.items():
            if cycle - since > self.latency:
                raise ModelError(f"cycle {cycle}: window {window} not released")
        for op, since in self.expect_done:
            if cycle - since > self.latency:
                raise ModelError(f"cycle {cycle}: no done notice for op {op}")
