import collections
import dataclasses

from . import coverage
from .ticker import Port

RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3
BURST_INCR = 1
BEAT_BYTES = 16
BEAT_SIZE = 4
MAX_BURST_BEATS = 16


@dataclasses.dataclass
class ErrorRange:
    start: int
    end: int
    resp: int = RESP_SLVERR
    reads: bool = True
    writes: bool = True
    remaining: int | None = None
    hits: int = 0

    def matches(self, address, is_write):
        if not (self.start <= address < self.end):
            return False
        if is_write and not self.writes or not is_write and not self.reads:
            return False
        return self.remaining is None or self.remaining > 0


@dataclasses.dataclass
class Burst:
    id: int
    address: int
    beats: int
    accept_cycle: int
    is_write: bool
    due: int = 0
    data: list = dataclasses.field(default_factory=list)
    resps: list = dataclasses.field(default_factory=list)
    strobes: list = dataclasses.field(default_factory=list)
    sent: int = 0
    resp: int = RESP_OKAY
    last_cycle: int = 0

    @property
    def beat_addresses(self):
        base = self.address & ~(BEAT_BYTES - 1)
        return [base + BEAT_BYTES * index for index in range(self.beats)]


class AxiSlaveModel:
    """AXI4 slave for a 128-bit port of the design, behind harness words.

    Reads are answered after a programmable latency, in any order between
    IDs when reordering is on. Ready signals follow a programmable
    probability. Address ranges can answer SLVERR or DECERR.
    """

    def __init__(self, tb, prefix, memory, rng, fail, name=None, max_reads=None,
                 unique_read_ids=False, address_limit=None):
        self.name = name or prefix
        self.memory = memory
        self.rng = rng
        self.fail = fail
        self.max_reads = max_reads
        self.unique_read_ids = unique_read_ids
        self.address_limit = address_limit

        self.ar_info = Port(getattr(tb, f"{prefix}_ar_info"))
        self.araddr_lo = Port(getattr(tb, f"{prefix}_araddr_lo"))
        self.araddr_hi = Port(getattr(tb, f"{prefix}_araddr_hi"))
        self.aw_info = Port(getattr(tb, f"{prefix}_aw_info"))
        self.awaddr_lo = Port(getattr(tb, f"{prefix}_awaddr_lo"))
        self.awaddr_hi = Port(getattr(tb, f"{prefix}_awaddr_hi"))
        self.w_info = Port(getattr(tb, f"{prefix}_w_info"))
        wdata = getattr(tb, f"{prefix}_wdata")
        self.wdata = [Port(wdata[index]) for index in range(4)]
        self.ready_info = Port(getattr(tb, f"{prefix}_ready_info"))
        self.valids_get = getattr(tb, f"{prefix}_valids")._handle.get_signal_val_long
        self.drive_ready = Port(getattr(tb, f"{prefix}_drive_ready"))
        self.drive_b = Port(getattr(tb, f"{prefix}_drive_b"))
        self.drive_r = Port(getattr(tb, f"{prefix}_drive_r"))
        rdata = getattr(tb, f"{prefix}_drive_rdata")
        self.rdata = [Port(rdata[index]) for index in range(4)]

        # settings
        self.read_latency = (4, 4)
        self.write_latency = (2, 2)
        self.ready_probability = {"ar": 1.0, "aw": 1.0, "w": 1.0}
        self.r_gap_probability = 0.0
        self.reorder = False
        self.errors = []
        self.delays = []
        self.write_delays = []
        self.quiet = False

        # observers
        self.ar_observers = []
        self.r_last_observers = []
        self.write_observers = []
        self.b_observers = []
        self.aw_observers = []

        self.reset_state()

    # STATE
    def reset_state(self):
        self.driven_ready = 0
        self.driven_b = 0
        self.driven_r = 0
        self.pending_ar = None
        self.pending_aw = None
        self.pending_w = None
        self.read_bursts = []
        self.r_current = None
        self.write_bursts = collections.deque()
        self.early_w = collections.deque()
        self.b_bursts = []
        self.b_current = None
        self.reads_outstanding = collections.Counter()
        self.read_count = 0
        self.sequence = 0
        self.quiet = False
        self.drive_ready.force_put(0)
        self.drive_b.force_put(0)
        self.drive_r.force_put(0)
        self.stats = collections.Counter()

    def set_latency(self, read=None, write=None):
        if read is not None:
            self.read_latency = read if isinstance(read, tuple) else (read, read)
        if write is not None:
            self.write_latency = write if isinstance(write, tuple) else (write, write)

    def set_backpressure(self, ar=1.0, aw=1.0, w=1.0, r_gap=0.0):
        self.ready_probability = {"ar": ar, "aw": aw, "w": w}
        self.r_gap_probability = r_gap

    def add_error(self, start, end, resp=RESP_SLVERR, reads=True, writes=True, remaining=None):
        error = ErrorRange(start, end, resp, reads, writes, remaining)
        self.errors.append(error)
        return error

    def clear_errors(self):
        self.errors.clear()

    def add_delay(self, start, end, cycles):
        """Answer reads that touch [start, end) `cycles` later than the others."""
        self.delays.append((start, end, cycles))

    def clear_delays(self):
        self.delays.clear()

    def add_write_delay(self, start, end, cycles):
        """Answer writes that touch [start, end) `cycles` later than the others."""
        self.write_delays.append((start, end, cycles))

    def clear_write_delays(self):
        self.write_delays.clear()

    def _error_at(self, address, is_write):
        for error in self.errors:
            if error.matches(address, is_write):
                return error
        return None

    # TICKER INTERFACE
    def busy(self):
        return (self.r_current is not None or self.b_current is not None or self.pending_ar is not None
                or self.pending_aw is not None or self.pending_w is not None or bool(self.early_w)
                or bool(self.driven_r) or bool(self.driven_b))

    def deadline(self):
        dues = [burst.due for burst in self.read_bursts] + [burst.due for burst in self.b_bursts]
        return min(dues) if dues else None

    # CHECKS
    def _check_burst(self, kind, address, length, size, burst):
        if burst != BURST_INCR:
            self.fail(f"{self.name} {kind}: burst type {burst}, only INCR is allowed")
        if size != BEAT_SIZE:
            self.fail(f"{self.name} {kind}: size {size}, beats must be 16 bytes")
        beats = length + 1
        if beats > MAX_BURST_BEATS:
            self.fail(f"{self.name} {kind}: {beats} beats at 0x{address:x}, more than 256 bytes")
        aligned = address & ~(BEAT_BYTES - 1)
        if (aligned & 0xFFF) + beats * BEAT_BYTES > 0x1000:
            self.fail(f"{self.name} {kind}: burst at 0x{address:x} of {beats} beats crosses 4 KiB")
        if self.address_limit is not None and aligned + beats * BEAT_BYTES > self.address_limit:
            self.fail(f"{self.name} {kind}: burst at 0x{address:x} past the end of memory")
        return beats

    # STEP
    def step(self, cycle):
        if self.quiet and not self.valids_get():
            return
        ready = self.driven_ready
        ar = self.ar_info.get()
        aw = self.aw_info.get()
        w = self.w_info.get()
        ready_in = self.ready_info.get()

        # AR channel
        if ar >> 19:
            address = self.araddr_lo.get() | (self.araddr_hi.get() << 32)
            if self.pending_ar is not None and self.pending_ar != (ar, address):
                self.fail(f"{self.name} AR changed while waiting for ready")
            if ready & 1:
                self.pending_ar = None
                self._accept_read(cycle, ar, address)
            else:
                self.pending_ar = (ar, address)
        elif self.pending_ar is not None:
            self.fail(f"{self.name} ARVALID dropped before ready")

        # AW channel
        if aw >> 19:
            address = self.awaddr_lo.get() | (self.awaddr_hi.get() << 32)
            if self.pending_aw is not None and self.pending_aw != (aw, address):
                self.fail(f"{self.name} AW changed while waiting for ready")
            if ready & 2:
                self.pending_aw = None
                self._accept_write(cycle, aw, address)
            else:
                self.pending_aw = (aw, address)
        elif self.pending_aw is not None:
            self.fail(f"{self.name} AWVALID dropped before ready")

        # W channel
        if w >> 17:
            data = (self.wdata[0].get() | (self.wdata[1].get() << 32) | (self.wdata[2].get() << 64)
                    | (self.wdata[3].get() << 96))
            beat = (w, data)
            if self.pending_w is not None and self.pending_w != beat:
                self.fail(f"{self.name} W changed while waiting for ready")
            if ready & 4:
                self.pending_w = None
                self.early_w.append((cycle, w, data))
            else:
                self.pending_w = beat
        elif self.pending_w is not None:
            self.fail(f"{self.name} WVALID dropped before ready")
        while self.early_w and self.write_bursts:
            self._take_w(*self.early_w.popleft())

        # B channel
        if self.driven_b >> 8 and ready_in & 1:
            burst = self.b_current
            self.b_current = None
            for observer in self.b_observers:
                observer(burst, cycle)

        # R channel
        if self.driven_r >> 9 and ready_in & 2:
            burst = self.r_current
            burst.sent += 1
            if burst.sent == burst.beats:
                self.r_current = None
                burst.last_cycle = cycle
                self.reads_outstanding[burst.id] -= 1
                self.read_count -= 1
                for observer in self.r_last_observers:
                    observer(burst, cycle)

        self._drive(cycle)
        self.quiet = (self.driven_ready == 7 and not self.driven_r and not self.driven_b and not self.read_bursts
                      and not self.b_bursts and self.r_current is None and self.b_current is None
                      and self.pending_ar is None and self.pending_aw is None and self.pending_w is None
                      and not self.early_w and min(self.ready_probability.values()) >= 1.0)

    def _accept_read(self, cycle, info, address):
        identifier = info & 0x3F
        length = (info >> 6) & 0xFF
        size = (info >> 14) & 0x7
        burst_type = (info >> 17) & 0x3
        beats = self._check_burst("read", address, length, size, burst_type)
        if self.unique_read_ids and self.reads_outstanding[identifier]:
            self.fail(f"{self.name} read ID {identifier} reused while outstanding")
        self.reads_outstanding[identifier] += 1
        self.read_count += 1
        if self.max_reads is not None and self.read_count > self.max_reads:
            self.fail(f"{self.name} {self.read_count} reads outstanding, the limit is {self.max_reads}")
        burst = Burst(identifier, address, beats, cycle, False)
        for beat_address in burst.beat_addresses:
            error = self._error_at(beat_address, False)
            if error is not None:
                coverage.sample_host_error({RESP_SLVERR: "slverr", RESP_DECERR: "decerr"}[error.resp])
                burst.resps.append(error.resp)
                burst.data.append(0)
            else:
                burst.resps.append(RESP_OKAY)
                burst.data.append(int.from_bytes(self.memory.read(beat_address, BEAT_BYTES), "little"))
        for error in self.errors:
            if any(error.matches(beat_address, False) for beat_address in burst.beat_addresses):
                error.hits += 1
                if error.remaining is not None:
                    error.remaining -= 1
        burst.due = cycle + self.rng.randint(*self.read_latency)
        for start, end, extra in self.delays:
            if any(start <= beat_address < end for beat_address in burst.beat_addresses):
                burst.due += extra
                break
        self.sequence += 1
        burst.sequence = self.sequence
        self.read_bursts.append(burst)
        self.stats["reads"] += 1
        for observer in self.ar_observers:
            observer(burst, cycle)

    def _accept_write(self, cycle, info, address):
        identifier = info & 0x3F
        length = (info >> 6) & 0xFF
        size = (info >> 14) & 0x7
        burst_type = (info >> 17) & 0x3
        beats = self._check_burst("write", address, length, size, burst_type)
        burst = Burst(identifier, address, beats, cycle, True)
        burst.error = None
        for error in self.errors:
            if any(error.matches(beat_address, True) for beat_address in burst.beat_addresses):
                burst.error = error
                burst.resp = error.resp
                error.hits += 1
                if error.remaining is not None:
                    error.remaining -= 1
                break
        self.write_bursts.append(burst)
        self.stats["writes"] += 1
        for observer in self.aw_observers:
            observer(burst, cycle)

    def _take_w(self, cycle, info, data):
        burst = self.write_bursts[0]
        strobes = info & 0xFFFF
        last = (info >> 16) & 1
        index = len(burst.strobes)
        beat_address = burst.beat_addresses[index]
        burst.strobes.append(strobes)
        burst.data.append(data)
        is_last = index == burst.beats - 1
        if last != is_last:
            self.fail(f"{self.name} WLAST {last} on beat {index} of a {burst.beats}-beat burst at 0x{burst.address:x}")
        error = burst.error
        if error is None or not error.start <= beat_address < error.end:
            payload = data.to_bytes(BEAT_BYTES, "little")
            self.memory.write_strobed(beat_address, payload, strobes)
            for observer in self.write_observers:
                observer(beat_address, payload, strobes, cycle, burst)
        if is_last:
            self.write_bursts.popleft()
            burst.last_cycle = cycle
            burst.due = cycle + self.rng.randint(*self.write_latency)
            for start, end, extra in self.write_delays:
                if any(start <= address < end for address in burst.beat_addresses):
                    burst.due += extra
                    break
            self.b_bursts.append(burst)

    def _drive(self, cycle):
        rng = self.rng
        probability = self.ready_probability
        ready = 0
        if probability["ar"] >= 1.0 or rng.random() < probability["ar"]:
            ready |= 1
        if probability["aw"] >= 1.0 or rng.random() < probability["aw"]:
            ready |= 2
        if probability["w"] >= 1.0 or rng.random() < probability["w"]:
            ready |= 4
        self.driven_ready = ready
        self.drive_ready.put(ready)

        # B: hold until taken, then a due response that no older one of its ID
        # is waiting in front of
        if self.b_current is None and self.b_bursts:
            waiting = set()
            for burst in self.b_bursts:
                if burst.due <= cycle and burst.id not in waiting:
                    self.b_bursts.remove(burst)
                    self.b_current = burst
                    break
                waiting.add(burst.id)
        if self.b_current is not None:
            burst = self.b_current
            value = (1 << 8) | (burst.resp << 6) | burst.id
        else:
            value = 0
        self.driven_b = value
        self.drive_b.put(value)

        # R: beats of one burst back to back unless a gap is drawn
        if self.r_current is None:
            self.r_current = self._next_read(cycle)
        burst = self.r_current
        if burst is not None and (self.driven_r >> 9 or self.r_gap_probability <= 0.0
                                  or rng.random() >= self.r_gap_probability):
            index = burst.sent
            last = 1 if index == burst.beats - 1 else 0
            value = (1 << 9) | (last << 8) | (burst.resps[index] << 6) | burst.id
            data = burst.data[index]
            self.rdata[0].put(data & 0xFFFFFFFF)
            self.rdata[1].put((data >> 32) & 0xFFFFFFFF)
            self.rdata[2].put((data >> 64) & 0xFFFFFFFF)
            self.rdata[3].put(data >> 96)
        else:
            value = 0
        self.driven_r = value
        self.drive_r.put(value)

    def _next_read(self, cycle):
        if not self.read_bursts:
            return None
        if self.reorder:
            heads = {}
            for burst in self.read_bursts:
                heads.setdefault(burst.id, burst)
            candidates = [burst for burst in heads.values() if burst.due <= cycle]
            if not candidates:
                return None
            burst = self.rng.choice(candidates)
        else:
            burst = self.read_bursts[0]
            if burst.due > cycle:
                return None
        self.read_bursts.remove(burst)
        return burst
