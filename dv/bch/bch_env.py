import random
from collections import deque
from dataclasses import dataclass

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb_coverage.coverage import CoverPoint, coverage_db

import bch_ref

CLOCK_PS = 1740
POLL_CYCLES = 64
CYCLES_PER_CODEWORD = 200  # watchdog allowance for one codeword on one decoder


# TRANSACTIONS
class DecodeCase(pyuvm.uvm_sequence_item):
    """One received codeword for a channel, with what galois expects of it."""

    def __init__(self, meta, words, data, errors, expect, received_bits, label="", erased=False, positions=(),
                 channel=0):
        super().__init__(label or f"meta {meta:#x}")
        self.meta = meta
        self.words = words  # received codeword, beat b in bits [64b+63:64b]
        self.data = data  # original data in the same layout
        self.errors = errors
        self.expect = expect  # "correct", "fail" or "galois"
        self.received_bits = received_bits
        self.label = label
        self.erased = erased
        self.positions = tuple(positions)
        self.channel = channel


class EncodeCase(pyuvm.uvm_sequence_item):
    """One encode request of a channel, with the codeword galois gives for it."""

    def __init__(self, channel, req, payload):
        super().__init__(f"encode {req:#x}")
        self.channel = channel
        self.req = req
        codeword = bch_ref.encode(np.unpackbits(payload)[None, :])
        self.expect = bch_ref.bits_to_beats(codeword)[0].tolist()
        self.dram_beats = bch_ref.data_to_dram_beats(payload)


class CaseSequence(pyuvm.uvm_sequence):
    """Hands a list of prepared cases to a driver in order."""

    def __init__(self, name, cases):
        super().__init__(name)
        self.cases = cases

    async def body(self):
        for case in self.cases:
            await self.start_item(case)
            await self.finish_item(case)


@dataclass
class DecodedData:
    decoder: int
    meta: int
    data: int
    beats: int
    first_cycle: int


@dataclass
class DecodeStatus:
    meta: int
    uncorrectable: int
    corrected: int


@dataclass
class EncodedWord:
    channel: int
    words: list


@dataclass
class Outcome:
    status: tuple = None  # (uncorrectable, corrected)
    data: int = None
    beats: int = 0
    decoder: int = None
    first_beat_cycle: int = None


def words_of(beats):
    """One integer from a row of 64-bit beats, beat 0 lowest."""
    return int.from_bytes(np.ascontiguousarray(beats, dtype="<u8").tobytes(), "little")


# COVERAGE
ERROR_BINS = [(0, 0), (1, 1), (2, 39), (40, 40), (41, 41), (42, 59), (60, 60)]
REGION_BINS = ["none", "data", "parity", "data and parity"]
ERASED_BINS = ["all ones", "with zero bits"]
STALL_BINS = ["decoder input", "source gap", "dma", "recover", "encoder request", "encoder output", "wbuf read",
              "wbuf data"]


def region_of(positions):
    in_data = any(position < bch_ref.DATA_BITS for position in positions)
    in_parity = any(position >= bch_ref.DATA_BITS for position in positions)
    return {(False, False): "none", (True, False): "data", (False, True): "parity",
            (True, True): "data and parity"}[(in_data, in_parity)]


@CoverPoint("bch.decode.errors", xf=lambda case: case.errors, bins=ERROR_BINS,
            rel=lambda value, span: span[0] <= value <= span[1])
@CoverPoint("bch.decode.region", xf=lambda case: region_of(case.positions), bins=REGION_BINS)
def sample_decode(case):
    pass


@CoverPoint("bch.decode.erased", xf=lambda zeros: "all ones" if zeros == 0 else "with zero bits",
            bins=ERASED_BINS)
def sample_erased(zeros):
    pass


@CoverPoint("bch.stall", xf=lambda name: name, bins=STALL_BINS)
def sample_stall(name):
    pass


def cover_hits():
    """Hits of every bin of the bench's cover points."""
    hits = {}
    for name in ("bch.decode.errors", "bch.decode.region", "bch.decode.erased", "bch.stall"):
        for key, count in coverage_db[name].detailed_coverage.items():
            hits[(name, key)] = count
    return hits


# HARNESS ACCESS
class Harness:
    """Signal access to sm_bch_tb, cached by name."""

    def __init__(self, dut):
        self.dut = dut
        self.handles = {}
        self.channels = len(dut.chan_bch_dec_valid)
        self.decoders = len(dut.bch_dma_valid)
        self.encoders = len(dut.bch_wbuf_rd_valid)
        self.meta_bits = len(dut.chan_bch_dec_meta) // self.channels
        self.req_bits = len(dut.chan_bch_enc_req) // self.channels
        self.source_slots = len(dut.source_data) // self.channels
        self.sink_slots = len(dut.sink_data) // self.decoders
        self.status_slots = len(dut.status_ring)

    def _handle(self, name, index=None):
        key = (name, index)
        handle = self.handles.get(key)
        if handle is None:
            handle = getattr(self.dut, name)
            if index is not None:
                handle = handle[index]
            self.handles[key] = handle
        return handle

    def get(self, name, index=None):
        # The simulator's binary string is far cheaper than a LogicArray.
        return int(self._handle(name, index)._handle.get_signal_val_binstr(), 2)

    def put(self, name, value, index=None):
        self._handle(name, index).value = value

    @property
    def cycle(self):
        return self.get("cycle_count")


def harness():
    return pyuvm.ConfigDB().get(None, "", "HARNESS")


# DECODE AGENT
class DecodeDriver(pyuvm.uvm_driver):
    """Loads codewords into the per-channel source rings of the harness."""

    def build_phase(self):
        self.expected = pyuvm.uvm_analysis_port("expected", self)

    def connect_phase(self):
        self.hw = harness()
        self.clear()

    def clear(self):
        self.queues = [deque() for _ in range(self.hw.channels)]
        self.produced = [0] * self.hw.channels

    def sync(self):
        """Take over the ring counters after a flush."""
        hw = self.hw
        for channel in range(hw.channels):
            self.produced[channel] = hw.get("source_consumed", channel)
            hw.put("source_produced", self.produced[channel], channel)

    async def run_phase(self):
        while True:
            case = await self.seq_item_port.get_next_item()
            self.expected.write(case)
            self.queues[case.channel].append(case)
            self.seq_item_port.item_done()

    def feed(self):
        hw = self.hw
        for channel in range(hw.channels):
            queue = self.queues[channel]
            if not queue:
                continue
            consumed = hw.get("source_consumed", channel)
            produced = self.produced[channel]
            while queue and produced - consumed < hw.source_slots:
                case = queue.popleft()
                slot = channel * hw.source_slots + produced % hw.source_slots
                hw.put("source_data", case.words, slot)
                hw.put("source_meta", case.meta, slot)
                produced += 1
            self.produced[channel] = produced
            hw.put("source_produced", produced, channel)


class DecodeMonitor(pyuvm.uvm_monitor):
    """Collects decoded data from the sinks and verdicts from the status ring."""

    def build_phase(self):
        self.data_port = pyuvm.uvm_analysis_port("data_port", self)
        self.status_port = pyuvm.uvm_analysis_port("status_port", self)

    def connect_phase(self):
        self.hw = harness()
        self.consumed = [0] * self.hw.decoders
        self.status_consumed = 0

    def sync(self):
        hw = self.hw
        for decoder in range(hw.decoders):
            self.consumed[decoder] = hw.get("sink_produced", decoder)
            hw.put("sink_consumed", self.consumed[decoder], decoder)
        self.status_consumed = hw.get("status_produced")
        hw.put("status_consumed", self.status_consumed)

    def drain(self):
        hw = self.hw
        for decoder in range(hw.decoders):
            produced = hw.get("sink_produced", decoder)
            consumed = self.consumed[decoder]
            if produced == consumed:
                continue
            while consumed != produced:
                slot = decoder * hw.sink_slots + consumed % hw.sink_slots
                self.data_port.write(DecodedData(decoder, hw.get("sink_meta", slot), hw.get("sink_data", slot),
                                                 hw.get("sink_beats", slot), hw.get("sink_cycle", slot)))
                consumed += 1
            self.consumed[decoder] = consumed
            hw.put("sink_consumed", consumed, decoder)

        produced = hw.get("status_produced")
        if produced != self.status_consumed:
            while self.status_consumed != produced:
                status = hw.get("status_ring", self.status_consumed % hw.status_slots)
                self.status_port.write(DecodeStatus(status >> 7, (status >> 6) & 1, status & 0x3F))
                self.status_consumed += 1
            hw.put("status_consumed", self.status_consumed)


class DecodeAgent(pyuvm.uvm_agent):
    def build_phase(self):
        self.sequencer = pyuvm.uvm_sequencer("sequencer", self)
        self.driver = DecodeDriver("driver", self)
        self.monitor = DecodeMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)

    async def run_phase(self):
        # The harness streams and collects whole codewords on its own, so
        # the rings are served every POLL_CYCLES rather than every cycle.
        period = Timer(POLL_CYCLES * CLOCK_PS, unit="ps")
        while True:
            await period
            self.driver.feed()
            self.monitor.drain()


# ENCODE AGENT
class EncodeDriver(pyuvm.uvm_driver):
    """Offers encode requests and answers the encoder's DRAM reads, cycle by cycle."""

    def build_phase(self):
        self.expected = pyuvm.uvm_analysis_port("expected", self)
        self.rng = random.Random(0)
        self.enc_ready_rate = 1.0
        self.wbuf_rd_ready_rate = 1.0
        self.wbuf_data_rate = 1.0
        self.active = False
        self.held = False
        self.loops = 0

    def connect_phase(self):
        self.hw = harness()
        self.clear()

    def clear(self):
        hw = self.hw
        self.queues = [deque() for _ in range(hw.channels)]
        self.store = {}
        self.issued = 0
        self.ready_out = 0
        self.pending = [deque() for _ in range(hw.encoders)]
        self.current = [None] * hw.encoders
        self.beat = [0] * hw.encoders
        self.rd_ready = 0
        self.data_valid = 0
        self.driven = {}
        self.active = False

    async def run_phase(self):
        while True:
            case = await self.seq_item_port.get_next_item()
            self.expected.write(case)
            self.store[case.req] = case.dram_beats
            self.queues[case.channel].append(case)
            self.seq_item_port.item_done()
            if not self.held:
                self.start()

    def start(self):
        if not self.active:
            self.active = True
            self.loops += 1
            cocotb.start_soon(self._loop(self.loops))

    def pending_work(self):
        return sum(len(queue) for queue in self.queues) + self.parent.monitor.open_requests()

    async def _loop(self, number):
        # Handshakes are read in the middle of the cycle, where every
        # simulator shows the values that the next rising edge takes, and
        # inputs change just after that edge.
        # A reset ends the loop by clearing self.active; a loop started
        # after it has a new number, so a late wake-up of this one stops.
        rising = RisingEdge(self.hw.dut.clk)
        falling = FallingEdge(self.hw.dut.clk)
        monitor = self.parent.monitor
        while True:
            await falling
            if not self.active or number != self.loops:
                return
            self.sample()
            monitor.sample(self.ready_out)
            await rising
            self.drive()
            if not self.pending_work():
                self.active = False
                return

    def _set(self, name, value):
        if self.driven.get(name) != value:
            self.hw.put(name, value)
            self.driven[name] = value

    def _random_mask(self, rate, width):
        if rate >= 1.0:
            return (1 << width) - 1
        return sum(int(self.rng.random() < rate) << bit for bit in range(width))

    def sample(self):
        hw = self.hw
        stalls = self.parent.stalls
        if self.driven.get("chan_bch_enc_valid"):
            ready = hw.get("bch_chan_enc_ready")
            for channel in range(hw.channels):
                if (self.driven["chan_bch_enc_valid"] >> channel) & 1:
                    if (ready >> channel) & 1:
                        self.parent.monitor.requested(self.queues[channel].popleft())
                        self.issued += 1
                    else:
                        stalls["encoder request"] += 1

        rd_valid = hw.get("bch_wbuf_rd_valid")
        rd_fire = rd_valid & self.rd_ready
        if rd_valid & ~self.rd_ready:
            stalls["wbuf read"] += 1
        if rd_fire:
            reqs = hw.get("bch_wbuf_rd_req")
            for encoder in range(hw.encoders):
                if (rd_fire >> encoder) & 1:
                    req = (reqs >> (hw.req_bits * encoder)) & ((1 << hw.req_bits) - 1)
                    if req not in self.store:
                        self.parent.error(f"encoder {encoder} read unknown request {req:#x}")
                        continue
                    self.pending[encoder].append(self.store[req])

        if self.data_valid:
            data_fire = self.data_valid & hw.get("bch_wbuf_data_ready")
            self.data_valid &= ~data_fire
            for encoder in range(hw.encoders):
                if (data_fire >> encoder) & 1:
                    self.beat[encoder] += 1
                    if self.beat[encoder] == bch_ref.DRAM_BEATS:
                        self.current[encoder] = None

    def drive(self):
        hw = self.hw
        valid = reqs = 0
        for channel in range(hw.channels):
            if self.queues[channel]:
                valid |= 1 << channel
                reqs |= self.queues[channel][0].req << (hw.req_bits * channel)
        self._set("chan_bch_enc_valid", valid)
        self._set("chan_bch_enc_req", reqs)
        self.ready_out = self._random_mask(self.enc_ready_rate, hw.channels)
        self._set("chan_bch_enc_ready", self.ready_out)
        self.rd_ready = self._random_mask(self.wbuf_rd_ready_rate, hw.encoders)
        self._set("wbuf_bch_rd_ready", self.rd_ready)

        valid = data = last = 0
        for encoder in range(hw.encoders):
            if self.current[encoder] is None and self.pending[encoder]:
                self.current[encoder] = self.pending[encoder].popleft()
                self.beat[encoder] = 0
            beats = self.current[encoder]
            offered = (self.data_valid >> encoder) & 1
            if beats is None:
                continue
            if not offered and self.rng.random() >= self.wbuf_data_rate:
                self.parent.stalls["wbuf data"] += 1
                continue
            beat = self.beat[encoder]
            valid |= 1 << encoder
            data |= beats[beat] << (128 * encoder)
            last |= int(beat == bch_ref.DRAM_BEATS - 1) << encoder
        self.data_valid = valid
        self._set("wbuf_bch_data_valid", valid)
        self._set("wbuf_bch_data", data)
        self._set("wbuf_bch_data_last", last)


class EncodeMonitor(pyuvm.uvm_monitor):
    """Gathers each channel's encoded beats into codewords."""

    def build_phase(self):
        self.port = pyuvm.uvm_analysis_port("port", self)

    def connect_phase(self):
        self.hw = harness()
        self.clear()

    def clear(self):
        self.words = [[] for _ in range(self.hw.channels)]
        self.open = [0] * self.hw.channels

    def requested(self, case):
        self.open[case.channel] += 1

    def open_requests(self):
        return sum(self.open)

    def sample(self, ready):
        hw = self.hw
        valid = hw.get("bch_chan_enc_valid")
        if valid & ~ready:
            self.parent.stalls["encoder output"] += 1
        fire = valid & ready
        if not fire:
            return
        data = hw.get("bch_chan_enc_data")
        last = hw.get("bch_chan_enc_last")
        for channel in range(hw.channels):
            if (fire >> channel) & 1:
                self.words[channel].append((data >> (64 * channel)) & ((1 << 64) - 1))
                if (last >> channel) & 1:
                    self.open[channel] -= 1
                    self.port.write(EncodedWord(channel, self.words[channel]))
                    self.words[channel] = []


class EncodeAgent(pyuvm.uvm_agent):
    def build_phase(self):
        self.sequencer = pyuvm.uvm_sequencer("sequencer", self)
        self.driver = EncodeDriver("driver", self)
        self.monitor = EncodeMonitor("monitor", self)
        self.stalls = self.parent.stalls

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)

    def error(self, message):
        self.parent.scoreboard.problem(message)


# SCOREBOARD
class BchScoreboard(pyuvm.uvm_component):
    """Checks decoder data and verdicts and encoder codewords against galois."""

    def build_phase(self):
        self.channels = harness().channels
        self.failures = []
        self.clear()

    def clear(self):
        """Forget the traffic of a reset, but keep the problems seen so far."""
        self.cases = {}
        self.outcomes = {}
        self.encode_expected = [deque() for _ in range(self.channels)]
        self.encode_done = 0

    def problem(self, message):
        cycle = harness().cycle
        self.failures.append(f"cycle {cycle}: {message}")
        self.logger.error(message)

    # analysis writes
    def expect_decode(self, case):
        self.cases[case.meta] = case
        self.outcomes[case.meta] = Outcome()

    def expect_encode(self, case):
        self.encode_expected[case.channel].append(case)

    def decoded(self, item):
        outcome = self.outcomes.get(item.meta)
        if outcome is None:
            self.problem(f"decoder {item.decoder} sent data for unknown meta {item.meta:#x}")
            return
        if outcome.data is not None:
            self.problem(f"decoder {item.decoder} sent meta {item.meta:#x} twice")
            return
        if item.beats != bch_ref.DATA_BEATS:
            self.problem(f"decoder {item.decoder} sent {item.beats} beats for meta {item.meta:#x}")
        outcome.data = item.data
        outcome.beats = item.beats
        outcome.decoder = item.decoder
        outcome.first_beat_cycle = item.first_cycle

    def status(self, item):
        outcome = self.outcomes.get(item.meta)
        if outcome is None:
            self.problem(f"status for unknown meta {item.meta:#x}")
            return
        if outcome.status is not None:
            self.problem(f"second status for meta {item.meta:#x}")
            return
        outcome.status = (item.uncorrectable, item.corrected)

    def encoded(self, item):
        queue = self.encode_expected[item.channel]
        if not queue:
            self.problem(f"channel {item.channel} got a codeword it did not ask for")
            return
        case = queue.popleft()
        self.encode_done += 1
        if item.words != case.expect:
            bad = [index for index, (seen, wanted) in enumerate(zip(item.words, case.expect)) if seen != wanted]
            self.problem(f"channel {item.channel} request {case.req:#x}: {len(item.words)} beats, "
                         f"mismatch at beats {bad[:8]}")

    def decode_pending(self):
        return sum(1 for outcome in self.outcomes.values() if outcome.status is None)

    # final checks
    def check_decodes(self, name):
        problems = list(self.failures)
        miscorrections = []
        for meta, case in self.cases.items():
            outcome = self.outcomes[meta]
            label = case.label or f"meta {meta:#x}"
            if outcome.status is None:
                problems.append(f"{label}: no status")
                continue
            if case.expect == "galois":
                settle_with_galois(case)
            uncorrectable, corrected = outcome.status
            if case.expect == "correct":
                if uncorrectable or corrected != case.errors:
                    problems.append(f"{label}: {case.errors} errors, status "
                                    f"uncorrectable={uncorrectable} corrected={corrected}")
                elif outcome.data != case.data:
                    problems.append(f"{label}: {case.errors} errors, data differs")
            else:
                if outcome.data is not None:
                    problems.append(f"{label}: data left for an uncorrectable codeword "
                                    f"({case.errors} errors)")
                if not uncorrectable or corrected:
                    miscorrections.append(describe_miscorrection(case, outcome))
        self.logger.info("%s: %d codewords, %d problems, %d silent miscorrections",
                         name, len(self.cases), len(problems), len(miscorrections))
        for line in miscorrections:
            self.logger.warning("silent miscorrection: %s", line)
        for line in problems[:20]:
            self.logger.error("%s", line)
        assert not problems and not miscorrections, (
            f"{name}: {len(problems)} problems, {len(miscorrections)} silent miscorrections")

    def check_encodes(self, name):
        problems = list(self.failures)
        leftover = sum(len(queue) for queue in self.encode_expected)
        if leftover:
            problems.append(f"{leftover} encodes never returned")
        for line in problems[:20]:
            self.logger.error("%s", line)
        assert not problems, f"{name}: {len(problems)} problems"

    def throughput(self):
        """Decoded bytes a cycle of each decoder, first beat to first beat."""
        per_decoder = {}
        for outcome in self.outcomes.values():
            if outcome.first_beat_cycle is not None:
                per_decoder.setdefault(outcome.decoder, []).append(outcome.first_beat_cycle)
        rates = {}
        for decoder, cycles in per_decoder.items():
            cycles.sort()
            if len(cycles) > 1:
                rates[decoder] = bch_ref.DATA_BYTES * (len(cycles) - 1) / (cycles[-1] - cycles[0])
        return rates


def settle_with_galois(case):
    """Replace a "galois" expectation by galois's own decision."""
    corrected, decoded = bch_ref.verdict(case.received_bits)
    if corrected is None:
        case.expect = "fail"
        return
    case.expect = "correct"
    case.errors = corrected
    case.data = words_of(bch_ref.bytes_to_beats(
        bch_ref.bits_to_bytes(decoded[: bch_ref.DATA_BITS]), bch_ref.DATA_BEATS)[0])


def describe_miscorrection(case, outcome):
    corrected, _ = bch_ref.verdict(case.received_bits)
    text = (f"meta {case.meta:#x}, {case.errors} errors injected, decoder reported "
            f"{outcome.status[1]} corrected")
    if corrected is None:
        return text + ", galois finds no codeword within t (decoder fault)"
    return text + f", galois also decodes it with {corrected} corrections (code limit)"


class Subscriber(pyuvm.uvm_subscriber):
    """Forwards one analysis stream to a method."""

    def __init__(self, name, parent, method):
        super().__init__(name, parent)
        self.method = method

    def write(self, item):
        self.method(item)


class BchCoverage(pyuvm.uvm_subscriber):
    def write(self, case):
        if case.erased:
            sample_erased(int(np.count_nonzero(case.received_bits == 0)))
        else:
            sample_decode(case)


# ENVIRONMENT
class BchEnv(pyuvm.uvm_env):
    def build_phase(self):
        self.stalls = {name: 0 for name in STALL_BINS}
        self.decode = DecodeAgent("decode", self)
        self.encode = EncodeAgent("encode", self)
        self.scoreboard = BchScoreboard("scoreboard", self)
        self.coverage = BchCoverage("coverage", self)
        self.links = [Subscriber(name, self, method) for name, method in (
            ("decode_expected", self.scoreboard.expect_decode), ("decode_data", self.scoreboard.decoded),
            ("decode_status", self.scoreboard.status), ("encode_expected", self.scoreboard.expect_encode),
            ("encoded", self.scoreboard.encoded))]

    def connect_phase(self):
        expected, data, status, encode_expected, encoded = self.links
        self.decode.driver.expected.connect(expected.analysis_export)
        self.decode.driver.expected.connect(self.coverage.analysis_export)
        self.decode.monitor.data_port.connect(data.analysis_export)
        self.decode.monitor.status_port.connect(status.analysis_export)
        self.encode.driver.expected.connect(encode_expected.analysis_export)
        self.encode.monitor.port.connect(encoded.analysis_export)
        self.hw = harness()

    def set_stalls(self, dma_ready=100, recover_ready=100, gap_max=0):
        self.hw.put("dma_ready_percent", dma_ready)
        self.hw.put("recover_ready_percent", recover_ready)
        self.hw.put("gap_max", gap_max)

    def _harness_counts(self):
        hw = self.hw
        return {"dma": sum(hw.get("dma_stall_cycles", decoder) for decoder in range(hw.decoders)),
                "recover": hw.get("recover_stall_cycles"),
                "source gap": hw.get("gap_cycles"),
                "decoder input": hw.get("source_stall_cycles")}

    def mark_stalls(self):
        self.stall_base = self._harness_counts()

    def sample_stalls(self):
        """Stall cycles seen since mark_stalls, by cover bin, each bin with any sampled once."""
        counts = dict(self.stalls)
        for name, value in self._harness_counts().items():
            counts[name] += value - self.stall_base[name]
        for name, count in counts.items():
            if count:
                sample_stall(name)
        return counts

    def clear(self):
        self.decode.driver.clear()
        self.encode.driver.clear()
        self.encode.monitor.clear()
        self.scoreboard.clear()

    def sync(self):
        self.decode.driver.sync()
        self.decode.monitor.sync()
