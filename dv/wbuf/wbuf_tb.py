import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiRam

from wbuf_model import NUM_SLOTS, SECTORS_PER_WL, ModelError, WbufModel

# FIELD LAYOUTS (default build, most significant field first)
WIN_W = 7
CHUNK_IDX_W = 3 + 2 + 10
SECTOR_W = 10
SLOT_W = 13
OP_W = 10
WL_W = 6
DATA_W = 128
SLOT_BEATS = 256
CW_BEATS = 64
BEAT_BYTES = DATA_W // 8

LOOKUP_REQ = [("window", WIN_W), ("chunk", CHUNK_IDX_W), ("sector", SECTOR_W)]
LOOKUP_RSP = [("hit", 1), ("slot", SLOT_W)]
RESERVE = [("op", OP_W), ("window", WIN_W), ("wl", WL_W), ("index", 4), ("slot", SLOT_W)]
DRAM_WR = [("slot", SLOT_W), ("beat", 8), ("data", DATA_W), ("last", 1), ("cancel", 1)]
DRAM_RD = [("slot", SLOT_W), ("ctx", 16)]
FILL_DONE = [("op", OP_W), ("failed", 1), ("copy_source", 1)]
SLOT_COPY = [("kind", 2), ("source", SLOT_W), ("dest", SLOT_W)]
SCOPY_COPY = 0
SCOPY_DROP_SOURCE = 1
SCOPY_CANCEL_DEST = 2
WINDOW = [("window", WIN_W), ("chunk", CHUNK_IDX_W)]
WBUF_EVENT = [("kind", 2), ("op", OP_W), ("window", WIN_W), ("chunk", CHUNK_IDX_W)]
ENC_REQ = [("op", OP_W), ("index", 4), ("cw", 2), ("source", 2)]
SLOT = [("slot", SLOT_W)]

WEV_PROGRAM_PASS = 0
WEV_PROGRAM_FAIL = 1
WEV_ERASE_START = 2
WEV_RESERVE_CANCEL = 3

CLOCK_NS = 10
HORIZON = 320          # cycles the checker lags behind the simulation
LATENCY = 300          # cycles within which a zero count must free its slot
LOOKUP_WINDOW = 200    # cycles around a lookup in which a window change may apply


def pack(fields, values):
    word = 0
    for name, width in fields:
        value = values.get(name, 0)
        assert 0 <= value < (1 << width), f"{name}={value} does not fit {width} bits"
        word = (word << width) | value
    return word


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


class Source:
    """Drives one valid/ready input of the DUT from a queue, valid held until taken."""

    def __init__(self, tb, prefix, data, fields, rate=1.0, on_accept=None):
        self.tb = tb
        self.valid = getattr(tb.dut, f"{prefix}_valid")
        self.data = getattr(tb.dut, data) if data else None
        self.fields = fields
        self.ready = None
        self.rate = rate
        self.on_accept = on_accept
        self.queue = collections.deque()
        self.item = None

    def drive(self):
        if self.item is None and self.queue and self.tb.rng.random() < self.rate:
            self.item = self.queue.popleft()
        self.valid.value = int(self.item is not None)
        if self.item is not None and self.data is not None:
            self.data.value = pack(self.fields, self.item)

    def sample(self, cycle):
        if self.item is not None and int(self.ready.value):
            item, self.item = self.item, None
            if self.on_accept:
                self.on_accept(cycle, item)

    @property
    def idle(self):
        return self.item is None and not self.queue


class Sink:
    """Takes one valid/ready output of the DUT with a random ready."""

    def __init__(self, tb, valid, data, ready, fields, rate, on_data):
        self.tb = tb
        self.valid = getattr(tb.dut, valid)
        self.data = [getattr(tb.dut, name) for name in data]
        self.ready = getattr(tb.dut, ready)
        self.fields = fields
        self.rate = rate
        self.on_data = on_data
        self.ready_now = 0

    def drive(self):
        self.ready_now = int(self.tb.rng.random() < self.rate)
        self.ready.value = self.ready_now

    def sample(self, cycle):
        if self.ready_now and int(self.valid.value):
            values = [int(handle.value) for handle in self.data]
            self.on_data(cycle, *values)


class FillState:
    def __init__(self):
        self.sent = 0          # data beats taken by the DUT
        self.acked = 0         # beats covered by write responses
        self.terminal = None   # "last" or "cancel" once the fill has ended on the port
        self.done = False
        self.content = {}      # beat -> data


class WbufTb:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = WbufModel(latency=LATENCY, lookup_window=LOOKUP_WINDOW)
        self.cycle = 0
        self.log = collections.deque()
        self.pool = collections.deque()
        self.fills = {}
        self.held_beats = {}   # slot -> beats waiting for the slot's reserve to be taken
        self.awaiting_reserve = set()
        self.aw_bursts = collections.deque()
        self.lookups = collections.deque()
        self.fill_reports = {}
        self.releases = collections.deque()
        self.done_ops = collections.Counter()   # done notices seen per op
        self.dma_reads = collections.deque()
        self.enc_reads = collections.deque()
        self.dma_beat = 0
        self.enc_beat = 0
        self.dma_reads_done = 0
        self.enc_reads_done = 0
        self.failure = None
        self.answers = collections.deque()
        self.last_answer = None
        self.copy_sources = {}      # slot copy destination -> source
        self.fill_copy_source = {}  # op -> copy-source flag of its fill report
        self.open = {}       # window -> chunk, while the testbench writes it
        self.passed = {}     # window -> word lines passed
        self.attached = {}   # window -> chunk of its last attach taken

        self.lookup = Source(self, "vector_wbuf_lookup", "vector_wbuf_lookup", LOOKUP_REQ, on_accept=self._lookup_taken)
        self.slot_copy = Source(self, "vector_wbuf_copy", "vector_wbuf_copy", SLOT_COPY,
                                on_accept=self._slot_copy_taken)
        self.copy_wr = Source(self, "dma_wbuf_copy_wr", "dma_wbuf_copy_wr", DRAM_WR, on_accept=self._beat_taken)
        self.reserve = Source(self, "vector_wbuf_reserve", "vector_wbuf_reserve", RESERVE, on_accept=self._reserve_taken)
        self.dma_wr = Source(self, "dma_wbuf_wr", "dma_wbuf_wr", DRAM_WR, on_accept=self._beat_taken)
        self.dma_rd = Source(self, "dma_wbuf_rd", "dma_wbuf_rd", DRAM_RD,
                             on_accept=lambda c, i: self.dma_reads.append(i["slot"]))
        self.drop = Source(self, "dma_wbuf_drop", "dma_wbuf_drop_slot", SLOT,
                           on_accept=lambda c, i: self.post(c, self.model.reader_drop, c, i["slot"]))
        self.enc_rd = Source(self, "bch_wbuf_rd", "bch_wbuf_rd_req", ENC_REQ, on_accept=self._enc_taken)
        self.attach = Source(self, "chunk_wbuf_attach", "chunk_wbuf_attach", WINDOW, on_accept=self._attach_taken)
        self.event = Source(self, "recover_wbuf_ev", "recover_wbuf_ev", WBUF_EVENT, on_accept=self._event_taken)
        readies = {
            self.lookup: "wbuf_vector_lookup_ready",
            self.slot_copy: "wbuf_vector_copy_ready",
            self.copy_wr: "wbuf_dma_copy_wr_ready",
            self.reserve: "wbuf_vector_reserve_ready",
            self.dma_wr: "wbuf_dma_wr_ready",
            self.dma_rd: "wbuf_dma_rd_ready",
            self.drop: "wbuf_dma_drop_ready",
            self.enc_rd: "wbuf_bch_rd_ready",
            self.attach: "wbuf_chunk_attach_ready",
            self.event: "wbuf_recover_ev_ready",
        }
        for source, ready in readies.items():
            source.ready = getattr(dut, ready)
        self.sources = list(readies)

        self.slot_sink = Sink(self, "wbuf_vector_slot_valid", ["wbuf_vector_slot"], "vector_wbuf_slot_ready", SLOT, 1.0,
                              self._slot_offered)
        self.dma_data = Sink(self, "wbuf_dma_data_valid", ["wbuf_dma_data", "wbuf_dma_data_last"],
                             "dma_wbuf_data_ready", None, 1.0, self._dma_data)
        self.enc_data = Sink(self, "wbuf_bch_data_valid", ["wbuf_bch_data", "wbuf_bch_data_last"],
                             "bch_wbuf_data_ready", None, 1.0, self._enc_data)
        self.fill_sink = Sink(self, "wbuf_sched_fill_valid", ["wbuf_sched_fill"], "sched_wbuf_fill_ready", FILL_DONE,
                              1.0, self._fill_reported)
        self.release_sink = Sink(self, "wbuf_chunk_release_valid", ["wbuf_chunk_release"], "chunk_wbuf_release_ready",
                                 WINDOW, 1.0, self._released)
        self.sinks = [self.slot_sink, self.dma_data, self.enc_data, self.fill_sink, self.release_sink]

        self.ram = AxiRam(AxiBus.from_prefix(dut, "m_dram"), dut.clk, dut.rst_n, reset_active_level=False,
                          size=NUM_SLOTS * 4096)

    # START AND RUN
    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.regs_all_ctrl.value = 0
        for source in self.sources:
            source.valid.value = 0
        for sink in self.sinks:
            sink.ready.value = 0
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 4)
        dut.rst_n.value = 1
        cocotb.start_soon(self._run())

    def set_backpressure(self, ready_rate, dram_pause):
        for sink in (self.dma_data, self.enc_data, self.fill_sink, self.release_sink):
            sink.rate = ready_rate
        rng = random.Random(self.rng.random())

        def pauses():
            while True:
                yield rng.random() < dram_pause

        for channel in (self.ram.write_if.aw_channel, self.ram.write_if.w_channel, self.ram.write_if.b_channel,
                        self.ram.read_if.ar_channel, self.ram.read_if.r_channel):
            channel.set_pause_generator(pauses())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            for source in self.sources:
                source.drive()
            for sink in self.sinks:
                sink.drive()
            await ReadOnly()
            cycle = self.cycle
            # outputs before inputs, so a free is never explained by a same-cycle input
            for sink in self.sinks:
                sink.sample(cycle)
            if int(dut.wbuf_vector_lookup_rsp_valid.value):
                rsp = unpack(LOOKUP_RSP, int(dut.wbuf_vector_lookup_rsp.value))
                if not self.lookups:
                    self.fail(f"cycle {cycle}: lookup answer without a lookup")
                else:
                    self.lookups.popleft()["rsp"] = rsp
                    self.last_answer = rsp
                    self.answers.append(rsp)
            if int(dut.wbuf_recover_op_done_valid.value):
                op = int(dut.wbuf_recover_op_done.value)
                self.done_ops[op] += 1
                self.post(cycle, self.model.op_done, cycle, op)
            self._watch_writes(cycle)
            for source in self.sources:
                source.sample(cycle)
            self._check(cycle - HORIZON)

    def fail(self, message):
        if self.failure is None:
            self.failure = message

    def post(self, cycle, function, *args):
        self.log.append((cycle, function, args))

    def _check(self, upto):
        try:
            while self.log and self.log[0][0] <= upto:
                _, function, args = self.log[0]
                if function == self.model.lookup and args[-1].get("rsp") is None:
                    raise ModelError(f"cycle {args[0]}: lookup not answered after {HORIZON} cycles")
                self.log.popleft()
                if function == self.model.lookup:
                    cycle, window, chunk, sector, request = args
                    function(cycle, window, chunk, sector, bool(request["rsp"]["hit"]), request["rsp"]["slot"])
                else:
                    function(*args)
            if upto > 0:
                self.model.check_late(upto)
        except ModelError as error:
            self.fail(str(error))

    # INPUT HOOKS
    def _lookup_taken(self, cycle, item):
        request = dict(item)
        self.lookups.append(request)
        self.post(cycle, self.model.lookup, cycle, item["window"], item["chunk"], item["sector"], request)

    def _reserve_taken(self, cycle, item):
        self.fills[item["slot"]] = FillState()
        self.awaiting_reserve.discard(item["slot"])
        self.dma_wr.queue.extend(self.held_beats.pop(item["slot"], []))
        self.post(cycle, self.model.reserve, cycle, item["op"], item["window"], item["wl"], item["index"], item["slot"])

    def _beat_taken(self, cycle, item):
        state = self.fills[item["slot"]]
        if item["cancel"]:
            state.terminal = "cancel"
        else:
            state.sent += 1
            state.content[item["beat"]] = item["data"]
            if item["last"]:
                state.terminal = "last"
        self._fill_progress(cycle, item["slot"], state)

    def _fill_progress(self, cycle, slot, state):
        if state.terminal and not state.done and state.acked == state.sent:
            state.done = True
            self.post(cycle, self.model.fill_end, cycle, slot, state.terminal == "cancel")
            # A slot copy has read all of its source once its destination is written.
            source = self.copy_sources.pop(slot, None)
            if source is not None:
                self.post(cycle, self.model.reader_drop, cycle, source)

    # A slot copy writes the source's content to the destination as one
    # whole fill, a destination cancel ends the fill without data, and a
    # source drop ends a reader reference.
    def _slot_copy_taken(self, cycle, item):
        if item["kind"] == SCOPY_COPY:
            state = self.fills[item["dest"]]
            state.content = dict(self.fills[item["source"]].content)
            state.sent = SLOT_BEATS
            state.terminal = "last"
            self.copy_sources[item["dest"]] = item["source"]
            self._fill_progress(cycle, item["dest"], state)
        elif item["kind"] == SCOPY_CANCEL_DEST:
            state = self.fills[item["dest"]]
            state.terminal = "cancel"
            self._fill_progress(cycle, item["dest"], state)
        else:
            self.post(cycle, self.model.reader_drop, cycle, item["source"])

    def _attach_taken(self, cycle, item):
        self.attached[item["window"]] = item["chunk"]
        self.post(cycle, self.model.attach, cycle, item["window"], item["chunk"])

    def _event_taken(self, cycle, item):
        if item["kind"] == WEV_PROGRAM_PASS:
            self.post(cycle, self.model.program_pass, cycle, item["op"], item["window"], item["chunk"])
        elif item["kind"] == WEV_ERASE_START:
            self.post(cycle, self.model.erase_start, cycle, item["window"], item["chunk"])
        else:
            self.post(cycle, self.model.drop_op, cycle, item["op"])

    def _enc_taken(self, cycle, item):
        self.enc_reads.append(item)

    # OUTPUT HOOKS
    def _slot_offered(self, cycle, slot):
        self.pool.append(slot)
        self.post(cycle, self.model.slot_offered, cycle, slot)

    def _fill_reported(self, cycle, word):
        values = unpack(FILL_DONE, word)
        self.fill_reports[values["op"]] = bool(values["failed"])
        self.fill_copy_source[values["op"]] = bool(values["copy_source"])
        self.post(cycle, self.model.fill_reported, cycle, values["op"], bool(values["failed"]))

    def _released(self, cycle, word):
        values = unpack(WINDOW, word)
        self.releases.append(values["window"])
        self.post(cycle, self.model.released, cycle, values["window"], values["chunk"])

    def _expect_beat(self, cycle, slot, beat, data, name):
        state = self.fills.get(slot)
        want = state.content.get(beat) if state else None
        if want is not None and want != data:
            self.fail(f"cycle {cycle}: {name} slot {slot} beat {beat} read {data:#x}, wrote {want:#x}")

    def _dma_data(self, cycle, data, last):
        if not self.dma_reads:
            self.fail(f"cycle {cycle}: buffer read data without a request")
            return
        slot = self.dma_reads[0]
        self._expect_beat(cycle, slot, self.dma_beat, data, "buffer read")
        if bool(last) != (self.dma_beat == SLOT_BEATS - 1):
            self.fail(f"cycle {cycle}: buffer read last flag on beat {self.dma_beat}")
        self.dma_beat = (self.dma_beat + 1) % SLOT_BEATS
        if self.dma_beat == 0:
            self.dma_reads.popleft()
            self.dma_reads_done += 1

    def _enc_data(self, cycle, data, last):
        if not self.enc_reads:
            self.fail(f"cycle {cycle}: encoder data without a request")
            return
        request = self.enc_reads[0]
        slot = request["slot_expected"]
        self._expect_beat(cycle, slot, request["cw"] * CW_BEATS + self.enc_beat, data, "encoder read")
        if bool(last) != (self.enc_beat == CW_BEATS - 1):
            self.fail(f"cycle {cycle}: encoder last flag on beat {self.enc_beat}")
        self.enc_beat = (self.enc_beat + 1) % CW_BEATS
        if self.enc_beat == 0:
            self.enc_reads.popleft()
            self.enc_reads_done += 1

    # DRAM WRITES
    # The fill reference ends when the write response of the fill's last
    # beats arrives, or, for a cancel, once every beat sent before it is
    # acknowledged. Responses come back in burst order.
    def _watch_writes(self, cycle):
        dut = self.dut
        if int(dut.m_dram_awvalid.value) and int(dut.m_dram_awready.value):
            address = int(dut.m_dram_awaddr.value)
            self.aw_bursts.append((address >> 12, int(dut.m_dram_awlen.value) + 1))
        if int(dut.m_dram_bvalid.value) and int(dut.m_dram_bready.value):
            if not self.aw_bursts:
                self.fail(f"cycle {cycle}: write response without a burst")
                return
            slot, beats = self.aw_bursts.popleft()
            state = self.fills[slot]
            state.acked += beats
            self._fill_progress(cycle, slot, state)

    # STIMULUS HELPERS
    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def wait_for(self, condition, limit=20000, what="condition"):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what}")

    async def wait_init(self):
        await self.wait_for(lambda: len(self.pool) == NUM_SLOTS and self.cycle > 8, limit=2 * NUM_SLOTS + 400,
                            what="the free list to fill")

    def take_slots(self, count):
        return [self.pool.popleft() for _ in range(count)]

    def reserve_wl(self, op, window, wl, reverse=False, shuffle=False):
        """Reserve a word line, its sectors in index order or, to stress the op records, backwards or shuffled."""
        slots = self.take_slots(SECTORS_PER_WL)
        self.awaiting_reserve.update(slots)
        order = list(reversed(range(SECTORS_PER_WL))) if reverse else list(range(SECTORS_PER_WL))
        if shuffle:
            self.rng.shuffle(order)
        for index in order:
            self.reserve.queue.append({"op": op, "window": window, "wl": wl, "index": index, "slot": slots[index]})
        return slots

    def fill(self, slot, beats, cancel=False):
        """Queue a fill of the given beat numbers, the last marked, or a cancel after them.

        As in the controller, the data of a slot starts only once its reserve
        has been taken.
        """
        queue = self.held_beats.setdefault(slot, []) if slot in self.awaiting_reserve else self.dma_wr.queue
        for position, beat in enumerate(beats):
            last = (position == len(beats) - 1) and not cancel
            data = self.rng.getrandbits(DATA_W)
            queue.append({"slot": slot, "beat": beat, "data": data, "last": int(last), "cancel": 0})
        if cancel:
            queue.append({"slot": slot, "beat": 0, "data": 0, "last": 1, "cancel": 1})

    def short_fill(self, slot):
        start = self.rng.randrange(0, SLOT_BEATS - 20)
        self.fill(slot, list(range(start, start + self.rng.randrange(1, 20))))

    async def wait_fill(self, op):
        await self.wait_for(lambda: op in self.fill_reports, what=f"fill of op {op}")
        return self.fill_reports.pop(op)

    async def wait_done(self, op, count=1):
        """Wait for the count-th done notice of an op since the start."""
        await self.wait_for(lambda: self.done_ops[op] >= count, what=f"done notice of op {op}")

    def send_event(self, kind, op, window, chunk=None):
        """Queue a buffer event; its chunk defaults to the window's newest attach."""
        if chunk is None:
            queued = [item["chunk"] for item in self.attach.queue if item["window"] == window]
            chunk = queued[-1] if queued else self.attached[window]
        self.event.queue.append({"kind": kind, "op": op, "window": window, "chunk": chunk})

    def send_lookup(self, window, chunk, sector):
        self.lookup.queue.append({"window": window, "chunk": chunk, "sector": sector})

    def enc_read(self, op, index, cw, slot):
        self.enc_rd.queue.append({"op": op, "index": index, "cw": cw})
        # the expected slot rides along in the testbench's own queue entry
        self.enc_rd.queue[-1]["slot_expected"] = slot

    async def finish(self):
        """Drain every queue, let the DUT go idle, then run the checks to the end."""
        await self.wait_for(lambda: all(source.idle for source in self.sources) and not self.dma_reads
                            and not self.enc_reads, what="stimulus to drain")
        await self.wait_for(lambda: int(self.dut.wbuf_regs_idle.value), what="the buffer to go idle")
        await self.cycles(HORIZON + LATENCY + 10)
        self._check(self.cycle)
        model = self.model
        self.dut._log.info("checked: %d frees, %d lookup hits, %d misses, %d buffer reads, %d codeword reads",
                           model.frees, model.hits, model.misses, self.dma_reads_done, self.enc_reads_done)
        if self.failure:
            raise AssertionError(self.failure)
