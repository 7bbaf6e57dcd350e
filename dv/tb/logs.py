import dataclasses
import struct

from cocotb.triggers import SimTimeoutError, with_timeout

from .config import (CHUNK_OFFLINE, CLOCK_PERIOD_PS, OPC_AER, OPC_CHUNK_RESET, OPC_GET_FEATURES, OPC_GET_LOG, OPC_SET_FEATURES,
                     OPC_VECTOR_COPY, OPC_VECTOR_READ, OPC_VECTOR_WRITE, ST_ABORT_SQ_DELETED, ST_SUCCESS,
                     ST_UNRECOVERED_READ, ST_WRITE_FAULT, status_name)
from .ticker import cycle_now

# LOG PAGES
LID_ERROR = 0x01
LID_SMART = 0x02
LID_NOTE = 0xD0
PAGE_BYTES = {LID_ERROR: 1024, LID_SMART: 512, LID_NOTE: 2080}
LOG_LENGTH_MAX = 4096
ADMIN_LIMIT = 100_000
ERROR_ENTRIES = 16
ERROR_ENTRY_BYTES = 64
NOTE_HEADER_BYTES = 32
NOTE_ENTRY_BYTES = 32
NOTE_DEPTH = 64

# NOTIFICATION CAUSES
CAUSE_PROGRAM = 1
CAUSE_ERASE = 2
CAUSE_TIMEOUT = 3
CAUSE_REBUILD = 4

# ASYNCHRONOUS EVENTS
AER_LIMIT = 4
EVENT_ERROR = 0
EVENT_SMART = 1
EVENT_VENDOR = 7
EVENT_LOG = {EVENT_ERROR: LID_ERROR, EVENT_SMART: LID_SMART, EVENT_VENDOR: LID_NOTE}
LOG_EVENT = {lid: kind for kind, lid in EVENT_LOG.items()}
PRIORITY = (EVENT_ERROR, EVENT_SMART, EVENT_VENDOR)
INFO_DOORBELL_REGISTER = 0x00
INFO_DOORBELL_VALUE = 0x01
INFO_INTERNAL = 0x03
INFO_RELIABILITY = 0x00
INFO_NOTE = 0x00

# FEATURES
FID_COALESCING = 0x08
FID_VECTOR_CONFIG = 0x09
FID_EVENT_CONFIG = 0x0B
SEL_CAPABILITIES = 0x4

# STATUS
ST_ABORT_REQUESTED = 0x007
ST_AER_LIMIT = 0x105
ST_INVALID_LOG_PAGE = 0x109

# SMART
UNITS_PER_ENTRY = 8
CYCLES_PER_MINUTE = 34_500_000_000
MEDIA_STATUSES = frozenset({ST_WRITE_FAULT, ST_UNRECOVERED_READ})


@dataclasses.dataclass
class ErrorRecord:
    sqid: int
    cid: int
    status: int          # the status as in the CQE, 0 for a doorbell write
    nsid: int
    cycle: int
    count: int = 0

    def describe(self):
        return f"SQID {self.sqid} CID 0x{self.cid:04x} status {status_name(self.status)} NSID {self.nsid}"


@dataclasses.dataclass
class Note:
    seq: int
    chunk: int
    state: int
    cause: int
    batch: int = 0


@dataclasses.dataclass
class Counter:
    """A counter the model knows within bounds."""
    low: int = 0
    high: int = 0

    def add(self, low, high=None):
        self.low += low
        self.high += low if high is None else high


class LogModel:
    """Error log, SMART counters, chunk notification ring, features and events."""

    def __init__(self, build):
        self.build = build
        self.power_on()

    # RST_N
    def power_on(self):
        self.errors = []
        self.error_count = 0
        self.read_units = 0
        self.written_units = 0
        self.read_commands = 0
        self.write_commands = 0
        self.media_errors = Counter()
        self.unsafe_shutdowns = 0
        self.die_offline = False
        self.notes = []
        self.note_mark = 0
        self.note_reads = []
        self.power_on_cycle = cycle_now()
        self.busy_cycles_bound = 0
        self.controller_disabled()

    def controller_disabled(self):
        self.outstanding = []
        self.pending = {}
        self.masked = set()
        self.event_config = 0
        self.coalescing = 0
        self.vector_cd = {}

    # ERRORS
    def add_error(self, sqid, cid, status, nsid, cycle=None):
        self.error_count += 1
        record = ErrorRecord(sqid, cid, status, nsid, cycle_now() if cycle is None else cycle, self.error_count)
        self.errors.append(record)
        return record

    def doorbell_error(self, qid, missing):
        """An ignored doorbell write: takes an entry and raises an error event."""
        self.add_error(qid, 0xFFFF, 0, 0)
        self.event(EVENT_ERROR, INFO_DOORBELL_REGISTER if missing else INFO_DOORBELL_VALUE)

    # HOST LISTENER
    def submitted(self, command):
        if command.sqid == 0 and command.opcode == OPC_GET_LOG and command.dwords.get(10, 0) & 0xFF == LID_NOTE:
            command.note_header = None
            self.note_reads.append(command)
        if command.sqid == 0 and command.opcode == OPC_AER:
            command.aer_expect = None
            if len(self.outstanding) >= AER_LIMIT:
                command.aer_expect = (ST_AER_LIMIT, None)
            else:
                self.outstanding.append(command)
            self.deliver()

    def completed(self, command):
        completion = command.completion
        if completion.status != ST_SUCCESS:
            self.add_error(command.sqid, command.cid, completion.status, 1 if command.sqid else 0,
                           completion.cycle)
        if command.sqid:
            self._io_stat(command)
            return
        if command in self.note_reads:
            self.note_reads.remove(command)
        if command.opcode == OPC_GET_LOG and completion.status == ST_SUCCESS:
            lid = command.dwords.get(10, 0) & 0xFF
            rae = command.dwords.get(10, 0) >> 15 & 1
            if lid in LOG_EVENT and not rae:
                header = getattr(command, "note_header", None)
                self.log_read(lid, self.note_newest() if header is None else header)
        elif command.opcode == OPC_SET_FEATURES and completion.status == ST_SUCCESS:
            self._set_feature(command.dwords.get(10, 0), command.dwords.get(11, 0))

    def disabled(self, unsafe):
        if unsafe:
            self.unsafe_shutdowns += 1
        self._drain_requests()
        self.controller_disabled()

    def abrupt_shutdown(self):
        self._drain_requests()
        self.outstanding = []

    def _drain_requests(self):
        # Only a fetched request is owed its 0x008. One the host rang but the
        # controller never read gets no completion, so the verdict waits for
        # the fetch record of the command.
        for command in self.outstanding:
            command.aer_expect = (ST_ABORT_SQ_DELETED, None)
            command.aer_drained = True

    # SMART COUNTERS
    def _io_stat(self, command):
        entries = getattr(command, "entries", 1)
        if command.opcode == OPC_VECTOR_READ:
            self.read_commands += 1
            self.read_units += UNITS_PER_ENTRY * entries
        elif command.opcode == OPC_VECTOR_WRITE:
            self.write_commands += 1
            self.written_units += UNITS_PER_ENTRY * entries
        if command.opcode not in (OPC_VECTOR_READ, OPC_VECTOR_WRITE, OPC_VECTOR_COPY, OPC_CHUNK_RESET):
            return
        definite, possible = media_error(command)
        self.media_errors.add(int(definite), int(possible))

    def busy_time_bound(self):
        """Whole minutes of busy time cannot exceed the minutes since rst_n."""
        return (cycle_now() - self.power_on_cycle) // CYCLES_PER_MINUTE

    def die_went_offline(self):
        if not self.die_offline:
            self.die_offline = True
            if self.event_config >> 2 & 1:
                self.event(EVENT_SMART, INFO_RELIABILITY)

    # CHUNK NOTIFICATIONS
    def notify(self, chunks, cause, state=CHUNK_OFFLINE):
        """Chunks that changed state together, in an order the design may choose."""
        self.batches = getattr(self, "batches", 0) + 1
        for chunk in chunks:
            self.notes.append(Note(len(self.notes) + 1, chunk, state, cause, self.batches))
        if chunks:
            self.event(EVENT_VENDOR, INFO_NOTE)

    def note_newest(self):
        return len(self.notes)

    def host_write(self, address, payload, strobes, cycle, burst):
        # The header is taken as the data transfer starts, so the first
        # data beat of a read stands for that moment.
        for command in self.note_reads:
            if command.note_header is None and command.data is not None and any(
                    low <= address < high for low, high in command.data.ranges()):
                command.note_header = self.note_newest()

    # EVENTS
    def event(self, kind, info):
        # An event of a masked type is already in its log, so it is dropped.
        if kind not in self.pending and kind not in self.masked:
            self.pending[kind] = info
        self.deliver()

    def deliver(self):
        while self.outstanding:
            ready = [kind for kind in PRIORITY if kind in self.pending and kind not in self.masked]
            if not ready:
                return
            kind = ready[0]
            info = self.pending.pop(kind)
            command = self.outstanding.pop(0)
            command.aer_expect = (ST_SUCCESS, kind | info << 8 | EVENT_LOG[kind] << 16)
            self.masked.add(kind)

    def log_read(self, lid, newest):
        kind = LOG_EVENT[lid]
        ended = kind in self.masked
        self.masked.discard(kind)
        if lid == LID_NOTE and newest is not None:
            self.note_mark = newest
            # A read that ends the masking behind the ring raises a new event.
            if ended and self.note_newest() > newest:
                self.event(EVENT_VENDOR, INFO_NOTE)
        self.deliver()

    # FEATURES
    def _set_feature(self, cdw10, cdw11):
        fid = cdw10 & 0xFF
        if fid == FID_EVENT_CONFIG:
            self.event_config = cdw11 & 0xFF
        elif fid == FID_COALESCING:
            self.coalescing = cdw11 & 0xFFFF
        elif fid == FID_VECTOR_CONFIG:
            vector = cdw11 & 0xFFFF
            if vector:
                self.vector_cd[vector] = cdw11 >> 16 & 1

    def feature_value(self, fid, select=0, vector=0):
        if select == 3:
            return SEL_CAPABILITIES
        current = select == 0
        if fid == FID_EVENT_CONFIG:
            return self.event_config if current else 0
        if fid == FID_COALESCING:
            return self.coalescing if current else 0
        if fid == FID_VECTOR_CONFIG:
            cd = 1 if vector == 0 else (self.vector_cd.get(vector, 0) if current else 0)
            return vector | cd << 16
        raise ValueError(f"no model of FID 0x{fid:02x}")

    # PAGES
    def error_page(self):
        page = bytearray(PAGE_BYTES[LID_ERROR])
        for slot, record in enumerate(reversed(self.errors[-ERROR_ENTRIES:])):
            page[slot * ERROR_ENTRY_BYTES:(slot + 1) * ERROR_ENTRY_BYTES] = error_entry(record)
        return bytes(page)

    def smart_page(self):
        page = bytearray(PAGE_BYTES[LID_SMART])
        for offset, (low, _) in smart_fields(self).items():
            page[offset:offset + (1 if offset == 0 else 16)] = low.to_bytes(1 if offset == 0 else 16, "little")
        return bytes(page)

    def note_page(self, mark=None):
        page = bytearray(PAGE_BYTES[LID_NOTE])
        newest = self.note_newest()
        mark = self.note_mark if mark is None else mark
        struct.pack_into("<QQ", page, 0, newest, max(0, newest - NOTE_DEPTH - mark))
        for note in self.notes[-NOTE_DEPTH:]:
            offset = NOTE_HEADER_BYTES + NOTE_ENTRY_BYTES * ((note.seq - 1) % NOTE_DEPTH)
            page[offset:offset + NOTE_ENTRY_BYTES] = note_entry(self.build, note)
        return bytes(page)

    def page(self, lid):
        return {LID_ERROR: self.error_page, LID_SMART: self.smart_page, LID_NOTE: self.note_page}[lid]()


def thousands(units):
    return (units + 999) // 1000


def error_entry(record):
    entry = bytearray(ERROR_ENTRY_BYTES)
    struct.pack_into("<QHHHHQIBB", entry, 0, record.count, record.sqid, record.cid, (record.status << 1) & 0xFFFF,
                     0xFFFF, 0, record.nsid, 0, 0)
    return bytes(entry)


def media_error(command):
    """Whether a completed I/O command surely, or possibly, had an entry end with a media status."""
    completion = command.completion
    if completion.status == ST_ABORT_REQUESTED:
        return False, False
    bitmap = completion.bitmap
    definite = completion.status in MEDIA_STATUSES
    possible = definite
    expectation = command.expect
    lowest = (bitmap & -bitmap).bit_length() - 1 if bitmap else None
    for index in range(64):
        if not bitmap >> index & 1 or index == lowest:
            continue
        if expectation is None:
            possible = True
            continue
        allowed = expectation.entries[index].allowed - {ST_SUCCESS}
        if allowed and allowed <= MEDIA_STATUSES:
            definite = True
        if allowed & MEDIA_STATUSES:
            possible = True
    return definite, possible or definite


# PAGE COMPARISON
SWAP_WINDOW = 200


def expected_slice(page, offset, length):
    padded = page + bytes(max(0, offset + length - len(page)))
    return padded[offset:offset + length]


def error_differences(logs, offset, seen):
    """Entries of the error page that differ from the model.

    Errors from two sources a few cycles apart may take their sequence
    numbers in either order, so an entry may hold a record within
    SWAP_WINDOW cycles of the one the model put in its slot.
    """
    records = list(reversed(logs.errors[-ERROR_ENTRIES:]))
    page = logs.error_page()
    differences = []
    used = set()
    for slot in range(ERROR_ENTRIES):
        low = max(offset, slot * ERROR_ENTRY_BYTES)
        high = min(offset + len(seen), (slot + 1) * ERROR_ENTRY_BYTES)
        if low >= high:
            continue
        part = seen[low - offset:high - offset]
        if part == page[low:high]:
            if slot < len(records):
                used.add(records[slot].count)
            continue
        if slot >= len(records):
            differences.append(f"error entry {slot} should be empty")
            continue
        record = records[slot]
        matched = False
        for other in records:
            if other.count in used or abs(other.cycle - record.cycle) > SWAP_WINDOW:
                continue
            swapped = dataclasses.replace(other, count=record.count)
            entry = error_entry(swapped)
            if part == entry[low - slot * ERROR_ENTRY_BYTES:high - slot * ERROR_ENTRY_BYTES]:
                used.add(other.count)
                matched = True
                break
        if not matched:
            raw = bytes(ERROR_ENTRY_BYTES)
            if low == slot * ERROR_ENTRY_BYTES and high == low + ERROR_ENTRY_BYTES:
                raw = part
            count, sqid, cid, field = struct.unpack_from("<QHHH", raw, 0)
            differences.append(f"error entry {slot}: count {count} SQID {sqid} CID 0x{cid:04x} status field "
                               f"0x{field:04x}, expected count {record.count} {record.describe()}")
    return differences


SMART_NAMES = {0: "critical warning", 32: "data units read", 48: "data units written", 64: "host read commands",
               80: "host write commands", 96: "controller busy time", 112: "power cycles", 128: "power on hours",
               144: "unsafe shutdowns", 160: "media errors", 176: "error log entries"}


def smart_fields(logs):
    """Bounds of every SMART counter the model knows, by byte offset."""
    return {0: (0x04 if logs.die_offline else 0,) * 2, 32: (thousands(logs.read_units),) * 2,
            48: (thousands(logs.written_units),) * 2, 64: (logs.read_commands,) * 2,
            80: (logs.write_commands,) * 2, 96: (0, logs.busy_time_bound()), 112: (0, 0), 128: (0, 0),
            144: (logs.unsafe_shutdowns,) * 2, 160: (logs.media_errors.low, logs.media_errors.high),
            176: (logs.error_count,) * 2}


def smart_differences(logs, offset, seen, before=None):
    """SMART fields outside their bounds, from the model before and after the read when traffic runs."""
    after = smart_fields(logs)
    before = after if before is None else before
    differences = []
    covered = set()
    end = offset + len(seen)
    for start, (low_after, high_after) in after.items():
        width = 1 if start == 0 else 16
        low = before[start][0]
        if offset <= start and start + width <= end:
            value = int.from_bytes(seen[start - offset:start - offset + width], "little")
            if not low <= value <= high_after:
                bound = f"{low}" if low == high_after else f"{low} to {high_after}"
                differences.append(f"SMART {SMART_NAMES[start]} reads {value}, expected {bound}")
            covered.update(range(start, start + width))
        elif start < end and offset < start + width:
            # A slice that cuts the field is held against the bounds' own bytes.
            first, last = max(start, offset), min(start + width, end)
            covered.update(range(first, last))
            part = seen[first - offset:last - offset]
            candidates = {low, low_after, high_after}
            if not any(value.to_bytes(width, "little")[first - start:last - start] == part for value in candidates):
                differences.append(f"SMART {SMART_NAMES[start]} bytes {first - start} to {last - start - 1} read "
                                   f"{part.hex()}, expected those of {sorted(candidates)}")
    for byte in range(offset, end):
        if byte not in covered and seen[byte - offset]:
            differences.append(f"SMART byte {byte} reads 0x{seen[byte - offset]:02x}, expected 0")
            break
    return differences


def note_entry(build, note):
    group, pu, number = build.chunk_address(note.chunk)
    return struct.pack("<QQBB6xI4x", note.seq, build.lba(group, pu, number, 0), note.state, note.cause, 1)


def note_differences(logs, offset, seen, mark=None):
    """Header and slots of the notification page that differ from the model.

    Chunks that changed state in one event may take their sequence numbers
    in any order, so a slot may hold another chunk of its batch.
    """
    page = logs.note_page(mark)
    differences = []
    end = offset + len(seen)
    low, high = offset, min(end, NOTE_HEADER_BYTES)
    if low < high and seen[:high - low] != page[low:high]:
        differences.append(f"notification header bytes {low} to {high - 1} are {seen[:high - low].hex()}, "
                           f"expected {page[low:high].hex()}")
    by_slot = {(note.seq - 1) % NOTE_DEPTH: note for note in logs.notes[-NOTE_DEPTH:]}
    used = set()
    for slot in range(NOTE_DEPTH):
        first = NOTE_HEADER_BYTES + slot * NOTE_ENTRY_BYTES
        low, high = max(offset, first), min(end, first + NOTE_ENTRY_BYTES)
        if low >= high:
            continue
        part = seen[low - offset:high - offset]
        if part == page[low:high]:
            if slot in by_slot:
                used.add(by_slot[slot].seq)
            continue
        note = by_slot.get(slot)
        matched = False
        if note is not None:
            for other in logs.notes:
                if other.batch != note.batch or other.seq in used:
                    continue
                entry = note_entry(logs.build, dataclasses.replace(other, seq=note.seq))
                if part == entry[low - first:high - first]:
                    used.add(other.seq)
                    matched = True
                    break
        if not matched:
            expected = "empty" if note is None else (f"seq {note.seq} chunk {note.chunk} state 0x{note.state:02x} "
                                                     f"cause {note.cause}")
            differences.append(f"notification slot {slot} bytes {low - first} to {high - first - 1} are "
                               f"{part.hex()}, expected {expected}")
        if len(differences) > 6:
            break
    if end > PAGE_BYTES[LID_NOTE] and any(seen[max(0, PAGE_BYTES[LID_NOTE] - offset):]):
        differences.append("bytes past the end of the notification page are not zero")
    return differences


def page_differences(logs, lid, offset, seen, before=None, mark=None):
    if lid == LID_ERROR:
        differences = error_differences(logs, offset, seen[:max(0, PAGE_BYTES[LID_ERROR] - offset)])
        tail = seen[max(0, PAGE_BYTES[LID_ERROR] - offset):]
        if any(tail):
            differences.append("bytes past the end of the error page are not zero")
        return differences
    if lid == LID_SMART:
        return smart_differences(logs, offset, seen, before)
    return note_differences(logs, offset, seen, mark)


# HOST SIDE
class LogAgent:
    """Reads log pages, sends AERs and features, and checks them against the log model."""

    def __init__(self, env):
        self.env = env
        logs = getattr(env.model, "logs", None)
        if logs is None or not env.reuse:
            logs = LogModel(env.build)
            env.model.logs = logs
        self.logs = logs
        if logs not in env.host.listeners:
            env.host.listeners.append(logs)
        observers = env.host_axi.write_observers
        observers[:] = [observer for observer in observers
                        if getattr(observer, "__func__", None) is not LogModel.host_write]
        observers.append(logs.host_write)
        self.aers = []

    # GET LOG PAGE
    async def get_log(self, lid, offset, length, rae=0, nsid=0, numd=None, pad=64):
        self.env.log.info("Get Log Page 0x%02x at %d, %d bytes, RAE %d", lid, offset, length, rae)
        dwords = length // 4 - 1 if numd is None else numd
        cdw10 = lid | rae << 15 | (dwords & 0xFFFF) << 16
        command = await self.env.host.admin(OPC_GET_LOG, {10: cdw10, 11: dwords >> 16, 12: offset & 0xFFFFFFFF,
                                                          13: offset >> 32}, nsid=nsid,
                                            data_length=min(length, LOG_LENGTH_MAX) + pad, wait=False)
        try:
            await with_timeout(command.done.wait(), ADMIN_LIMIT * CLOCK_PERIOD_PS, "ps")
        except SimTimeoutError:
            self.env.fail(f"Get Log Page 0x{lid:02x} at {offset} of {length} bytes did not complete in "
                          f"{ADMIN_LIMIT} cycles")
        data = command.data.read()
        untouched = data[length:] if command.status == ST_SUCCESS else data
        if any(byte != 0xA5 for byte in untouched):
            self.env.fail(f"Get Log Page 0x{lid:02x} at {offset} of {length} bytes wrote host memory "
                          + ("past its length" if command.status == ST_SUCCESS else "although it failed"))
        return command, data[:length]

    async def check_log(self, lid, offset=0, length=None, rae=1, nsid=0):
        length = PAGE_BYTES[lid] if length is None else length
        # The read that moves the notification mark reports the mark before it.
        before = smart_fields(self.logs)
        mark = self.logs.note_mark
        command, data = await self.get_log(lid, offset, length, rae, nsid)
        if command.status != ST_SUCCESS:
            self.env.fail(f"Get Log Page 0x{lid:02x} at {offset} of {length} bytes failed with "
                          f"{status_name(command.status)}")
        differences = page_differences(self.logs, lid, offset, data, before, mark)
        if differences:
            self.env.fail(f"Get Log Page 0x{lid:02x} at {offset} of {length} bytes: " + "; ".join(differences))
        return data

    async def expect_log_status(self, lid, offset, length, status, numd=None):
        command, _ = await self.get_log(lid, offset, length, numd=numd)
        if command.status != status:
            self.env.fail(f"Get Log Page 0x{lid:02x} at {offset} of {length} bytes: status "
                          f"{status_name(command.status)}, expected {status_name(status)}")

    # FEATURES
    async def set_feature(self, fid, value, save=False):
        return await self.env.host.admin(OPC_SET_FEATURES, {10: fid | int(save) << 31, 11: value})

    async def get_feature(self, fid, select=0, cdw11=0):
        return await self.env.host.admin(OPC_GET_FEATURES, {10: fid | select << 8, 11: cdw11})

    # ASYNCHRONOUS EVENTS
    async def submit_aer(self):
        command = await self.env.host.admin(OPC_AER, {}, wait=False)
        self.aers.append(command)
        return command

    def check_aers(self, commands=None):
        """Every AER that completed matches the model, and every other one is still owed nothing."""
        for command in self.aers if commands is None else commands:
            expected = command.aer_expect
            if getattr(command, "aer_drained", False) and command.fetch_cycle is None:
                expected = None
            if not command.done.is_set():
                if expected is not None:
                    self.env.fail(f"AER cid {command.cid} has not completed, expected "
                                  f"{status_name(expected[0])}" + (f" DW0 0x{expected[1]:06x}"
                                                                   if expected[1] is not None else ""))
                continue
            completion = command.completion
            if expected is None:
                self.env.fail(f"AER cid {command.cid} completed with {status_name(completion.status)} DW0 "
                              f"0x{completion.dw0:x}, but no event is owed to it")
            status, dw0 = expected
            if completion.status != status or (dw0 is not None and completion.dw0 != dw0):
                self.env.fail(f"AER cid {command.cid} completed with {status_name(completion.status)} DW0 "
                              f"0x{completion.dw0:x}, expected {status_name(status)}"
                              + (f" DW0 0x{dw0:06x}" if dw0 is not None else ""))

    def open_aers(self):
        return [command for command in self.aers if not command.done.is_set()]
