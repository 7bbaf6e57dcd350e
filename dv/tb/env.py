import dataclasses
import logging
import os
import pathlib
import random

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge, Timer

from . import coverage
from .axi import AxiSlaveModel
from .config import (CLOCK_PERIOD_PS, HOST_PAGE, LID_CHUNK_INFO, OPC_CHUNK_RESET, OPC_VECTOR_READ, OPC_VECTOR_WRITE,
                     REG_CHAN_BUSY, REG_ERASED_LIMIT, REG_PAIRED_ERASES, REG_PAIRED_PROGRAMS, REG_POLL_DELAY_ERASE,
                     REG_POLL_DELAY_PROG, REG_POLL_DELAY_READ, REG_POLL_INTERVAL, REG_RETRY_LEVELS, REG_RETRY_OFFSET,
                     SECTOR_BYTES, VENDOR_RESET_VALUES, build_from_plusargs, status_name)
from .config import OPC_VECTOR_COPY
from .image import MediaImage, sector_pattern
from .memory import FlatMemory, SparseMemory
from .model import Model
from .nand import DieTiming, NandArray
from .nvme import Buffer, Command, NvmeHost
from .regs import RegisterAgent
from .scoreboard import Scoreboard
from .ticker import Ticker, cycle_now

DRAM_BYTES = 32 << 20
LOG_DESCRIPTOR = 32
LOG_CHUNK_MAX = 4096


class WatchdogTimeout(Exception):
    pass


class MediaEvents:
    """Fans die events out to the scoreboard and the test."""

    def __init__(self, env):
        self.env = env
        self.listeners = []

    def _send(self, name, *args):
        for listener in self.listeners:
            method = getattr(listener, name, None)
            if method is not None:
                method(*args)

    def page_read(self, *args):
        self._send("page_read", *args)

    def transfer_start(self, *args):
        self._send("transfer_start", *args)

    def program(self, *args):
        self._send("program", *args)

    def program_page(self, *args):
        self._send("program_page", *args)

    def erase(self, *args):
        self._send("erase", *args)

    def feature(self, *args):
        self._send("feature", *args)

    def torn(self, *args):
        self._send("torn", *args)


# Objects that outlive one test. A test that ends with every check passed
# and every chunk it wrote reset leaves them here, and the next test takes
# over the running controller with a controller reset instead of rst_n and
# a full scan of the media.
SESSION = {"clean": False}


class HostMemoryAgent(pyuvm.uvm_component):
    def build_phase(self):
        env = self.parent
        if env.reuse:
            self.memory = SESSION["host_memory"]
            self.axi = SESSION["host_axi"]
            return
        self.memory = SparseMemory()
        self.axi = AxiSlaveModel(env.tb, "host", self.memory, random.Random(env.seed + 1), env.fail,
                                 name="host memory", max_reads=32, unique_read_ids=True)


class DramAgent(pyuvm.uvm_component):
    def build_phase(self):
        env = self.parent
        if env.reuse:
            self.memory = SESSION["dram"]
            self.axi = SESSION["dram_axi"]
            return
        self.memory = FlatMemory(DRAM_BYTES)
        self.axi = AxiSlaveModel(env.tb, "dram", self.memory, random.Random(env.seed + 2), env.fail,
                                 name="DRAM", address_limit=DRAM_BYTES)


class NandAgent(pyuvm.uvm_component):
    def build_phase(self):
        env = self.parent
        if env.reuse:
            self.array = SESSION["nand"]
            for die in self.array.all_dies():
                die.events = env.events
            for channel in self.array.channels:
                channel.events = env.events
                channel.command_listeners = []
            return
        self.array = NandArray(env.tb, env.build, env.timing, random.Random(env.seed + 3), env.fail, env.events)


class RegisterComponent(pyuvm.uvm_component):
    def build_phase(self):
        self.agent = RegisterAgent(self.parent.tb, self.parent.fail)


class SmEnv(pyuvm.uvm_env):
    """Host, DRAM and NAND models, register agent, NVMe host and checkers."""

    def __init__(self, name, parent, timing=None):
        self.timing = timing or DieTiming()
        super().__init__(name, parent)

    def build_phase(self):
        self.tb = cocotb.top
        self.log = logging.getLogger("cocotb.tb")
        self.seed = cocotb.RANDOM_SEED
        self.rng = random.Random(self.seed)
        self.build = build_from_plusargs()
        self._check_build()
        self.reuse = SESSION["clean"] and not getattr(self.parent, "fresh", False)
        SESSION["clean"] = False
        self.events = MediaEvents(self)
        self.host_agent = HostMemoryAgent("host_memory", self)
        self.dram_agent = DramAgent("dram", self)
        self.nand_agent = NandAgent("nand", self)
        self.register_component = RegisterComponent("regs", self)
        self.scoreboard = Scoreboard("scoreboard", self)
        self.vendor = SESSION["model"].vendor if self.reuse else {"erased_limit": 16, "retry_levels": 0,
                                                                   "retry_offsets": [0] * 8}

    def connect_phase(self):
        self.host_memory = self.host_agent.memory
        self.host_axi = self.host_agent.axi
        self.dram = self.dram_agent.memory
        self.dram_axi = self.dram_agent.axi
        self.nand = self.nand_agent.array
        self.regs = self.register_component.agent
        self.regs.traffic = self.io_outstanding
        if self.reuse:
            self.model = SESSION["model"]
            self.host = SESSION["host"]
            self.host.adopt(self)
        else:
            self.model = Model(self.build, self.nand, self.vendor)
            self.host = NvmeHost(self)
        self.host.listeners.append(self.scoreboard)
        self.events.listeners.append(self.scoreboard)
        self.ticker = Ticker(self.tb)
        self.ticker.add(self.host_axi)
        self.ticker.add(self.dram_axi)
        self.ticker.add(self.nand)

    def _check_build(self):
        tb = self.tb
        channels = len(tb.nand_cle)
        dies = len(tb.nand_ce_n) // channels
        if (channels, dies) != (self.build.channels, self.build.dies):
            raise AssertionError(f"build is {channels} channels of {dies} dies, the testbench was told "
                                 f"{self.build.channels} of {self.build.dies}")

    # CHECK FAILURES
    def fail(self, message):
        self.log.error(message)
        raise AssertionError(message)

    # WATCHDOG
    async def watchdog(self, cycles):
        await Timer(cycles * CLOCK_PERIOD_PS, unit="ps")
        pending = list(self.host.outstanding.values())[:8]
        raise WatchdogTimeout(f"no end after {cycles} cycles; outstanding: {pending}")

    # RESET
    def io_outstanding(self):
        return any(qid for qid, _ in self.host.outstanding)

    async def reset(self, cycles=10, check=True, power_cut=False, clear_port=True):
        tb = self.tb
        if self.io_outstanding():
            coverage.sample_reset("rst_n")
        self.ticker.stop()
        tb.rst_n.value = 0
        if clear_port:
            for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid", "s_axil_bready", "s_axil_rready"):
                getattr(tb, name).value = 0
        if power_cut:
            self.nand.power_cut(cycle_now())
        else:
            self.nand.drop_sequences()
        self.host.forget_interrupts()
        await RisingEdge(tb.clk)
        for _ in range(cycles):
            await RisingEdge(tb.clk)
            if check:
                self.check_reset_outputs()
        self.host_axi.reset_state()
        self.dram_axi.reset_state()
        self.nand.reset_counters()
        tb.rst_n.value = 1
        await RisingEdge(tb.clk)
        SESSION["reset_release"] = cycle_now()
        self.ticker.start()
        for _ in range(3):
            await RisingEdge(tb.clk)

    def check_reset_outputs(self):
        tb = self.tb
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
                     "m_host_awvalid", "m_host_wvalid", "m_host_bready", "m_host_arvalid", "m_host_rready",
                     "m_dram_awvalid", "m_dram_wvalid", "m_dram_bready", "m_dram_arvalid", "m_dram_rready"):
            value = getattr(tb, name).value
            if not value.is_resolvable or int(value) != 0:
                self.fail(f"{name} is {value} while rst_n is low")
        checks = (("nand_ce_n", True), ("nand_we_n", True), ("nand_re_n", True), ("nand_dq_oe", False))
        for name, high in checks:
            value = getattr(tb, name).value
            width = len(value)
            expected = (1 << width) - 1 if high else 0
            if not value.is_resolvable or int(value) != expected:
                self.fail(f"{name} is {value} while rst_n is low")

    # BRING-UP
    def functional_vendor(self):
        timing = self.timing
        return {REG_POLL_DELAY_READ: timing.read, REG_POLL_DELAY_PROG: timing.program,
                REG_POLL_DELAY_ERASE: timing.erase, REG_POLL_INTERVAL: 16}

    async def write_vendor(self, values):
        for address, value in values.items():
            await self.regs.write(address, value)
            if address == REG_ERASED_LIMIT:
                self.vendor["erased_limit"] = value & 0xFF
            elif address == REG_RETRY_LEVELS:
                self.vendor["retry_levels"] = value & 0xF
            elif REG_RETRY_OFFSET <= address < REG_RETRY_OFFSET + 32:
                self.vendor["retry_offsets"][(address - REG_RETRY_OFFSET) // 4] = value & 0xFF

    async def start(self, vendor=None, pairs=None, queue_size=64, scan_limit=None, interrupts=True, ams=0):
        """Reset, then bring the controller up with the scan and queues."""
        if self.reuse:
            return await self.resume(vendor, pairs, queue_size, interrupts, ams)
        await self.reset()
        return await self.bring_up(vendor, pairs, queue_size, scan_limit, interrupts, ams)

    async def resume(self, vendor=None, pairs=None, queue_size=64, interrupts=True, ams=0):
        """Take over the controller of the last test with a controller reset."""
        self.ticker.start()
        self.host.start()
        self.host_axi.set_latency(read=(4, 4), write=(2, 2))
        self.host_axi.set_backpressure()
        self.host_axi.reorder = False
        self.host_axi.clear_errors()
        self.nand.set_pacing("full")
        self.nand.set_timing(**dataclasses.asdict(self.timing))
        await self.host.disable()
        values = dict(VENDOR_RESET_VALUES)
        values.update({REG_RETRY_OFFSET + 4 * level: 0 for level in range(8)})
        values.update(self.functional_vendor() if vendor is None else vendor)
        return await self.bring_up(values, pairs, queue_size, 20_000, interrupts, ams, scan=False)

    async def bring_up(self, vendor=None, pairs=None, queue_size=64, scan_limit=None, interrupts=True,
                       ams=0, scan=True):
        # The rebuild takes about 150 cycles a chunk of a die, so the limit
        # leaves it a margin of more than ten in every build.
        if scan_limit is None:
            scan_limit = 3_000 * self.build.chunks
        self.host.start()
        if not scan:
            self.model.controller_reset()
        await self.write_vendor(self.functional_vendor() if vendor is None else vendor)
        await self.host.setup_admin()
        scan_cycles = await self.host.enable(ams=ams, limit=scan_limit)
        self.log.info("CSTS.RDY after %d cycles", scan_cycles)
        if scan:
            # A chunk taken offline by the record comes back at WP 0, so the
            # pointers seen before rst_n no longer bound the new table.
            self.scoreboard.seen_wp.clear()
            self.model.power_on_scan()
        pairs = self.build.io_queues if pairs is None else pairs
        if interrupts:
            for vector in range(pairs + 1):
                await self.host.program_msix(vector)
        await self.host.create_pairs(pairs, queue_size, interrupts=interrupts)
        return scan_cycles

    # MEDIA IMAGE
    def preload(self, chunks, seed="image"):
        """Give the dies an image of written chunks: (channel, lun, chunk, word lines).

        The image must be in place before the scan. A test that takes over a
        running controller finds the image of its suite already there.
        """
        image = self.model.image
        if image is None:
            if self.reuse:
                self.fail("test setup: a preloaded image needs the scan of a fresh start")
            image = MediaImage(seed)
            self.model.image = image
            for die in self.nand.all_dies():
                die.image = image
        for channel, lun, chunk, wordlines in chunks:
            if self.reuse:
                if image.wordlines.get((channel, lun, chunk)) != wordlines:
                    self.fail(f"test setup: chunk {chunk} of die {channel}.{lun} is not in the suite image")
            else:
                image.add_chunk(channel, lun, chunk, wordlines)
        return image

    def add_bad_blocks(self, chunks):
        for channel, lun, chunk in chunks:
            die = self.nand.die(channel, lun)
            if self.reuse:
                if (chunk // 2, chunk % 2) not in die.bad_blocks:
                    self.fail(f"test setup: chunk {chunk} of die {channel}.{lun} is not a bad block of the suite")
            else:
                die.bad_blocks.add((chunk // 2, chunk % 2))

    # ADDRESSES AND DATA
    def lbas(self, channel, lun, chunk, start, count):
        return [self.build.lba(channel, lun, chunk, sector) for sector in range(start, start + count)]

    def index(self, channel, lun, chunk):
        return self.build.chunk_index(channel, lun, chunk)

    def payload(self, count, *key):
        self.payload_serial = getattr(self, "payload_serial", 0) + 1
        return [sector_pattern(self.seed, self.payload_serial, index, *key) for index in range(count)]

    # I/O
    def lba_list(self, lbas):
        size = 8 * len(lbas)
        address = self.host.alloc(size, align=8)
        if address // HOST_PAGE != (address + size - 1) // HOST_PAGE:
            address = self.host.alloc(size, align=HOST_PAGE)
        for index, lba in enumerate(lbas):
            self.host_memory.write_u64(address + 8 * index, lba)
        return address

    async def io(self, opcode, lbas, datas=None, sqid=1, nsid=1, wait=True, offset=0, list_offset=None,
                 contiguous=False, list_error=False, write_data_errors=(), read_data_errors=(), note="",
                 ring=True, predict=True, list_address=None, flags=0, whole=None):
        count = len(lbas)
        dwords = {12: count - 1}
        buffer = None
        if opcode in (OPC_VECTOR_READ, OPC_VECTOR_WRITE):
            buffer = Buffer(self.host, count * SECTOR_BYTES, offset, list_offset, contiguous)
            if opcode == OPC_VECTOR_WRITE:
                buffer.fill(b"".join(datas))
            else:
                buffer.canary()
            dwords.update({6: buffer.prp1 & 0xFFFFFFFF, 7: buffer.prp1 >> 32,
                           8: buffer.prp2 & 0xFFFFFFFF, 9: buffer.prp2 >> 32})
        if count == 1 and list_address is None:
            dwords.update({10: lbas[0] & 0xFFFFFFFF, 11: lbas[0] >> 32})
        else:
            address = self.lba_list(lbas) if list_address is None else list_address
            dwords.update({10: address & 0xFFFFFFFF, 11: address >> 32})
        dwords[1] = nsid
        command = Command(sqid, opcode, dwords)
        command.flags = flags
        command.data = buffer
        command.entries = count
        command.lbas = list(lbas)
        command.note = note

        def prepare(_command):
            if predict:
                command.expect = self.model.predict(opcode, lbas, datas, nsid, list_error, write_data_errors,
                                                    read_data_errors, whole)

        command.prepare = prepare
        await self.host.submit(command, ring=ring)
        if wait:
            await command.done.wait()
        return command

    async def write(self, lbas, datas, **options):
        return await self.io(OPC_VECTOR_WRITE, lbas, datas, **options)

    async def read(self, lbas, **options):
        return await self.io(OPC_VECTOR_READ, lbas, **options)

    async def chunk_reset(self, lbas, **options):
        return await self.io(OPC_CHUNK_RESET, lbas, **options)

    async def copy(self, sources, destinations, sqid=1, nsid=1, wait=True, list_error=False, note="", ring=True,
                   predict=True, list_addresses=(None, None), prps=(0, 0), whole=None):
        """Vector copy: source list in dwords 10 and 11, destination list in 14 and 15."""
        count = len(sources)
        dwords = {1: nsid, 12: count - 1, 6: prps[0] & 0xFFFFFFFF, 7: prps[0] >> 32, 8: prps[1] & 0xFFFFFFFF,
                  9: prps[1] >> 32}
        for low, lbas, address in ((10, sources, list_addresses[0]), (14, destinations, list_addresses[1])):
            if address is None:
                address = lbas[0] if count == 1 else self.lba_list(lbas)
            dwords.update({low: address & 0xFFFFFFFF, low + 1: address >> 32})
        command = Command(sqid, OPC_VECTOR_COPY, dwords)
        command.entries = count
        command.lbas = list(sources)
        command.destinations = list(destinations)
        command.note = note

        def prepare(_command):
            if predict:
                command.expect = self.model.predict(OPC_VECTOR_COPY, sources, nsid=nsid, list_error=list_error,
                                                    whole=whole, destinations=destinations)

        command.prepare = prepare
        await self.host.submit(command, ring=ring)
        if wait:
            await command.done.wait()
        return command

    def expect_status(self, command, status):
        if command.completion.status != status:
            self.fail(f"{command}: status {status_name(command.completion.status)}, expected {status_name(status)}")

    # CHUNK LOG
    async def check_chunks(self, indices):
        indices = sorted(set(indices))
        position = 0
        while position < len(indices):
            first = indices[position]
            last = first
            while position < len(indices) and indices[position] < first + LOG_CHUNK_MAX // LOG_DESCRIPTOR:
                last = indices[position]
                position += 1
            length = (last - first + 1) * LOG_DESCRIPTOR
            command, data = await self.host.get_log(LID_CHUNK_INFO, first * LOG_DESCRIPTOR, length)
            if command.status:
                self.fail(f"chunk log read at chunk {first} failed with {status_name(command.status)}")
            for index in range(first, last + 1):
                if index in indices:
                    offset = (index - first) * LOG_DESCRIPTOR
                    self.scoreboard.check_descriptor(index, data[offset:offset + LOG_DESCRIPTOR])

    # CHANNEL BUSY COUNTERS
    async def wait_nand_idle(self, quiet=200, limit=2_000_000):
        start = cycle_now()
        last_activity = cycle_now()
        active = self.nand.active
        while cycle_now() - last_activity < quiet:
            await RisingEdge(self.tb.clk)
            if active.get() or self.nand.driving:
                last_activity = cycle_now()
            if cycle_now() - start > limit:
                self.fail("NAND buses did not go quiet")

    async def check_chan_busy(self):
        await self.wait_nand_idle()
        for channel in self.nand.channels:
            value = await self.regs.read(REG_CHAN_BUSY + 4 * channel.index)
            expected = channel.busy_cycles & 0xFFFFFFFF
            if value != expected:
                self.fail(f"CHAN_BUSY {channel.index} reads {value}, the die model counted {expected}")
        counts = self.nand.paired_counts()
        names = {REG_PAIRED_PROGRAMS: "PAIRED_PROGRAMS", REG_PAIRED_ERASES: "PAIRED_ERASES"}
        for (address, name), expected in zip(names.items(), counts):
            value = await self.regs.read(address)
            if value != expected & 0xFFFFFFFF:
                self.fail(f"{name} reads {value}, the die models saw {expected} two-plane operations")

    # END OF TEST
    async def quiesce(self):
        for command in list(self.host.outstanding.values()):
            await command.done.wait()

    async def finish(self, chan_busy=True, reusable=True):
        await self.quiesce()
        if self.host.outstanding:
            self.fail(f"commands without a completion: {list(self.host.outstanding.values())[:8]}")
        await self.check_interrupts()
        if reusable:
            await self.release_chunks()
        if chan_busy:
            await self.check_chan_busy()
        self.export_coverage()
        if reusable:
            SESSION.update(clean=True, host_memory=self.host_memory, host_axi=self.host_axi, dram=self.dram,
                           dram_axi=self.dram_axi, nand=self.nand, model=self.model, host=self.host)

    async def release_chunks(self):
        """Reset every chunk that holds a window, so the next test starts with all of them free."""
        for die in self.nand.all_dies():
            die.program_failures.clear()
            die.erase_failures.clear()
            die.bit_errors.clear()
        queues = [qid for qid in self.host.sqs if qid]
        targets = [chunk.index for chunk in self.model.chunks.values() if chunk.window]
        if targets and not queues:
            self.fail("chunks to release but no I/O queue")
        for position in range(0, len(targets), 64):
            lbas = [self.build.lba(*self.build.chunk_address(index), 0) for index in targets[position:position + 64]]
            await self.chunk_reset(lbas, sqid=queues[0], note="release")
        await self.quiesce()

    async def check_interrupts(self, limit=3000):
        """A message after the last acknowledged CQE of every vector."""
        # A completion acknowledged while a message of its vector is owed may
        # be covered by that message, so a vector can send fewer messages than
        # CQEs. Messages without a CQE before them fail in the host's capture.
        host = self.host
        start = cycle_now()
        while True:
            missing = []
            for vector in sorted(host.msi_table):
                acks = [cq.ack_cycles[-1] for cq in host.cqs.values()
                        if cq.interrupts and cq.vector == vector and cq.ack_cycles]
                if acks and not any(message[0] == vector and message[1] > max(acks)
                                    for message in host.msi_messages):
                    missing.append((vector, max(acks)))
            if not missing:
                return
            if cycle_now() - start > limit:
                vector, last = missing[0]
                self.fail(f"vector {vector}: no MSI-X message after the CQE acknowledged at cycle {last}, "
                          f"{limit} cycles later")
            await Timer(100 * CLOCK_PERIOD_PS, unit="ps")

    def export_coverage(self):
        path = pathlib.Path(os.getcwd()) / "coverage.xml"
        coverage.export(path)


class SmTest(pyuvm.uvm_test):
    """Base of the top-level tests: environment, watchdog and final checks."""

    watchdog_cycles = 2_000_000
    timing = DieTiming(read=80, program=300, erase=500, feature=8)
    fresh = False  # set when the test prepares the media before the scan

    def build_phase(self):
        self.env = SmEnv("env", self, self.timing)

    async def run_phase(self):
        self.raise_objection()
        watchdog = cocotb.start_soon(self.env.watchdog(self.watchdog_cycles))
        try:
            await self.body()
        finally:
            watchdog.cancel()
            self.env.ticker.stop()
            self.drop_objection()

    async def body(self):
        raise NotImplementedError
