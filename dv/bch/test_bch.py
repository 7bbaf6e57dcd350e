import pathlib
import random

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge, Timer
from cocotb_coverage.coverage import coverage_db

import bch_ref
from bch_env import (CLOCK_PS, CYCLES_PER_CODEWORD, ERASED_BINS, ERROR_BINS, POLL_CYCLES, REGION_BINS, STALL_BINS,
                     BchEnv, CaseSequence, DecodeCase, EncodeCase, Harness, cover_hits, settle_with_galois, words_of)

THROUGHPUT_TARGET = 7.0  # decoded bytes a cycle, each decoder
TEST_TIMEOUT_MS = 20
LONG_TEST_TIMEOUT_MS = 400
CASES = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases"
GOLDEN_GAMMA = np.uint64(0x9E3779B97F4A7C15)
IDLE_IN_RESET = ("bch_chan_dec_ready", "bch_chan_enc_ready", "bch_wbuf_data_ready", "bch_dma_valid",
                 "bch_recover_valid", "bch_wbuf_rd_valid", "bch_chan_enc_valid")


class BchTest(pyuvm.uvm_test):
    """Reset, traffic through the env's agents and the test's cover bins."""

    seed = 0
    covers = ()  # (cover point, bin) pairs the test must hit

    def build_phase(self):
        self.hw = Harness(cocotb.top)
        pyuvm.ConfigDB().set(None, "*", "HARNESS", self.hw)
        self.env = BchEnv("env", self)

    def connect_phase(self):
        self.rng = random.Random(self.seed)
        self.np_rng = np.random.default_rng(self.seed)
        self.env.encode.driver.rng = self.rng
        self.scoreboard = self.env.scoreboard
        self.next_meta = 1
        self.next_req = 1

    async def run_phase(self):
        self.raise_objection()
        try:
            hits = cover_hits()
            self.env.mark_stalls()
            self.env.set_stalls()
            await self.reset(cycles=5)
            await self.body()
            self.check_coverage(hits)
        finally:
            self.drop_objection()

    async def body(self):
        raise NotImplementedError

    # RESET
    async def reset(self, cycles, traffic=None):
        """Hold reset with valid inputs offered, then release it with the
        first transfers of traffic() already offered, so the first cycle
        after reset carries them."""
        hw = self.hw
        dut = hw.dut
        env = self.env
        channels, encoders = hw.channels, hw.encoders
        # The reset is asynchronous and needs a falling edge whatever value
        # the simulator started with.
        dut.rst_n.value = 1
        await Timer(100, unit="ps")
        dut.rst_n.value = 0
        env.encode.driver.held = True
        env.encode.driver.active = False
        dut.source_flush.value = 1
        dut.chan_bch_enc_valid.value = (1 << channels) - 1
        dut.chan_bch_enc_req.value = 0
        dut.wbuf_bch_data_valid.value = (1 << encoders) - 1
        dut.wbuf_bch_data.value = 0
        dut.wbuf_bch_data_last.value = 0
        dut.wbuf_bch_rd_ready.value = (1 << encoders) - 1
        dut.chan_bch_enc_ready.value = (1 << channels) - 1
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            self.check_idle_in_reset()

        env.clear()
        env.sync()
        dut.source_flush.value = 0
        if traffic is not None:
            await traffic()
        env.decode.driver.feed()
        env.encode.driver.drive()
        for _ in range(2):
            await RisingEdge(dut.clk)
            self.check_idle_in_reset()
        env.encode.driver.held = False
        if env.encode.driver.pending_work():
            env.encode.driver.start()
        dut.rst_n.value = 1

    def check_idle_in_reset(self):
        for name in IDLE_IN_RESET:
            if self.hw.get(name) != 0:
                self.scoreboard.problem(f"{name} asserted in reset")

    # TRAFFIC
    def new_meta(self, erased=False):
        meta = ((self.next_meta << 1) | int(erased)) & ((1 << self.hw.meta_bits) - 1)
        self.next_meta += 1
        return meta

    def random_cases(self, count, error_low, error_high, expect):
        rng = self.np_rng
        messages = rng.integers(0, 2, (count, bch_ref.DATA_BITS), dtype=np.uint8)
        codewords = bch_ref.encode(messages)
        errors = rng.integers(error_low, error_high + 1, count)
        positions = [rng.choice(bch_ref.CW_BITS, int(number), replace=False) for number in errors]
        return self.build_cases(messages, codewords, positions, expect)

    def stored_cases(self, name, count, error_low, error_high, expect):
        rows = read_cases(name)
        errors = [len(positions) for _, positions in rows]
        if len(rows) != count or min(errors) != error_low or max(errors) != error_high:
            raise ValueError(f"{name}: {len(rows)} codewords with {min(errors)} to {max(errors)} errors, expected "
                             f"{count} with {error_low} to {error_high}")
        data = np.stack([seeded_data(seed) for seed, _ in rows])
        messages = np.unpackbits(data, axis=1)
        codewords = bch_ref.encode(messages)
        return self.build_cases(messages, codewords, [positions for _, positions in rows], expect)

    def build_cases(self, messages, codewords, positions, expect, labels=None):
        received = bch_ref.flip(codewords, positions)
        beats = bch_ref.bits_to_beats(received)
        data = bch_ref.bytes_to_beats(bch_ref.bits_to_bytes(messages), bch_ref.DATA_BEATS)
        return [DecodeCase(meta=self.new_meta(), words=words_of(beats[row]), data=words_of(data[row]),
                           errors=len(positions[row]), expect=expect, received_bits=received[row],
                           label=labels[row] if labels else "", positions=positions[row])
                for row in range(len(messages))]

    async def decode(self, cases, channels=None):
        """Spread cases over the channels in turn and hand them to the decode driver."""
        channels = list(range(self.hw.channels)) if channels is None else channels
        for index, case in enumerate(cases):
            case.channel = channels[index % len(channels)]
        await CaseSequence("decode", cases).start(self.env.decode.sequencer)

    def random_payload(self):
        return self.np_rng.integers(0, 256, bch_ref.DATA_BYTES, dtype=np.uint8)

    async def encode(self, channel, payload):
        req = self.next_req & ((1 << self.hw.req_bits) - 1)
        self.next_req += 1
        case = EncodeCase(channel, req, np.asarray(payload, dtype=np.uint8))
        await CaseSequence("encode", [case]).start(self.env.encode.sequencer)

    def decode_pending(self):
        return self.scoreboard.decode_pending()

    def encode_pending(self):
        return self.env.encode.driver.pending_work()

    def watchdog_cycles(self, count):
        return CYCLES_PER_CODEWORD * (count // self.hw.decoders + 4)

    async def wait_done(self, max_cycles):
        """Cycle watchdog: every queued codeword must finish within max_cycles."""
        start = self.hw.cycle
        while self.decode_pending() or self.encode_pending():
            if self.hw.cycle - start > max_cycles:
                raise AssertionError(
                    f"watchdog: {self.decode_pending()} decodes and {self.encode_pending()} "
                    f"encodes still open after {max_cycles} cycles")
            if self.scoreboard.failures:
                break
            await Timer(POLL_CYCLES * CLOCK_PS, unit="ps")
        # a tail to catch anything sent late
        await Timer(4 * POLL_CYCLES * CLOCK_PS, unit="ps")

    # COVERAGE
    def check_coverage(self, before):
        stalls = self.env.sample_stalls()
        after = cover_hits()
        self.logger.info("stall cycles: %s", ", ".join(f"{name} {count}" for name, count in stalls.items()))
        coverage_db.export_to_xml(filename="coverage.xml")
        missed = [f"{point} {bin_}" for point, bin_ in self.covers
                  if after.get((point, bin_), 0) <= before.get((point, bin_), 0)]
        assert not missed, f"cover bins not hit: {', '.join(missed)}"


# STORED CASES
def mix(values):
    values = (values ^ (values >> np.uint64(30))) * np.uint64(0xBF58476D1CE4E5B9)
    values = (values ^ (values >> np.uint64(27))) * np.uint64(0x94D049BB133111EB)
    return values ^ (values >> np.uint64(31))


def seeded_data(seed):
    """The data bytes of a stored codeword, a counter hash of its seed."""
    start = mix(np.array([seed], dtype=np.uint64))[0]
    counters = np.arange(1, bch_ref.DATA_BYTES // 8 + 1, dtype=np.uint64)
    words = mix(start + counters * GOLDEN_GAMMA)
    return words.astype("<u8").view(np.uint8)


def read_cases(name):
    """Seed, error count and error positions of every codeword of a stored set."""
    rows = []
    for line in (CASES / name).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        seed, errors, *positions = (int(field) for field in line.split())
        if len(positions) != errors or len(set(positions)) != errors \
                or any(not 0 <= position < bch_ref.CW_BITS for position in positions):
            raise ValueError(f"{name}: codeword {seed} lists {len(positions)} positions for {errors} errors")
        rows.append((seed, np.asarray(positions, dtype=int)))
    return rows


# TESTS
@pyuvm.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
class encode_matches_galois(BchTest):
    """Parity of random, all-zero and all-one data from every channel, with stalls."""

    seed = 11
    covers = (("bch.stall", "encoder output"), ("bch.stall", "wbuf read"), ("bch.stall", "wbuf data"))

    async def body(self):
        driver = self.env.encode.driver
        driver.enc_ready_rate = 0.7
        driver.wbuf_rd_ready_rate = 0.5
        driver.wbuf_data_rate = 0.8
        payloads = [np.zeros(bch_ref.DATA_BYTES, dtype=np.uint8),
                    np.full(bch_ref.DATA_BYTES, 0xFF, dtype=np.uint8)]
        payloads += [self.random_payload() for _ in range(22)]
        for index, payload in enumerate(payloads):
            await self.encode(index % self.hw.channels, payload)
        await self.wait_done(CYCLES_PER_CODEWORD * (len(payloads) + 4))
        self.scoreboard.check_encodes("encode")

        driver.enc_ready_rate = driver.wbuf_rd_ready_rate = driver.wbuf_data_rate = 1.0
        start = self.hw.cycle
        count = 4 * self.hw.channels
        for index in range(count):
            await self.encode(index % self.hw.channels, self.random_payload())
        await self.wait_done(CYCLES_PER_CODEWORD * (count + 4))
        self.scoreboard.check_encodes("encode at full rate")
        self.logger.info("encoder: %d codewords in %d cycles", count, self.hw.cycle - start)


@pyuvm.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
class directed_error_patterns(BchTest):
    """First and last bit, parity-only errors, the last beat, and exactly t errors."""

    seed = 12
    covers = tuple(("bch.decode.errors", span) for span in ((0, 0), (1, 1), (40, 40), (41, 41))) + tuple(
        ("bch.decode.region", region) for region in REGION_BINS)

    async def body(self):
        rng = self.np_rng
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
            ("both ends and t-2 more", [0, last] + list(rng.choice(np.arange(1, last), 38, replace=False))),
            ("first parity bit", [bch_ref.DATA_BITS]),
            ("last data bit", [bch_ref.DATA_BITS - 1]),
            ("t+1 errors", rng.choice(bch_ref.CW_BITS, 41, replace=False)),
        ]
        messages = rng.integers(0, 2, (len(patterns), bch_ref.DATA_BITS), dtype=np.uint8)
        messages[0] = 0
        messages[1] = 1
        codewords = bch_ref.encode(messages)
        positions = [np.asarray(pattern, dtype=int) for _, pattern in patterns]
        cases = self.build_cases(messages, codewords, positions, "correct", labels=[name for name, _ in patterns])
        cases[-1].expect = "fail"
        await self.decode(cases)
        await self.wait_done(self.watchdog_cycles(len(cases)))
        self.scoreboard.check_decodes("directed errors")


@pyuvm.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
class erased_codewords(BchTest):
    """All-0xFF codewords keep meta.erased and get galois's verdict."""

    seed = 13
    covers = tuple(("bch.decode.erased", name) for name in ERASED_BINS)

    async def body(self):
        cases = []
        for zeros in (0, 0, 3):
            bits = np.ones(bch_ref.CW_BITS, dtype=np.uint8)
            bits[self.np_rng.choice(bch_ref.CW_BITS, zeros, replace=False)] = 0
            case = DecodeCase(meta=self.new_meta(erased=True), words=words_of(bch_ref.bits_to_beats(bits)[0]),
                              data=None, errors=0, expect="galois", received_bits=bits,
                              label=f"erased with {zeros} zero bits", erased=True)
            settle_with_galois(case)
            self.logger.info("%s: galois says %s", case.label, case.expect)
            cases.append(case)
        await self.decode(cases, channels=[2 % self.hw.channels, 6 % self.hw.channels, 2 % self.hw.channels])
        await self.wait_done(self.watchdog_cycles(len(cases)))
        self.scoreboard.check_decodes("erased")


@pyuvm.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
class throughput_back_to_back(BchTest):
    """Every channel keeps a codeword ready; each decoder must reach 7 bytes a cycle."""

    seed = 14
    covers = (("bch.stall", "decoder input"),)

    async def body(self):
        count = 24 * self.hw.decoders
        await self.decode(self.random_cases(count, 0, 40, "correct"))
        await self.wait_done(self.watchdog_cycles(count))
        self.scoreboard.check_decodes("throughput")
        rates = self.scoreboard.throughput()
        for decoder in range(self.hw.decoders):
            rate = rates.get(decoder, 0.0)
            self.logger.info("decoder %d: %.3f bytes a cycle", decoder, rate)
            assert rate >= THROUGHPUT_TARGET, f"decoder {decoder}: {rate:.3f} bytes a cycle"


@pyuvm.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
class backpressure_and_gaps(BchTest):
    """Stalls on every output, gaps between codewords, mixed verdicts from every channel."""

    seed = 15
    covers = (("bch.stall", "dma"), ("bch.stall", "recover"), ("bch.stall", "source gap"))

    async def body(self):
        self.env.set_stalls(dma_ready=45, recover_ready=30, gap_max=40)
        cases = self.random_cases(48, 0, 40, "correct") + self.random_cases(16, 41, 60, "fail")
        self.rng.shuffle(cases)
        await self.decode(cases)
        await self.wait_done(3 * self.watchdog_cycles(len(cases)))
        self.scoreboard.check_decodes("backpressure")


@pyuvm.test(timeout_time=TEST_TIMEOUT_MS, timeout_unit="ms")
class reset_in_traffic(BchTest):
    """Reset in mid-codeword on both sides, then traffic offered from the first cycle after it."""

    seed = 16

    async def body(self):
        channels = self.hw.channels
        await self.decode(self.random_cases(3 * channels, 0, 40, "correct"))
        for channel in range(channels):
            await self.encode(channel, self.random_payload())
        await Timer(420 * CLOCK_PS, unit="ps")
        assert self.decode_pending() and self.encode_pending(), "traffic ended before the reset"

        async def traffic():
            await self.decode(self.random_cases(2 * channels, 0, 40, "correct"))
            for channel in range(channels):
                await self.encode(channel, self.random_payload())

        await self.reset(cycles=3, traffic=traffic)
        await self.wait_done(self.watchdog_cycles(2 * channels) + CYCLES_PER_CODEWORD * channels)
        self.scoreboard.check_decodes("after reset")
        self.scoreboard.check_encodes("after reset")


@pyuvm.test(timeout_time=LONG_TEST_TIMEOUT_MS, timeout_unit="ms")
class correctable_up_to_t(BchTest):
    """2,000 codewords with 0 to 40 errors: original data back, exact counts."""

    seed = 21
    covers = tuple(("bch.decode.errors", span) for span in ERROR_BINS[:4]) + tuple(
        ("bch.decode.region", region) for region in REGION_BINS[1:])

    async def body(self):
        count = 2000
        await self.decode(self.stored_cases("bch_correctable.txt", count, 0, 40, "correct"))
        await self.wait_done(self.watchdog_cycles(count))
        self.scoreboard.check_decodes("0 to 40 errors")
        for decoder, rate in sorted(self.scoreboard.throughput().items()):
            self.logger.info("decoder %d: %.3f bytes a cycle", decoder, rate)


@pyuvm.test(timeout_time=LONG_TEST_TIMEOUT_MS, timeout_unit="ms")
class uncorrectable_beyond_t(BchTest):
    """2,000 codewords with 41 to 60 errors: each flagged, no data, miscorrections listed."""

    seed = 22
    covers = tuple(("bch.decode.errors", span) for span in ERROR_BINS[4:])

    async def body(self):
        count = 2000
        await self.decode(self.stored_cases("bch_uncorrectable.txt", count, 41, 60, "fail"))
        await self.wait_done(self.watchdog_cycles(count))
        self.scoreboard.check_decodes("41 to 60 errors")


@pyuvm.test()
class coverage_closed(BchTest):
    """Every bin of every cover point was hit by the tests before this one."""

    async def body(self):
        hits = cover_hits()
        missed = [f"{point} {bin_}" for (point, bin_), count in sorted(hits.items(), key=str) if not count]
        self.logger.info("%d of %d cover bins hit", len(hits) - len(missed), len(hits))
        expected = len(ERROR_BINS) + len(REGION_BINS) + len(ERASED_BINS) + len(STALL_BINS)
        assert len(hits) == expected, f"{len(hits)} cover bins known, expected {expected}"
        assert not missed, f"cover bins never hit: {', '.join(missed)}"
