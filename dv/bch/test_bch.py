import random
from collections import deque
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import bch_ref

CLOCK_PS = 1740
POLL_CYCLES = 64
THROUGHPUT_TARGET = 7.0  # decoded bytes a cycle, each decoder
CYCLES_PER_CODEWORD = 200  # watchdog allowance for one codeword on one decoder
TEST_TIMEOUT_MS = 20
LONG_TEST_TIMEOUT_MS = 400


@dataclass
class DecodeCase:
    meta: int
    words: int  # received codeword, beat b in bits [64b+63:64b]
    data: int  # original data in the same layout
    errors: int
    expect: str  # "correct", "fail" or "galois"
    received_bits: np.ndarray
    label: str = ""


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


class Bench:
    """Traffic and checks around the harness.

    The harness streams codewords and collects decoded data on its own, so
    the decode side is fed and drained every POLL_CYCLES. The encoder side is
    driven cycle by cycle while it has work. Every expected codeword, parity
    and verdict comes from galois.
    """

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.channels = len(dut.chan_bch_dec_valid)
        self.decoders = len(dut.bch_dma_valid)
        self.encoders = len(dut.bch_wbuf_rd_valid)
        self.meta_bits = len(dut.chan_bch_dec_meta) // self.channels
        self.req_bits = len(dut.chan_bch_enc_req) // self.channels
        self.source_slots = len(dut.source_data) // self.channels
        self.sink_slots = len(dut.sink_data) // self.decoders
        self.status_slots = len(dut.status_ring)
        self.handles = {}
        self.next_meta = 1
        self.next_req = 1
        self.failures = []
        self.encoding = False
        self.encode_loops = 0

        self.enc_ready_rate = 1.0
        self.wbuf_rd_ready_rate = 1.0
        self.wbuf_data_rate = 1.0

        self.clear_traffic()

    # SIGNAL ACCESS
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

    def set_stalls(self, dma_ready=100, recover_ready=100, gap_max=0):
        self.put("dma_ready_percent", dma_ready)
        self.put("recover_ready_percent", recover_ready)
        self.put("gap_max", gap_max)

    # STATE
    def clear_traffic(self):
        self.dec_queue = [deque() for _ in range(self.channels)]
        self.source_produced = [0] * self.channels
        self.sink_consumed = [0] * self.decoders
        self.status_consumed = 0
        self.cases = {}
        self.outcomes = {}

        self.enc_queue = [deque() for _ in range(self.channels)]
        self.enc_expect = [deque() for _ in range(self.channels)]
        self.enc_words = [[] for _ in range(self.channels)]
        self.enc_store = {}
        self.enc_issued = 0
        self.enc_done = 0
        self.enc_ready = 0
        self.wbuf_pending = [deque() for _ in range(self.encoders)]
        self.wbuf_current = [None] * self.encoders
        self.wbuf_beat = [0] * self.encoders
        self.wbuf_rd_ready = 0
        self.wbuf_data_valid = 0
        self.driven = {}

    def _sync_counters(self):
        """Drop whatever the harness still holds and start counting from it."""
        for channel in range(self.channels):
            self.source_produced[channel] = self.get("source_consumed", channel)
            self.put("source_produced", self.source_produced[channel], channel)
        for decoder in range(self.decoders):
            self.sink_consumed[decoder] = self.get("sink_produced", decoder)
            self.put("sink_consumed", self.sink_consumed[decoder], decoder)
        self.status_consumed = self.get("status_produced")
        self.put("status_consumed", self.status_consumed)

    def fail(self, message):
        self.failures.append(f"cycle {self.cycle}: {message}")
        self.dut._log.error(message)

    def new_meta(self, erased=False):
        meta = ((self.next_meta << 1) | int(erased)) & ((1 << self.meta_bits) - 1)
        self.next_meta += 1
        return meta

    # RESET
    async def start(self):
        self.set_stalls()
        await self.reset(cycles=5)
        cocotb.start_soon(self._poll())

    async def reset(self, cycles, traffic=None):
        """Hold reset with valid inputs offered, then release it with the
        first transfers of traffic() already offered, so the first cycle
        after reset carries them."""
        dut = self.dut
        # The reset is asynchronous and needs a falling edge whatever value
        # the simulator started with.
        dut.rst_n.value = 1
        await Timer(100, unit="ps")
        dut.rst_n.value = 0
        self.encoding = False
        dut.source_flush.value = 1
        dut.chan_bch_enc_valid.value = (1 << self.channels) - 1
        dut.chan_bch_enc_req.value = 0
        dut.wbuf_bch_data_valid.value = (1 << self.encoders) - 1
        dut.wbuf_bch_data.value = 0
        dut.wbuf_bch_data_last.value = 0
        dut.wbuf_bch_rd_ready.value = (1 << self.encoders) - 1
        dut.chan_bch_enc_ready.value = (1 << self.channels) - 1
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self._check_idle_in_reset()

        self.clear_traffic()
        self._sync_counters()
        dut.source_flush.value = 0
        if traffic is not None:
            traffic()
        self._feed()
        self._drive_encode()
        for _ in range(2):
            await RisingEdge(dut.clk)
            self._check_idle_in_reset()
        if self.encode_pending():
            self._start_encoding()
        dut.rst_n.value = 1

    def _check_idle_in_reset(self):
        for name in ("bch_chan_dec_ready", "bch_chan_enc_ready", "bch_wbuf_data_ready",
                     "bch_dma_valid", "bch_recover_valid", "bch_wbuf_rd_valid",
                     "bch_chan_enc_valid"):
            if self.get(name) != 0:
                self.fail(f"{name} asserted in reset")

    # DECODE SIDE, POLLED
    async def _poll(self):
        period = Timer(POLL_CYCLES * CLOCK_PS, unit="ps")
        while True:
            await period
            self._feed()
            self._drain()

    def _feed(self):
        for channel in range(self.channels):
            queue = self.dec_queue[channel]
            if not queue:
                continue
            consumed = self.get("source_consumed", channel)
            produced = self.source_produced[channel]
            while queue and produced - consumed < self.source_slots:
                case = queue.popleft()
                slot = channel * self.source_slots + produced % self.source_slots
                self.put("source_data", case.words, slot)
                self.put("source_meta", case.meta, slot)
                produced += 1
            self.source_produced[channel] = produced
            self.put("source_produced", produced, channel)

    def _drain(self):
        for decoder in range(self.decoders):
            produced = self.get("sink_produced", decoder)
            consumed = self.sink_consumed[decoder]
            if produced == consumed:
                continue
            while consumed != produced:
                slot = decoder * self.sink_slots + consumed % self.sink_slots
                self._deliver(decoder, self.get("sink_meta", slot), self.get("sink_data", slot),
                              self.get("sink_beats", slot), self.get("sink_cycle", slot))
                consumed += 1
            self.sink_consumed[decoder] = consumed
            self.put("sink_consumed", consumed, decoder)

        produced = self.get("status_produced")
        if produced != self.status_consumed:
            while self.status_consumed != produced:
                slot = self.status_consumed % self.status_slots
                self._status(self.get("status_ring", slot))
                self.status_consumed += 1
            self.put("status_consumed", self.status_consumed)

    def _deliver(self, decoder, meta, data, beats, first_cycle):
        outcome = self.outcomes.get(meta)
        if outcome is None:
            self.fail(f"decoder {decoder} sent data for unknown meta {meta:#x}")
            return
        if outcome.data is not None:
            self.fail(f"decoder {decoder} sent meta {meta:#x} twice")
            return
        if beats != bch_ref.DATA_BEATS:
            self.fail(f"decoder {decoder} sent {beats} beats for meta {meta:#x}")
        outcome.data = data
        outcome.beats = beats
        outcome.decoder = decoder
        outcome.first_beat_cycle = first_cycle

    def _status(self, status):
        corrected = status & 0x3F
        uncorrectable = (status >> 6) & 1
        meta = status >> 7
        outcome = self.outcomes.get(meta)
        if outcome is None:
            self.fail(f"status for unknown meta {meta:#x}")
            return
        if outcome.status is not None:
            self.fail(f"second status for meta {meta:#x}")
            return
        outcome.status = (uncorrectable, corrected)

    # ENCODE SIDE, CYCLE BY CYCLE
    def _start_encoding(self):
        if not self.encoding:
            self.encoding = True
            self.encode_loops += 1
            cocotb.start_soon(self._encode_loop(self.encode_loops))

    async def _encode_loop(self, number):
        # Handshakes are read in the middle of the cycle, where every
        # simulator shows the values that the next rising edge takes, and
        # inputs change just after that edge.
        # A reset ends the loop by clearing self.encoding; a loop started
        # after it has a new number, so a late wake-up of this one stops.
        rising = RisingEdge(self.dut.clk)
        falling = FallingEdge(self.dut.clk)
        while True:
            await falling
            if not self.encoding or number != self.encode_loops:
                return
            self._sample_encode()
            await rising
            self._drive_encode()
            if not self.encode_pending():
                self.encoding = False
                return

    def _set(self, name, value):
        if self.driven.get(name) != value:
            self.put(name, value)
            self.driven[name] = value

    def _random_mask(self, rate, width):
        if rate >= 1.0:
            return (1 << width) - 1
        return sum(int(self.rng.random() < rate) << bit for bit in range(width))

    def _sample_encode(self):
        if self.driven.get("chan_bch_enc_valid"):
            ready = self.get("bch_chan_enc_ready")
            for channel in range(self.channels):
                if (ready >> channel) & 1:
                    if not self.enc_queue[channel]:
                        self.fail(f"channel {channel} encode request taken without valid")
                        continue
                    self.enc_expect[channel].append(self.enc_queue[channel].popleft())
                    self.enc_issued += 1

        rd_fire = self.get("bch_wbuf_rd_valid") & self.wbuf_rd_ready
        if rd_fire:
            reqs = self.get("bch_wbuf_rd_req")
            for encoder in range(self.encoders):
                if (rd_fire >> encoder) & 1:
                    req = (reqs >> (self.req_bits * encoder)) & ((1 << self.req_bits) - 1)
                    if req not in self.enc_store:
                        self.fail(f"encoder {encoder} read unknown request {req:#x}")
                        continue
                    self.wbuf_pending[encoder].append(self.enc_store[req])

        if self.wbuf_data_valid:
            data_fire = self.wbuf_data_valid & self.get("bch_wbuf_data_ready")
            self.wbuf_data_valid &= ~data_fire
            for encoder in range(self.encoders):
                if (data_fire >> encoder) & 1:
                    self.wbuf_beat[encoder] += 1
                    if self.wbuf_beat[encoder] == bch_ref.DRAM_BEATS:
                        self.wbuf_current[encoder] = None

        out_fire = self.get("bch_chan_enc_valid") & self.enc_ready
        if out_fire:
            data = self.get("bch_chan_enc_data")
            last = self.get("bch_chan_enc_last")
            for channel in range(self.channels):
                if (out_fire >> channel) & 1:
                    self.enc_words[channel].append((data >> (64 * channel)) & ((1 << 64) - 1))
                    if (last >> channel) & 1:
                        self._check_encoded(channel, self.enc_words[channel])
                        self.enc_words[channel] = []

    def _check_encoded(self, channel, words):
        if not self.enc_expect[channel]:
            self.fail(f"channel {channel} got a codeword it did not ask for")
            return
        req, expect = self.enc_expect[channel].popleft()
        self.enc_done += 1
        if words != expect:
            bad = [i for i, (a, b) in enumerate(zip(words, expect)) if a != b]
            self.fail(f"channel {channel} request {req:#x}: {len(words)} beats, "
                      f"mismatch at beats {bad[:8]}")

    def _drive_encode(self):
        valid = reqs = 0
        for channel in range(self.channels):
            if self.enc_queue[channel]:
                valid |= 1 << channel
                reqs |= self.enc_queue[channel][0][0] << (self.req_bits * channel)
        self._set("chan_bch_enc_valid", valid)
        self._set("chan_bch_enc_req", reqs)
        self.enc_ready = self._random_mask(self.enc_ready_rate, self.channels)
        self._set("chan_bch_enc_ready", self.enc_ready)
        self.wbuf_rd_ready = self._random_mask(self.wbuf_rd_ready_rate, self.encoders)
        self._set("wbuf_bch_rd_ready", self.wbuf_rd_ready)

        valid = data = last = 0
        for encoder in range(self.encoders):
            if self.wbuf_current[encoder] is None and self.wbuf_pending[encoder]:
                self.wbuf_current[encoder] = self.wbuf_pending[encoder].popleft()
                self.wbuf_beat[encoder] = 0
            beats = self.wbuf_current[encoder]
            offered = (self.wbuf_data_valid >> encoder) & 1
            if beats is None or (not offered and self.rng.random() >= self.wbuf_data_rate):
                continue
            beat = self.wbuf_beat[encoder]
            valid |= 1 << encoder
            data |= beats[beat] << (128 * encoder)
            last |= int(beat == bch_ref.DRAM_BEATS - 1) << encoder
        self.wbuf_data_valid = valid
        self._set("wbuf_bch_data_valid", valid)
        self._set("wbuf_bch_data", data)
        self._set("wbuf_bch_data_last", last)

    # TRAFFIC
    def add_decode(self, case, channel):
        self.cases[case.meta] = case
        self.outcomes[case.meta] = Outcome()
        self.dec_queue[channel].append(case)

    def add_encode(self, channel, data_bytes):
        req = self.next_req & ((1 << self.req_bits) - 1)
        self.next_req += 1
        data_bytes = np.asarray(data_bytes, dtype=np.uint8)
        codeword = bch_ref.encode(np.unpackbits(data_bytes)[None, :])
        expect = bch_ref.bits_to_beats(codeword)[0].tolist()
        self.enc_store[req] = bch_ref.data_to_dram_beats(data_bytes)
        self.enc_queue[channel].append((req, expect))
        self._start_encoding()

    def decode_pending(self):
        return sum(1 for o in self.outcomes.values() if o.status is None)

    def encode_pending(self):
        return sum(len(q) for q in self.enc_queue) + self.enc_issued - self.enc_done

    async def wait_done(self, max_cycles):
        """Cycle watchdog: every queued codeword must finish within max_cycles."""
        start = self.cycle
        while self.decode_pending() or self.encode_pending():
            if self.cycle - start > max_cycles:
                raise AssertionError(
                    f"watchdog: {self.decode_pending()} decodes and {self.encode_pending()} "
                    f"encodes still open after {max_cycles} cycles")
            if self.failures:
                break
            await Timer(POLL_CYCLES * CLOCK_PS, unit="ps")
        # a tail to catch anything sent late
        await Timer(4 * POLL_CYCLES * CLOCK_PS, unit="ps")

    # CHECKS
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
                self.settle_with_galois(case)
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
                    miscorrections.append(self._describe_miscorrection(case, outcome))
        self.dut._log.info("%s: %d codewords, %d problems, %d silent miscorrections",
                           name, len(self.cases), len(problems), len(miscorrections))
        for line in miscorrections:
            self.dut._log.warning("silent miscorrection: %s", line)
        for line in problems[:20]:
            self.dut._log.error("%s", line)
        assert not problems and not miscorrections, (
            f"{name}: {len(problems)} problems, {len(miscorrections)} silent miscorrections")

    @staticmethod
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

    @staticmethod
    def _describe_miscorrection(case, outcome):
        corrected, _ = bch_ref.verdict(case.received_bits)
        text = (f"meta {case.meta:#x}, {case.errors} errors injected, decoder reported "
                f"{outcome.status[1]} corrected")
        if corrected is None:
            return text + ", galois finds no codeword within t (decoder fault)"
        return text + f", galois also decodes it with {corrected} corrections (code limit)"

    def check_encodes(self, name):
        problems = list(self.failures)
        leftover = sum(len(q) for q in self.enc_expect) + sum(len(q) for q in self.enc_queue)
        if leftover:
            problems.append(f"{leftover} encodes never returned")
        for line in problems[:20]:
            self.dut._log.error("%s", line)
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


# CODEWORD SOURCES
def random_cases(bench, count, error_low, error_high, expect):
    rng = bench.np_rng
    messages = rng.integers(0, 2, (count, bch_ref.DATA_BITS), dtype=np.uint8)
    codewords = bch_ref.encode(messages)
    errors = rng.integers(error_low, error_high + 1, count)
    positions = [rng.choice(bch_ref.CW_BITS, int(n), replace=False) for n in errors]
    return build_cases(bench, messages, codewords, positions, expect)


def build_cases(bench, messages, codewords, positions, expect, labels=None):
    received = bch_ref.flip(codewords, positions)
    beats = bch_ref.bits_to_beats(received)
    data = bch_ref.bytes_to_beats(bch_ref.bits_to_bytes(messages), bch_ref.DATA_BEATS)
    return [
        DecodeCase(meta=bench.new_meta(), words=words_of(beats[row]), data=words_of(data[row]),
                   errors=len(positions[row]), expect=expect, received_bits=received[row],
                   label=labels[row] if labels else "")
        for row in range(len(messages))
    ]


def spread(bench, cases, channels=None):
    channels = list(range(bench.channels)) if channels is None else channels
    for index, case in enumerate(cases):
        bench.add_decode(case, channels[index % len(channels)])


async def new_bench(dut, seed):
    bench = Bench(dut, seed)
    await bench.start()
    return bench


def watchdog_cycles(bench, count):
    return CYCLES_PER_CODEWORD * (count // bench.decoders + 4)


def random_payload(bench):
    return bench.np_rng.integers(0, 256, bch_ref.DATA_BYTES, dtype=np.uint8)


# TESTS
@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def encode_matches_galois(dut):
    """Parity of random, all-zero and all-one data from every channel, with stalls."""
    bench = await new_bench(dut, seed=11)
    bench.enc_ready_rate = 0.7
    bench.wbuf_rd_ready_rate = 0.5
    bench.wbuf_data_rate = 0.8
    payloads = [np.zeros(bch_ref.DATA_BYTES, dtype=np.uint8),
                np.full(bch_ref.DATA_BYTES, 0xFF, dtype=np.uint8)]
    payloads += [random_payload(bench) for _ in range(22)]
    for index, payload in enumerate(payloads):
        bench.add_encode(index % bench.channels, payload)
    await bench.wait_done(CYCLES_PER_CODEWORD * (len(payloads) + 4))
    bench.check_encodes("encode")

    bench.enc_ready_rate = bench.wbuf_rd_ready_rate = bench.wbuf_data_rate = 1.0
    start = bench.cycle
    count = 4 * bench.channels
    for index in range(count):
        bench.add_encode(index % bench.channels, random_payload(bench))
    await bench.wait_done(CYCLES_PER_CODEWORD * (count + 4))
    bench.check_encodes("encode at full rate")
    dut._log.info("encoder: %d codewords in %d cycles", count, bench.cycle - start)


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def directed_error_patterns(dut):
    """First and last bit, parity-only errors, the last beat, and exactly t errors."""
    bench = await new_bench(dut, seed=12)
    rng = bench.np_rng
    last = bch_ref.CW_BITS - 1
    parity = np.arange(bch_ref.DATA_BITS, bch_ref.CW_BITS)
    patterns = [
        ("all-zero data, no errors", []),
        ("all-one data, first bit", [0]),
        ("last bit", [last]),
        ("first and last bits", [0, last]),
        ("t errors in parity", rng.choice(parity, 40, replace=False)),
        ("t errors in data", rng.choice(bch_ref.DATA_BITS, 40, replace=False)),
        ("t errors in the last beat", list(range(bch_ref.CW_BITS - 48, bch_ref.CW_BITS - 8))),
        ("t errors in the first beat", list(range(0, 40))),
        ("both ends and t-2 more", [0, last] + list(rng.choice(np.arange(1, last), 38,
                                                               replace=False))),
        ("first parity bit", [bch_ref.DATA_BITS]),
        ("last data bit", [bch_ref.DATA_BITS - 1]),
        ("t+1 errors", rng.choice(bch_ref.CW_BITS, 41, replace=False)),
    ]
    messages = rng.integers(0, 2, (len(patterns), bch_ref.DATA_BITS), dtype=np.uint8)
    messages[0] = 0
    messages[1] = 1
    codewords = bch_ref.encode(messages)
    positions = [np.asarray(p, dtype=int) for _, p in patterns]
    cases = build_cases(bench, messages, codewords, positions, "correct",
                        labels=[name for name, _ in patterns])
    cases[-1].expect = "fail"
    spread(bench, cases)
    await bench.wait_done(watchdog_cycles(bench, len(cases)))
    bench.check_decodes("directed errors")


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def erased_codewords(dut):
    """All-0xFF codewords keep meta.erased and get galois's verdict."""
    bench = await new_bench(dut, seed=13)
    cases = []
    for zeros in (0, 0, 3):
        bits = np.ones(bch_ref.CW_BITS, dtype=np.uint8)
        bits[bench.np_rng.choice(bch_ref.CW_BITS, zeros, replace=False)] = 0
        case = DecodeCase(meta=bench.new_meta(erased=True),
                          words=words_of(bch_ref.bits_to_beats(bits)[0]), data=None, errors=0,
                          expect="galois", received_bits=bits,
                          label=f"erased with {zeros} zero bits")
        bench.settle_with_galois(case)
        dut._log.info("%s: galois says %s", case.label, case.expect)
        cases.append(case)
    spread(bench, cases, channels=[2, 6, 2])
    await bench.wait_done(watchdog_cycles(bench, len(cases)))
    bench.check_decodes("erased")


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def throughput_back_to_back(dut):
    """Every channel keeps a codeword ready; each decoder must reach 7 bytes a cycle."""
    bench = await new_bench(dut, seed=14)
    count = 24 * bench.decoders
    spread(bench, random_cases(bench, count, 0, 40, "correct"))
    await bench.wait_done(watchdog_cycles(bench, count))
    bench.check_decodes("throughput")
    rates = bench.throughput()
    for decoder in range(bench.decoders):
        rate = rates.get(decoder, 0.0)
        dut._log.info("decoder %d: %.3f bytes a cycle", decoder, rate)
        assert rate >= THROUGHPUT_TARGET, f"decoder {decoder}: {rate:.3f} bytes a cycle"


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def backpressure_and_gaps(dut):
    """Stalls on every output, gaps between codewords, mixed verdicts from every channel."""
    bench = await new_bench(dut, seed=15)
    bench.set_stalls(dma_ready=45, recover_ready=30, gap_max=40)
    cases = random_cases(bench, 48, 0, 40, "correct") + random_cases(bench, 16, 41, 60, "fail")
    bench.rng.shuffle(cases)
    spread(bench, cases)
    await bench.wait_done(3 * watchdog_cycles(bench, len(cases)))
    bench.check_decodes("backpressure")


@cocotb.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
async def reset_in_traffic(dut):
    """Reset in mid-codeword on both sides, then traffic offered from the first cycle after it."""
    bench = await new_bench(dut, seed=16)
    spread(bench, random_cases(bench, 3 * bench.channels, 0, 40, "correct"))
    for channel in range(bench.channels):
        bench.add_encode(channel, random_payload(bench))
    await Timer(420 * CLOCK_PS, unit="ps")
    assert bench.decode_pending() and bench.encode_pending(), "traffic ended before the reset"

    def traffic():
        spread(bench, random_cases(bench, 2 * bench.channels, 0, 40, "correct"))
        for channel in range(bench.channels):
            bench.add_encode(channel, random_payload(bench))

    await bench.reset(cycles=3, traffic=traffic)
    await bench.wait_done(watchdog_cycles(bench, 2 * bench.channels)
                          + CYCLES_PER_CODEWORD * bench.channels)
    bench.check_decodes("after reset")
    bench.check_encodes("after reset")


@cocotb.test(timeout_time=LONG_TEST_TIMEOUT_MS, timeout_unit="ms")
async def correctable_up_to_t(dut):
    """2,000 codewords with 0 to 40 errors: original data back, exact counts."""
    bench = await new_bench(dut, seed=21)
    count = 2000
    spread(bench, random_cases(bench, count, 0, 40, "correct"))
    await bench.wait_done(watchdog_cycles(bench, count))
    bench.check_decodes("0 to 40 errors")
    for decoder, rate in sorted(bench.throughput().items()):
        dut._log.info("decoder %d: %.3f bytes a cycle", decoder, rate)


@cocotb.test(timeout_time=LONG_TEST_TIMEOUT_MS, timeout_unit="ms")
async def uncorrectable_beyond_t(dut):
    """2,000 codewords with 41 to 60 errors: each flagged, no data, miscorrections listed."""
    bench = await new_bench(dut, seed=22)
    count = 2000
    spread(bench, random_cases(bench, count, 41, 60, "fail"))
    await bench.wait_done(watchdog_cycles(bench, count))
    bench.check_decodes("41 to 60 errors")
