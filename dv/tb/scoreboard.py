import collections
import struct

import pyuvm

from . import bch, coverage
from .config import (CHUNK_STATE_NAMES, CODEWORD_DATA_BYTES, MARK_COLUMN, OPC_VECTOR_READ, PAGES_PER_WORDLINE,
                     SECTORS_PER_PAGE, SECTORS_PER_WORDLINE, SECTOR_BYTES, SECTOR_RAW_BYTES)
from .nvme import CANARY
from .record import PADDING_COLUMN, MediaPrograms


class Scoreboard(pyuvm.uvm_component):
    """Checks every completion, read, program and chunk report."""

    def build_phase(self):
        self.env = self.parent
        self.commands = []
        self.page_reads = collections.defaultdict(list)
        self.programs = []
        self.erases = []
        self.features = []
        self.interrupts = []
        self.first_commands = None
        self.seen_wp = {}
        self.checked_reads = 0
        self.checked_bytes = 0
        self.verify_programs = True
        self.media_programs = MediaPrograms(self.env)

    # HOST EVENTS
    def submitted(self, command):
        self.commands.append(command)

    def completed(self, command):
        fail = self.env.fail
        completion = command.completion
        if command.sqid == 0:
            coverage.sample_admin(command)
            coverage.sample_admin_status(command.opcode, completion.status)
            return
        expectation = command.expect
        if expectation is None:
            return
        errors = self.env.model.resolve(expectation, completion.status, completion.bitmap)
        if errors:
            fail(f"{command}: " + "; ".join(errors))
        if command.opcode == OPC_VECTOR_READ:
            self._check_read(command)
        coverage.sample_io(command)
        coverage.sample_io_status(command.opcode, completion.status)
        for pair in self.env.model.transitions:
            coverage.sample_transition(pair)
        self.env.model.transitions.clear()

    def _check_read(self, command):
        fail = self.env.fail
        bitmap = command.completion.bitmap
        buffer = command.data
        for entry in command.expect.entries:
            failed = bitmap >> entry.index & 1
            if not failed:
                if entry.data is None:
                    fail(f"{command}: entry {entry.index} succeeded but the model has no data for it")
                seen = buffer.sector(entry.index)
                if seen != entry.data:
                    offset = next(index for index in range(SECTOR_BYTES) if seen[index] != entry.data[index])
                    fail(f"{command}: entry {entry.index} (chunk {entry.chunk} sector {entry.sector}) data "
                         f"differs from byte {offset}: 0x{seen[offset]:02x}, expected 0x{entry.data[offset]:02x}")
                self.checked_reads += 1
                self.checked_bytes += SECTOR_BYTES
                if entry.source is not None:
                    self._check_source(command, entry)
                    coverage.sample_source(entry.source)
            else:
                for codeword in entry.bad_codewords:
                    start = entry.index * SECTOR_BYTES + codeword * CODEWORD_DATA_BYTES
                    seen = buffer.read(start, CODEWORD_DATA_BYTES)
                    if seen != bytes([CANARY]) * CODEWORD_DATA_BYTES:
                        fail(f"{command}: entry {entry.index} codeword {codeword} was flagged but data reached "
                             f"the host")
                if entry.bad_codewords:
                    coverage.sample_flagged(len(entry.bad_codewords))

    def _check_source(self, command, entry):
        die, block, plane = self.env.model.die_of(entry.chunk)
        wordline, index = divmod(entry.sector, SECTORS_PER_WORDLINE)
        page = wordline * PAGES_PER_WORDLINE + index // SECTORS_PER_PAGE
        key = (die.channel, die.lun, block, plane, page)
        reads = [cycle for cycle in self.page_reads.get(key, ())
                 if command.submit_cycle <= cycle <= command.complete_cycle]
        if entry.source == "nand" and not reads:
            self.env.fail(f"{command}: entry {entry.index} (chunk {entry.chunk} sector {entry.sector}) lies on a "
                          f"safe word line but no page read reached the die")
        if entry.source == "buffer" and reads:
            self.env.fail(f"{command}: entry {entry.index} (chunk {entry.chunk} sector {entry.sector}) lies on an "
                          f"unsafe word line but was read from the die")

    # MEDIA EVENTS
    def page_read(self, die, block, plane, page, cycle):
        self.page_reads[(die.channel, die.lun, block, plane, page)].append(cycle)

    def program(self, die, block, plane, wordline, datas, passed, cycle):
        self.programs.append((die.channel, die.lun, block, plane, wordline, passed, cycle))
        if not self.verify_programs:
            return
        if self.media_programs.check(die, block, plane, wordline, datas, passed, cycle):
            return
        model = self.env.model
        index = (die.channel * self.env.build.dies + die.lun) * self.env.build.chunks + 2 * block + plane
        chunk = model.chunk(index)
        for page_index, content in enumerate(datas):
            if content[MARK_COLUMN:MARK_COLUMN + 2] != b"\x00\x00":
                self.env.fail(f"{die.name}: page {wordline * 3 + page_index} of block {block} plane {plane} "
                              f"programmed without the mark")
            if content[PADDING_COLUMN:PADDING_COLUMN + 2] != b"\xff\xff":
                self.env.fail(f"{die.name}: page {wordline * 3 + page_index} of block {block} plane {plane} "
                              f"holds host data but not an erased padding mark")
            for slot in range(SECTORS_PER_PAGE):
                sector = wordline * SECTORS_PER_WORDLINE + page_index * SECTORS_PER_PAGE + slot
                data = chunk.pending.get(sector)
                if data is None:
                    self.env.fail(f"{die.name}: program of chunk {index} sector {sector}, which has no accepted "
                                  f"write in flight ({chunk.describe()})")
                raw = bytes(content[slot * SECTOR_RAW_BYTES:(slot + 1) * SECTOR_RAW_BYTES])
                if raw != bch.encode_sector(data):
                    if bch.sector_data(raw) != data:
                        self.env.fail(f"{die.name}: chunk {index} sector {sector} programmed with other data "
                                      f"than the host wrote")
                    self.env.fail(f"{die.name}: chunk {index} sector {sector} programmed with parity that "
                                  f"differs from the reference BCH encoder")

    def erase(self, die, block, plane, passed, cycle):
        self.erases.append((die.channel, die.lun, block, plane, passed, cycle))

    def feature(self, die, offset, cycle):
        self.features.append((die.channel, die.lun, offset, cycle))

    def watch_commands(self):
        self.first_commands = []
        for channel in self.env.nand.channels:
            channel.command_listeners.append(self.command)

    def command(self, channel, die, byte, cycle):
        self.first_commands.append((cycle, channel.index, die.lun, byte))

    # CHUNK REPORTS
    def check_descriptor(self, index, raw):
        model = self.env.model
        expected = model.descriptor(index)
        state, kind, wear = raw[0], raw[1], raw[2]
        start, sectors, wp = struct.unpack_from("<QQQ", raw, 8)
        seen = {"state": state, "type": kind, "wear": wear, "slba": start, "sectors": sectors, "wp": wp}
        differences = [f"{name} {seen[name]:#x}, expected {expected[name]:#x}"
                       for name in expected if seen[name] != expected[name]]
        if differences:
            chunk = model.chunks.get(index)
            state_name = CHUNK_STATE_NAMES.get(state, hex(state))
            self.env.fail(f"chunk {index} log descriptor ({state_name}): " + ", ".join(differences)
                          + (f" [{chunk.describe()}]" if chunk else ""))
        previous = self.seen_wp.get(index)
        if previous is not None and wp < previous[0] and model.chunk(index).wear == previous[1]:
            self.env.fail(f"chunk {index}: write pointer moved back from {previous[0]:#x} to {wp:#x}")
        self.seen_wp[index] = (wp, model.chunk(index).wear)
