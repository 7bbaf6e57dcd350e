import dataclasses

from . import bch, coverage, record
from .config import (CHUNK_CLOSED, CHUNK_FREE, CHUNK_OFFLINE, CHUNK_OPEN, CHUNK_STATE_NAMES, CODEWORDS_PER_SECTOR,
                     CODEWORD_BYTES, MARKER_COLUMN, MARK_COLUMN, MAX_OPEN_PER_PU, MAX_OPEN_TOTAL, OPC_CHUNK_RESET,
                     OPC_VECTOR_READ, OPC_VECTOR_WRITE, PAGES_PER_WORDLINE, SECTORS_PER_CHUNK, SECTORS_PER_PAGE,
                     SECTORS_PER_WORDLINE, ST_ABORT_SQ_DELETED, ST_DATA_XFER_ERROR, ST_INVALID_NS, ST_INVALID_OPCODE,
                     ST_INVALID_RESET, ST_LBA_OUT_OF_RANGE, ST_OFFLINE_CHUNK, ST_SUCCESS, ST_TOO_MANY_OPEN,
                     ST_UNRECOVERED_READ, ST_UNWRITTEN, ST_WRITE_FAULT, ST_WRITE_NEXT_UNIT, WORDLINES_PER_BLOCK,
                     status_name)
from .config import OPC_VECTOR_COPY, ST_COPY_SOURCE_FAILED
from .copy_model import CopyModel

CORRECTABLE = 40


class ModelError(AssertionError):
    pass


@dataclasses.dataclass
class Chunk:
    index: int
    state: int = CHUNK_FREE
    wp: int = 0
    rp: int = 0
    wear: int = 0
    reset_pending: bool = False
    window: bool = False
    nand_floor: int = 0
    data: dict = dataclasses.field(default_factory=dict)
    pending: dict = dataclasses.field(default_factory=dict)
    unreadable: set = dataclasses.field(default_factory=set)
    busy_commands: int = 0
    doom: int = None             # first word line that a write in flight will not program
    doom_status: int = None      # the status its drop reports
    drop_seen: bool = False      # a completion showed the drop, RP waits for the older programs

    def describe(self):
        return (f"chunk {self.index} {CHUNK_STATE_NAMES[self.state]} wp {self.wp} rp {self.rp}"
                f"{' reset pending' if self.reset_pending else ''}{' window' if self.window else ''}")


@dataclasses.dataclass
class Entry:
    index: int
    lba: int
    chunk: int = None
    sector: int = 0
    allowed: frozenset = frozenset()
    data: bytes = None
    source: str = None
    bad_codewords: tuple = ()
    wordline: int = None


@dataclasses.dataclass
class Expectation:
    opcode: int
    entries: list
    command_status: int = None
    notes: list = dataclasses.field(default_factory=list)
    host_errors: set = dataclasses.field(default_factory=set)
    abortable: bool = False


class Model(CopyModel):
    """Transaction-level model of the chunk table, data and completions.

    Commands are checked in the order they are handed to predict(), which
    the tests keep equal to the design's fetch order for every pair of
    commands that meet on one chunk. Where the specification leaves the
    outcome to timing, an entry allows every outcome that timing can give.
    """

    def __init__(self, build, nand, vendor):
        self.build = build
        self.nand = nand
        self.vendor = vendor
        self.chunks = {}
        self.image = None
        self.transitions = []
        self.stuck_units = set()     # a die op is stuck, the timeout is still to come
        self.offline_units = set()
        self.recorded = {}           # unit: chunks taken offline at run time, for the offline record
        self.scan_lost = set()       # units that timed out in the last scan
        self.retired = set()         # units timed out since rst_n or found in a record mask at the rebuild
        self.scan_retired = set()    # units the last rebuild found in a record mask
        self.retired_chunks = []     # chunks the last rebuild took offline for a retired die
        self.mask_floor = set()      # units every later record mask must hold
        self.padding_expected = set()

    # CHUNKS
    def chunk(self, index):
        chunk = self.chunks.get(index)
        if chunk is None:
            chunk = Chunk(index)
            if index % self.build.chunks in self.build.record_chunks:
                chunk.state = CHUNK_OFFLINE
            elif self.unit_of(index) in self.scan_lost:
                # Its state is unknown, so every sector reads as lost.
                chunk.state = CHUNK_OFFLINE
                chunk.wp = chunk.rp = SECTORS_PER_CHUNK
            self.chunks[index] = chunk
        return chunk

    def unit_of(self, index):
        return index // self.build.chunks

    def die_of(self, index):
        group, pu, chunk = self.build.chunk_address(index)
        return self.nand.die(group, pu), chunk // 2, chunk % 2

    def windows(self, unit=None):
        count = 0
        for chunk in self.chunks.values():
            if chunk.window and (unit is None or self.unit_of(chunk.index) == unit):
                count += 1
        return count

    # DIE FAILURES
    def die_stuck(self, unit):
        """Every op of the unit from now on ends with the timeout."""
        self.stuck_units.add(unit)

    def die_timeout(self, unit):
        """The timeout has been handled: the die is offline until rst_n.

        Every open chunk of the die goes offline, whether it was written
        since rst_n or found open by the rebuild, and so does every free
        chunk with word lines reserved. Returns the chunks taken offline here.
        """
        self.stuck_units.discard(unit)
        self.offline_units.add(unit)
        self.retired.add(unit)
        # Padding still queued for the die ends with Write Fault and no NAND
        # cycle, so its chunk goes offline although the shutdown closed it.
        padding = {index for index, _ in self.padding_expected if self.unit_of(index) == unit}
        self.padding_expected = {(index, wordline) for index, wordline in self.padding_expected
                                 if self.unit_of(index) != unit}
        taken = []
        for chunk in self.chunks.values():
            if self.unit_of(chunk.index) != unit:
                continue
            if chunk.state == CHUNK_OPEN or chunk.state == CHUNK_FREE and chunk.pending or chunk.index in padding:
                self.set_state(chunk, CHUNK_OFFLINE)
                taken.append(chunk.index)
        return sorted(taken)

    def die_lost(self, chunk):
        unit = self.unit_of(chunk.index)
        return unit in self.stuck_units or unit in self.offline_units

    def buffered(self, chunk, sector):
        if not chunk.window or sector < chunk.nand_floor or sector >= chunk.wp:
            return False
        wordline = sector // SECTORS_PER_WORDLINE
        return chunk.wp < SECTORS_PER_CHUNK and chunk.wp < SECTORS_PER_WORDLINE * (wordline + 4)

    def set_state(self, chunk, state):
        if chunk.state != state:
            self.transitions.append((chunk.state, state))
            if state == CHUNK_OFFLINE:
                self.recorded.setdefault(self.unit_of(chunk.index), set()).add(chunk.index % self.build.chunks)
        chunk.state = state

    # NORMAL SHUTDOWN
    def shutdown_padding(self):
        """Pad every open chunk and close it, as a normal shutdown does once the drain has ended."""
        for chunk in self.chunks.values():
            if chunk.state != CHUNK_OPEN or chunk.reset_pending or chunk.wp >= SECTORS_PER_CHUNK:
                continue
            first = chunk.wp // SECTORS_PER_WORDLINE
            for wordline in range(first, min(first + 2, WORDLINES_PER_BLOCK - 1) + 1):
                self.padding_expected.add((chunk.index, wordline))
            self.set_state(chunk, CHUNK_CLOSED)
            chunk.rp = chunk.wp

    def padding_ended(self, index, wordline, passed):
        """A padding word line passed or failed on the die."""
        chunk = self.chunk(index)
        first = chunk.wp // SECTORS_PER_WORDLINE
        last = min(first + 2, WORDLINES_PER_BLOCK - 1)
        if not passed:
            # The chunk goes offline as on a host program failure, and its
            # window keeps the unsafe sectors readable.
            self.set_state(chunk, CHUNK_OFFLINE)
            self.padding_expected -= {(index, number) for number in range(wordline, last + 1)}
        elif wordline == last:
            if chunk.state == CHUNK_OPEN:
                self.set_state(chunk, CHUNK_CLOSED)
            chunk.window = False
            chunk.rp = chunk.wp
            chunk.nand_floor = chunk.wp

    def stored_data(self, chunk, sector):
        data = chunk.data.get(sector)
        if data is None and self.image is not None:
            group, pu, number = self.build.chunk_address(chunk.index)
            data = self.image.sector_data(group, pu, number, sector)
        return data

    # LBA CHECKS
    def decode(self, lba):
        group, pu, number, sector, upper = self.build.split_lba(lba)
        if upper or group >= self.build.channels or pu >= self.build.dies or sector >= SECTORS_PER_CHUNK:
            return None, sector
        return self.build.chunk_index(group, pu, number), sector

    # PREDICTION
    def predict(self, opcode, lbas, datas=None, nsid=1, list_error=False, write_data_errors=(),
                read_data_errors=(), whole=None, destinations=None):
        if opcode == OPC_VECTOR_COPY:
            entries = self.copy_entries(lbas, destinations)
        else:
            entries = [Entry(index, lba) for index, lba in enumerate(lbas)]
        expectation = Expectation(opcode, entries)
        if whole is not None:
            return self._all_fail(expectation, whole)
        if opcode not in (OPC_VECTOR_READ, OPC_VECTOR_WRITE, OPC_CHUNK_RESET, OPC_VECTOR_COPY):
            return self._all_fail(expectation, ST_INVALID_OPCODE)
        if nsid != 1:
            return self._all_fail(expectation, ST_INVALID_NS)
        if list_error:
            return self._all_fail(expectation, ST_DATA_XFER_ERROR)
        if opcode == OPC_VECTOR_COPY:
            return self._predict_copy(expectation)
        for entry in entries:
            entry.chunk, entry.sector = self.decode(entry.lba)
        if opcode == OPC_VECTOR_READ:
            self._predict_read(expectation, set(read_data_errors))
        elif opcode == OPC_VECTOR_WRITE:
            self._predict_write(expectation, datas, set(write_data_errors))
        else:
            self._predict_reset(expectation)
        return expectation

    def _all_fail(self, expectation, status):
        expectation.command_status = status
        for entry in expectation.entries:
            entry.allowed = frozenset({status})
        return expectation

    def _read_attempts(self):
        offsets = [0]
        levels = min(self.vendor.get("retry_levels", 0), 8)
        offsets += [self.vendor.get("retry_offsets", [0] * 8)[level] for level in range(levels)]
        return offsets

    def _read_outcome(self, chunk, sector):
        """Codewords of a NAND read that stay bad after the last retry."""
        die, block, plane = self.die_of(chunk.index)
        wordline_page = (sector // SECTORS_PER_WORDLINE) * PAGES_PER_WORDLINE + (sector % SECTORS_PER_WORDLINE) \
            // SECTORS_PER_PAGE
        slot = sector % SECTORS_PER_PAGE
        bad = []
        content = die.page_content(block, plane, wordline_page)
        for codeword in range(CODEWORDS_PER_SECTOR):
            index = slot * CODEWORDS_PER_SECTOR + codeword
            if content is None:
                bad.append(codeword)
                continue
            column = slot * 4376 + codeword * CODEWORD_BYTES
            raw = bytes(content[column:column + CODEWORD_BYTES])
            if bch.zero_bits(raw) <= self.vendor.get("erased_limit", 16):
                bad.append(codeword)
                continue
            if not bch.is_codeword(raw):
                bad.append(codeword)
                continue
            if all(len(die.errors_for(block, plane, wordline_page, index, offset)) > CORRECTABLE
                   for offset in self._read_attempts()):
                bad.append(codeword)
        return tuple(bad)

    def _predict_read(self, expectation, host_errors):
        for entry in expectation.entries:
            if entry.chunk is None:
                entry.allowed = frozenset({ST_LBA_OUT_OF_RANGE})
                continue
            chunk = self.chunk(entry.chunk)
            sector = entry.sector
            if chunk.reset_pending or sector >= chunk.rp and sector >= chunk.wp:
                entry.allowed = frozenset({ST_UNWRITTEN})
                continue
            if sector >= chunk.wp:
                doomed = chunk.doom is not None and sector // SECTORS_PER_WORDLINE >= chunk.doom
                doomed = doomed or self.die_lost(chunk)
                entry.allowed = frozenset({ST_UNWRITTEN} if doomed else {ST_UNWRITTEN, ST_SUCCESS})
                entry.data = chunk.pending.get(sector)
                continue
            if self.die_lost(chunk):
                # Only the buffer still answers for a die that timed out.
                if self.buffered(chunk, sector):
                    entry.data = self.stored_data(chunk, sector)
                    entry.source = "buffer"
                    entry.allowed = frozenset({ST_SUCCESS})
                else:
                    entry.allowed = frozenset({ST_UNRECOVERED_READ})
                    entry.bad_codewords = tuple(range(CODEWORDS_PER_SECTOR))
                continue
            if sector in chunk.unreadable:
                entry.allowed = frozenset({ST_UNRECOVERED_READ})
                entry.bad_codewords = tuple(range(CODEWORDS_PER_SECTOR))
                continue
            entry.data = self.stored_data(chunk, sector)
            source = self._source(chunk, sector)
            entry.source = source
            bad = () if source == "buffer" else self._read_outcome(chunk, sector)
            if bad:
                entry.allowed = frozenset({ST_UNRECOVERED_READ})
                entry.bad_codewords = bad
            else:
                entry.allowed = frozenset({ST_SUCCESS})
            if entry.index in host_errors:
                entry.allowed = frozenset({ST_DATA_XFER_ERROR})
            elif host_errors:
                entry.allowed = entry.allowed | {ST_DATA_XFER_ERROR}
        expectation.host_errors = host_errors

    def _source(self, chunk, sector):
        if chunk.pending or chunk.state == CHUNK_OFFLINE:
            return None
        if sector < chunk.nand_floor:
            return "nand"
        wordline = sector // SECTORS_PER_WORDLINE
        if chunk.wp >= SECTORS_PER_CHUNK or chunk.wp >= SECTORS_PER_WORDLINE * (wordline + 4):
            return "nand"
        return "buffer"

    def _predict_write(self, expectation, datas, host_errors):
        entries = expectation.entries
        position = 0
        runs = []
        while position < len(entries):
            entry = entries[position]
            if entry.chunk is None:
                entry.allowed = frozenset({ST_LBA_OUT_OF_RANGE})
                position += 1
                continue
            end = position + 1
            while end < len(entries) and entries[end].chunk == entry.chunk \
                    and entries[end].sector == entries[end - 1].sector + 1:
                end += 1
            runs.append(entries[position:end])
            position = end
        failed_wordlines = {}
        for run in runs:
            chunk = self.chunk(run[0].chunk)
            if self.unit_of(chunk.index) in self.offline_units:
                for entry in run:
                    entry.allowed = frozenset({ST_OFFLINE_CHUNK})
                continue
            statuses = self._check_run(chunk, run[0].sector, len(run))
            if statuses != {ST_SUCCESS}:
                for entry in run:
                    entry.allowed = frozenset(statuses)
                continue
            chunk.busy_commands += 1
            die, block, plane = self.die_of(chunk.index)
            doomed_before = chunk.doom is not None
            for entry in run:
                entry.wordline = entry.sector // SECTORS_PER_WORDLINE
                chunk.pending[entry.sector] = datas[entry.index]
                entry.data = datas[entry.index]
                failed = failed_wordlines.get(chunk.index)
                if failed is None and ((block, plane, entry.wordline) in die.program_failures
                                       or "program" in die.stuck_kinds or self.die_lost(chunk)):
                    failed_wordlines[chunk.index] = entry.wordline
                    failed = entry.wordline
                    self._doom(chunk, entry.wordline, ST_WRITE_FAULT)
                if doomed_before and entry.wordline >= chunk.doom:
                    # Checked before the drop it is reserved and dropped
                    # with the drop's cause. Checked after it, the run fails
                    # at RP, or as a write to an offline chunk.
                    refused = ST_OFFLINE_CHUNK if chunk.doom_status == ST_WRITE_FAULT else ST_WRITE_NEXT_UNIT
                    entry.allowed = frozenset({chunk.doom_status, refused})
                elif failed is not None and entry.wordline >= failed:
                    entry.allowed = frozenset({ST_WRITE_FAULT})
                else:
                    entry.allowed = frozenset({ST_SUCCESS})
            chunk.rp += len(run)
        if host_errors:
            for entry in entries:
                if entry.wordline is None:
                    continue
                if entry.index in host_errors:
                    chunk = self.chunk(entry.chunk)
                    # A program failure below it gives the word line its cause.
                    lower = chunk.doom_status == ST_WRITE_FAULT and chunk.doom <= entry.wordline
                    entry.allowed = frozenset({ST_DATA_XFER_ERROR, ST_WRITE_FAULT} if lower else {ST_DATA_XFER_ERROR})
                    self._doom(chunk, entry.wordline, ST_DATA_XFER_ERROR)
                else:
                    entry.allowed = entry.allowed | {ST_DATA_XFER_ERROR}
        expectation.host_errors = host_errors

    @staticmethod
    def _doom(chunk, wordline, status):
        if chunk.doom is None or wordline < chunk.doom:
            chunk.doom = wordline
            chunk.doom_status = status

    def _check_run(self, chunk, start, length):
        if chunk.state == CHUNK_OFFLINE:
            return {ST_OFFLINE_CHUNK}
        if chunk.state == CHUNK_CLOSED or chunk.reset_pending:
            return {ST_WRITE_NEXT_UNIT}
        malformed = start != chunk.rp or length % SECTORS_PER_WORDLINE != 0
        if not chunk.window:
            unit = self.unit_of(chunk.index)
            full = self.windows(unit) >= MAX_OPEN_PER_PU or self.windows() >= MAX_OPEN_TOTAL
            if full and malformed:
                return {ST_WRITE_NEXT_UNIT, ST_TOO_MANY_OPEN}
            if full:
                return {ST_TOO_MANY_OPEN}
            if malformed:
                return {ST_WRITE_NEXT_UNIT}
            chunk.window = True
            return {ST_SUCCESS}
        if malformed or chunk.drop_seen:
            return {ST_WRITE_NEXT_UNIT}
        return {ST_SUCCESS}

    def _predict_reset(self, expectation):
        for entry in expectation.entries:
            if entry.chunk is None or entry.sector != 0:
                entry.allowed = frozenset({ST_LBA_OUT_OF_RANGE})
                continue
            chunk = self.chunk(entry.chunk)
            if chunk.reset_pending or chunk.state == CHUNK_OFFLINE or self.unit_of(chunk.index) in self.offline_units:
                entry.allowed = frozenset({ST_INVALID_RESET})
                continue
            chunk.reset_pending = True
            chunk.busy_commands += 1
            die, block, plane = self.die_of(chunk.index)
            if chunk.doom_status == ST_WRITE_FAULT:
                # A program of the chunk will fail first, so the erase never
                # reaches the die and the window stays.
                entry.allowed = frozenset({ST_INVALID_RESET})
                entry.behind_failure = True
            elif (block, plane) in die.erase_failures or "erase" in die.stuck_kinds or self.die_lost(chunk):
                entry.allowed = frozenset({ST_WRITE_FAULT})
            else:
                entry.allowed = frozenset({ST_SUCCESS})

    # RESOLUTION
    def resolve(self, expectation, status, bitmap):
        """Check a completion against the expectation, then apply it."""
        errors = []
        entries = expectation.entries
        count = len(entries)
        if bitmap >> count:
            errors.append(f"bitmap 0x{bitmap:016x} has bits past entry {count - 1}")
        outcome = {}
        lowest = None
        for entry in entries:
            failed = bool(bitmap >> entry.index & 1)
            if failed:
                if lowest is None:
                    lowest = entry
                if not (entry.allowed - {ST_SUCCESS}):
                    errors.append(f"entry {entry.index} (lba 0x{entry.lba:x}) failed, expected success")
                outcome[entry.index] = None
            else:
                if ST_SUCCESS not in entry.allowed:
                    names = ", ".join(status_name(value) for value in sorted(entry.allowed))
                    errors.append(f"entry {entry.index} (lba 0x{entry.lba:x}) succeeded, expected {names}")
                outcome[entry.index] = ST_SUCCESS
        if lowest is None:
            if status != ST_SUCCESS:
                errors.append(f"status {status_name(status)} with an empty bitmap")
        else:
            allowed = lowest.allowed - {ST_SUCCESS}
            if status not in allowed:
                names = ", ".join(status_name(value) for value in sorted(allowed))
                errors.append(f"status {status_name(status)}, lowest failed entry {lowest.index} expects {names}")
            outcome[lowest.index] = status
        if expectation.command_status is not None:
            return errors
        if expectation.opcode in (OPC_VECTOR_WRITE, OPC_VECTOR_COPY):
            errors += self._apply_write(expectation, outcome)
        elif expectation.opcode == OPC_CHUNK_RESET:
            self._apply_reset(expectation, outcome)
        return errors

    def _apply_write(self, expectation, outcome):
        errors = []
        touched = {}
        for entry in expectation.entries:
            if entry.wordline is None:
                continue
            touched.setdefault(entry.chunk, []).append(entry)
        for index, group in touched.items():
            chunk = self.chunk(index)
            chunk.busy_commands -= 1
            was_empty = chunk.wp == 0 and not chunk.data
            first_failed = None
            for entry in group:
                if outcome[entry.index] != ST_SUCCESS:
                    first_failed = entry.wordline if first_failed is None else min(first_failed, entry.wordline)
            for entry in group:
                succeeded = outcome[entry.index] == ST_SUCCESS
                if first_failed is not None and entry.wordline >= first_failed and succeeded:
                    errors.append(f"entry {entry.index} succeeded on word line {entry.wordline} of chunk {index}, "
                                  f"after failed word line {first_failed}")
            program_fault = any(outcome.get(entry.index) in (None, ST_WRITE_FAULT) and ST_WRITE_FAULT in entry.allowed
                                and ST_SUCCESS not in entry.allowed and ST_DATA_XFER_ERROR not in entry.allowed
                                and ST_ABORT_SQ_DELETED not in entry.allowed for entry in group)
            passed = None
            for entry in group:
                data = chunk.pending.pop(entry.sector, None)
                if first_failed is None or entry.wordline < first_failed:
                    chunk.data[entry.sector] = data
                    chunk.unreadable.discard(entry.sector)
                    passed = entry.sector
            # WP moves only over word lines that passed. A word line dropped
            # after an earlier failure of the chunk moves nothing, and RP
            # returns to WP once every program reserved before the drop ended.
            if passed is not None:
                chunk.wp = max(chunk.wp, passed + 1)
            if first_failed is not None:
                cause = self._drop_cause(chunk, group, outcome)
                if cause is not None:
                    coverage.sample_drop(cause)
                chunk.drop_seen = True
            elif chunk.busy_commands == 0:
                chunk.doom = chunk.doom_status = None
            if chunk.drop_seen and chunk.busy_commands == 0:
                chunk.rp = chunk.wp
                chunk.drop_seen = False
                chunk.doom = chunk.doom_status = None
            if program_fault:
                self.set_state(chunk, CHUNK_OFFLINE)
                chunk.rp = chunk.wp
            elif chunk.wp >= SECTORS_PER_CHUNK:
                self.set_state(chunk, CHUNK_CLOSED)
                chunk.window = False
            elif chunk.wp > 0:
                self.set_state(chunk, CHUNK_OPEN)
            elif was_empty and not chunk.pending:
                chunk.window = False
        return errors

    def _drop_cause(self, chunk, group, outcome):
        """Cause of the word lines of one completion that were dropped, or None."""
        failed = [entry for entry in group if outcome[entry.index] != ST_SUCCESS]
        if chunk.doom is None:
            aborted = any(outcome[entry.index] == ST_ABORT_SQ_DELETED for entry in failed)
            return "cc_en" if aborted else None
        if chunk.doom_status == ST_WRITE_FAULT:
            # The failed word line itself was programmed, so only later ones count.
            if not any(entry.wordline > chunk.doom for entry in failed):
                return None
            return "program_timeout" if self.die_lost(chunk) else "program_failure"
        if not any(entry.wordline >= chunk.doom for entry in failed):
            return None
        return {ST_DATA_XFER_ERROR: "transfer_error", ST_COPY_SOURCE_FAILED: "copy_source"}.get(chunk.doom_status)

    def _apply_reset(self, expectation, outcome):
        for entry in expectation.entries:
            if entry.chunk is None or entry.allowed == frozenset({ST_LBA_OUT_OF_RANGE}):
                continue
            chunk = self.chunk(entry.chunk)
            if getattr(entry, "behind_failure", False):
                chunk.reset_pending = False
                chunk.busy_commands -= 1
                continue
            if entry.allowed - {ST_ABORT_SQ_DELETED} == frozenset({ST_INVALID_RESET}):
                if chunk.state == CHUNK_OFFLINE or self.unit_of(chunk.index) in self.offline_units:
                    chunk.window = False
                continue
            chunk.reset_pending = False
            chunk.busy_commands -= 1
            aborted = outcome[entry.index] == ST_ABORT_SQ_DELETED or (
                outcome[entry.index] is None and not entry.allowed - {ST_SUCCESS, ST_ABORT_SQ_DELETED})
            if aborted:
                continue
            chunk.window = False
            if outcome[entry.index] == ST_SUCCESS:
                self.set_state(chunk, CHUNK_FREE)
                chunk.wp = chunk.rp = 0
                chunk.wear += 1
                chunk.data.clear()
                chunk.pending.clear()
                chunk.unreadable.clear()
                chunk.nand_floor = 0
                chunk.doom = chunk.doom_status = None
                chunk.drop_seen = False
            else:
                self.set_state(chunk, CHUNK_OFFLINE)

    def allow_abort(self, expectation):
        """A controller reset may end any entry that has not finished."""
        expectation.abortable = True
        for entry in expectation.entries:
            entry.allowed = entry.allowed | {ST_ABORT_SQ_DELETED}

    # CONTROLLER RESET
    def controller_reset(self):
        for chunk in self.chunks.values():
            chunk.rp = chunk.wp
            chunk.pending.clear()
            chunk.reset_pending = False
            chunk.busy_commands = 0
            chunk.doom = chunk.doom_status = None
            chunk.drop_seen = False

    def power_on_scan(self, timed_out=()):
        """Chunk table that the scan must rebuild from the media, per chunk.

        A unit in timed_out stays busy through the scan, so it is offline
        with every chunk reported offline at WP 768. A unit in the mask of
        any valid record copy of another die is retired, so every chunk of
        it but the record chunks is offline at WP 768 without probes.
        """
        previous = self.chunks
        self.chunks = {}
        self.stuck_units.clear()
        self.offline_units = set(timed_out)
        self.scan_lost = set(timed_out)
        self.scan_retired = set()
        for channel in range(self.build.channels):
            for lun in range(self.build.dies):
                if channel * self.build.dies + lun not in self.scan_lost:
                    self.scan_retired |= record.media_retired(self.nand.die(channel, lun))
        self.scan_retired = {unit for unit in self.scan_retired if unit < self.build.units}
        self.retired = self.scan_retired | self.scan_lost
        self.mask_floor = set(self.retired)
        self.retired_chunks = []
        indices = set(previous)
        for channel in range(self.build.channels):
            for lun in range(self.build.dies):
                die = self.nand.die(channel, lun)
                unit = channel * self.build.dies + lun
                for block, plane in die.bad_blocks:
                    indices.add(unit * self.build.chunks + 2 * block + plane)
                for block, plane, page in die.pages:
                    indices.add(unit * self.build.chunks + 2 * block + plane)
                if self.image is not None:
                    for number in self.image.chunks_of(channel, lun):
                        indices.add(unit * self.build.chunks + number)
        recorded = {}
        for channel in range(self.build.channels):
            for lun in range(self.build.dies):
                unit = channel * self.build.dies + lun
                recorded[unit] = record.media_record(self.nand.die(channel, lun))
                # The rebuilt record is the die's record, so later writes carry its bits.
                self.recorded.setdefault(unit, set()).update(recorded[unit])
                indices.update(unit * self.build.chunks + number for number in recorded[unit])
                indices.update(unit * self.build.chunks + number for number in self.build.record_chunks)
                if unit in self.scan_retired:
                    indices.update(range(unit * self.build.chunks, (unit + 1) * self.build.chunks))
        for index in sorted(indices):
            old = previous.get(index)
            chunk = self.chunk(index)
            if self.unit_of(index) in self.scan_lost:
                continue
            if self.unit_of(index) in self.scan_retired and index % self.build.chunks not in self.build.record_chunks:
                self._retire_chunk(chunk, old)
                continue
            if index % self.build.chunks in recorded[self.unit_of(index)]:
                # The record makes the chunk offline without probes.
                chunk.state = CHUNK_OFFLINE
                continue
            state, wp, unreadable = self.scan_chunk(index)
            chunk.state = state
            chunk.wp = chunk.rp = wp
            chunk.nand_floor = wp
            chunk.unreadable = unreadable
            if old is not None:
                for sector in range(wp):
                    data = old.data.get(sector, old.pending.get(sector))
                    if data is not None:
                        chunk.data[sector] = data
        return sorted(indices)

    def _retire_chunk(self, chunk, old):
        """Offline at WP 768 without probes. Reads still reach the die, which returns what it holds."""
        self.retired_chunks.append(chunk.index)
        die, block, plane = self.die_of(chunk.index)
        if (block, plane) in die.bad_blocks:
            held, unreadable = 0, set()
        else:
            _, held, unreadable = self.scan_chunk(chunk.index)
        chunk.state = CHUNK_OFFLINE
        chunk.wp = chunk.rp = chunk.nand_floor = SECTORS_PER_CHUNK
        chunk.unreadable = unreadable | set(range(held, SECTORS_PER_CHUNK))
        if old is not None:
            for sector in range(held):
                data = old.data.get(sector, old.pending.get(sector))
                if data is not None:
                    chunk.data[sector] = data

    def rebuild_timeout(self, unit, finished):
        """The unit timed out during the rebuild, once the probes of the chunk numbers in finished had ended.

        Every other chunk of the unit but the record chunks is offline with
        WP 768, since its state is unknown, and reads as lost. Of the
        finished chunks, those found open go offline with the die, and
        closed and free ones keep their state. Returns the unfinished
        chunks and those found open, as indices.
        """
        self.offline_units.add(unit)
        self.retired.add(unit)
        unfinished, found_open = [], []
        for number in range(self.build.chunks):
            if number in self.build.record_chunks:
                continue
            index = unit * self.build.chunks + number
            chunk = self.chunk(index)
            if number not in finished:
                chunk.state = CHUNK_OFFLINE
                chunk.wp = chunk.rp = chunk.nand_floor = SECTORS_PER_CHUNK
                chunk.data.clear()
                chunk.unreadable = set(range(SECTORS_PER_CHUNK))
                unfinished.append(index)
            elif chunk.state == CHUNK_OPEN:
                self.set_state(chunk, CHUNK_OFFLINE)
                found_open.append(index)
        return unfinished, found_open

    def scan_chunk(self, index):
        die, block, plane = self.die_of(index)
        if index % self.build.chunks in self.build.record_chunks:
            return CHUNK_OFFLINE, 0, set()
        if (block, plane) in die.bad_blocks:
            return CHUNK_OFFLINE, 0, set()
        page0 = die.page_content(block, plane, 0)
        if page0 is not None and page0[MARKER_COLUMN:MARKER_COLUMN + 2] != b"\xff\xff":
            return CHUNK_OFFLINE, 0, set()
        if not self._mark_set(page0):
            return CHUNK_FREE, 0, set()
        programmed = [self._mark_set(die.page_content(block, plane, PAGES_PER_WORDLINE * wordline))
                      for wordline in range(WORDLINES_PER_BLOCK)]
        first_erased = programmed.index(False) if False in programmed else WORDLINES_PER_BLOCK
        if any(programmed[first_erased:]):
            raise ModelError(f"chunk {index}: programmed marks are not a prefix, the scan result is undefined")
        wp = first_erased * SECTORS_PER_WORDLINE
        # Padding that reached the last word line is excluded too, so a
        # padded chunk keeps its WP across rst_n.
        padding = 0
        while padding < 3 and first_erased - padding > 0 and record.is_padding(
                die.page_content(block, plane, PAGES_PER_WORDLINE * (first_erased - 1 - padding))):
            padding += 1
        if padding:
            return CHUNK_CLOSED, wp - padding * SECTORS_PER_WORDLINE, set()
        last = die.page_content(block, plane, PAGES_PER_WORDLINE * (first_erased - 1))
        decodes = self._decodes(bytes(last[:CODEWORD_BYTES]), die, block, plane,
                                PAGES_PER_WORDLINE * (first_erased - 1))
        unreadable = set()
        for wordline in range(first_erased):
            for page_index in range(PAGES_PER_WORDLINE):
                if (block, plane, PAGES_PER_WORDLINE * wordline + page_index) in die.torn_pages:
                    first = wordline * SECTORS_PER_WORDLINE + page_index * SECTORS_PER_PAGE
                    unreadable.update(range(first, first + SECTORS_PER_PAGE))
        if wp >= SECTORS_PER_CHUNK or not decodes:
            return CHUNK_CLOSED, wp, unreadable
        return CHUNK_OPEN, wp, unreadable

    @staticmethod
    def _mark_set(content):
        if content is None:
            return False
        mark = content[MARK_COLUMN] | (content[MARK_COLUMN + 1] << 8)
        return 16 - bin(mark).count("1") >= 8

    def _decodes(self, raw, die, block, plane, page):
        if bch.zero_bits(raw) <= self.vendor.get("erased_limit", 16):
            return False
        if not bch.is_codeword(raw):
            return False
        return len(die.errors_for(block, plane, page, 0, 0)) <= CORRECTABLE

    # EXPECTED LOG DESCRIPTOR
    def descriptor(self, index):
        group, pu, number = self.build.chunk_address(index)
        if index in self.chunks or self.unit_of(index) in self.scan_lost:
            chunk = self.chunk(index)
        else:
            chunk = Chunk(index, CHUNK_OFFLINE if number in self.build.record_chunks else CHUNK_FREE)
        start = self.build.lba(group, pu, number, 0)
        return {"state": chunk.state, "type": 0x01, "wear": chunk.wear & 0xFF, "slba": start,
                "sectors": SECTORS_PER_CHUNK, "wp": start + chunk.wp}
