import dataclasses
import struct

import cocotb
from cocotb.triggers import Event, Timer

from . import coverage
from .config import (CLOCK_PERIOD_PS, HOST_PAGE, OPC_CREATE_CQ, OPC_CREATE_SQ, OPC_DELETE_CQ, OPC_DELETE_SQ,
                     OPC_GEOMETRY, OPC_GET_FEATURES, OPC_GET_LOG, OPC_IDENTIFY, OPC_SET_FEATURES, REG_ACQ, REG_AQA,
                     REG_ASQ, REG_CC, REG_CSTS, REG_DOORBELL, REG_MSIX_TABLE, SECTOR_BYTES, status_name)
from .ticker import cycle_now

HOST_BASE = 0x0000_0012_0000_0000
MSI_BASE = 0x0000_0000_FEE0_0000
SQE_BYTES = 64
CQE_BYTES = 16
CANARY = 0xA5


@dataclasses.dataclass
class Completion:
    dw0: int
    dw1: int
    sq_head: int
    sqid: int
    cid: int
    phase: int
    status: int
    dnr: int
    more: int
    cycle: int
    slot: int

    @property
    def bitmap(self):
        return self.dw0 | (self.dw1 << 32)


class Command:
    def __init__(self, sqid, opcode, dwords):
        self.sqid = sqid
        self.opcode = opcode
        self.dwords = dwords
        self.cid = None
        self.completion = None
        self.done = Event()
        self.submit_cycle = None
        self.doorbell_cycle = None
        self.expect = None
        self.data = None
        self.entries = 1
        self.lbas = []
        self.note = ""
        self.prepare = None
        self.flags = 0                 # FUSE [1:0] and PSDT [7:6] of DW0 bits 15:8
        self.slot = None
        self.fetch_cycle = None        # first SQ read that covered the entry
        self.complete_cycle = None

    @property
    def status(self):
        return self.completion.status

    def __repr__(self):
        return f"command 0x{self.opcode:02x} cid {self.cid} on SQ {self.sqid}{' ' + self.note if self.note else ''}"


class Buffer:
    """A host data buffer of whole sectors, spread over scattered pages."""

    def __init__(self, host, length, offset=0, list_offset=None, contiguous=False):
        self.host = host
        self.length = length
        self.offset = offset
        self.segments = []
        remaining = length
        first = min(remaining, HOST_PAGE - offset)
        if contiguous:
            base = host.alloc(offset + length)
            self.segments.append((base + offset, first))
            position = base + offset + first
            remaining -= first
            while remaining > 0:
                take = min(remaining, HOST_PAGE)
                self.segments.append((position, take))
                position += take
                remaining -= take
        else:
            self.segments.append((host.alloc(HOST_PAGE) + offset, first))
            remaining -= first
            while remaining > 0:
                take = min(remaining, HOST_PAGE)
                self.segments.append((host.alloc(HOST_PAGE), take))
                remaining -= take
        self.prp1 = self.segments[0][0]
        self.list_pages = []
        if len(self.segments) == 1:
            self.prp2 = 0
        elif len(self.segments) == 2:
            self.prp2 = self.segments[1][0]
        else:
            self.prp2 = self._build_list(list_offset or 0)

    def _build_list(self, list_offset):
        entries = [address for address, _ in self.segments[1:]]
        page = self.host.alloc(HOST_PAGE)
        self.list_pages.append(page)
        pointer = page + list_offset
        start = pointer
        while entries:
            room = (HOST_PAGE - (pointer % HOST_PAGE)) // 8
            if len(entries) <= room:
                for entry in entries:
                    self.host.memory.write_u64(pointer, entry)
                    pointer += 8
                entries = []
            else:
                for entry in entries[:room - 1]:
                    self.host.memory.write_u64(pointer, entry)
                    pointer += 8
                entries = entries[room - 1:]
                following = self.host.alloc(HOST_PAGE)
                self.list_pages.append(following)
                self.host.memory.write_u64(pointer, following)
                pointer = following
        return start

    def fill(self, data):
        position = 0
        for address, length in self.segments:
            self.host.memory.write(address, data[position:position + length])
            position += length

    def canary(self):
        self.fill(bytes([CANARY]) * self.length)

    def read(self, start=0, length=None):
        if length is None:
            length = self.length - start
        out = bytearray()
        position = 0
        for address, size in self.segments:
            low = max(start, position)
            high = min(start + length, position + size)
            if low < high:
                out += self.host.memory.read(address + (low - position), high - low)
            position += size
        return bytes(out)

    def sector(self, index):
        return self.read(index * SECTOR_BYTES, SECTOR_BYTES)

    def ranges(self):
        return [(address, address + length) for address, length in self.segments]


@dataclasses.dataclass
class SubmissionQueue:
    qid: int
    base: int
    size: int
    cqid: int
    priority: int = 0
    tail: int = 0
    head: int = 0
    next_cid: int = 0
    doorbell_pending: bool = False


@dataclasses.dataclass
class CompletionQueue:
    qid: int
    base: int
    size: int
    vector: int
    interrupts: bool
    head: int = 0
    phase: int = 1
    tail_expected: int = 0
    doorbell_head: int = 0
    held: bool = False
    unconsumed: int = 0
    written: int = 0
    ack_cycles: list = dataclasses.field(default_factory=list)


class NvmeHost:
    """Host software: queues, commands, completions and MSI-X capture."""

    def __init__(self, env):
        self.env = env
        self.regs = env.regs
        self.memory = env.host_memory
        self.axi = env.host_axi
        self.build = env.build
        self.fail = env.fail
        self.next_free = HOST_BASE
        self.sqs = {}
        self.cqs = {}
        self.outstanding = {}
        self.completed = []
        self.listeners = []
        self.msi_messages = []
        self.msi_credit = {}
        self.masked_ever = set()
        self.msi_table = {}
        self.fetch_log = []
        self.doorbell_lock = None
        self.doorbell_task = None
        self.doorbell_wake = Event()
        self.auto_doorbell = True
        self.strict_sq_head = True
        self.axi.write_observers.append(self._on_write)
        self.axi.b_observers.append(self._on_write_response)
        self.axi.ar_observers.append(self._on_read)
        self.cq_ranges = []

    def adopt(self, env):
        """Serve a new test with the queues and memory of the last one."""
        self.env = env
        self.regs = env.regs
        self.fail = env.fail
        self.listeners = []
        self.doorbell_task = None
        self.doorbell_wake = Event()
        self.auto_doorbell = True

    # MEMORY
    def alloc(self, size, align=HOST_PAGE):
        address = (self.next_free + align - 1) // align * align
        self.next_free = address + size
        return address

    # CONTROLLER BRING-UP
    async def wait_ready(self, value=1, limit=2_000_000, poll=500):
        start = cycle_now()
        while True:
            status = await self.regs.read(REG_CSTS)
            if status & 2:
                self.fail(f"CSTS.CFS set (CSTS 0x{status:x})")
            if status & 1 == value:
                return cycle_now() - start
            if cycle_now() - start > limit:
                self.fail(f"CSTS.RDY did not become {value} in {limit} cycles (CSTS 0x{status:x})")
            await Timer(poll * CLOCK_PERIOD_PS, unit="ps")

    def _retire_cq(self, cq):
        # keep the acknowledged CQEs of a deleted queue for the MSI-X count
        if cq.interrupts:
            self.msi_credit[cq.vector] = self.msi_credit.get(cq.vector, 0) + len(cq.ack_cycles)

    async def setup_admin(self, sq_entries=32, cq_entries=32):
        self.fetch_log.clear()
        self.sqs.clear()
        for cq in self.cqs.values():
            self._retire_cq(cq)
        self.cqs.clear()
        self.outstanding.clear()
        asq = self.alloc(sq_entries * SQE_BYTES)
        acq = self.alloc(cq_entries * CQE_BYTES)
        self.memory.write(acq, bytes(cq_entries * CQE_BYTES))
        await self.regs.write(REG_AQA, (sq_entries - 1) | ((cq_entries - 1) << 16))
        await self.regs.write64(REG_ASQ, asq)
        await self.regs.write64(REG_ACQ, acq)
        self.sqs[0] = SubmissionQueue(0, asq, sq_entries, 0)
        self.cqs[0] = CompletionQueue(0, acq, cq_entries, 0, True)
        self._update_cq_ranges()

    async def enable(self, ams=0, limit=2_000_000):
        value = 1 | (ams << 11) | (6 << 16) | (4 << 20)
        await self.regs.write(REG_CC, value)
        return await self.wait_ready(1, limit)

    async def disable(self, limit=200_000):
        value = await self.regs.read(REG_CC)
        status = await self.regs.read(REG_CSTS)
        # Clearing EN counts as an unsafe shutdown unless a normal shutdown
        # completed or an abrupt one was asked for.
        unsafe = bool(value & 1) and (status >> 2) & 3 != 2 and (value >> 14) & 3 in (0, 1)
        for listener in self.listeners:
            if hasattr(listener, "disabled"):
                listener.disabled(unsafe)
        await self.regs.write(REG_CC, value & ~1)
        cycles = await self.wait_ready(0, limit, poll=50)
        for cq in self.cqs.values():
            cq.held = False
        return cycles

    def start(self):
        if self.doorbell_task is None:
            self.doorbell_task = cocotb.start_soon(self._doorbell_loop())

    # QUEUES
    def _update_cq_ranges(self):
        self.cq_ranges = [(cq.base, cq.base + cq.size * CQE_BYTES, cq) for cq in self.cqs.values()]

    async def create_cq(self, qid, size, vector=0, interrupts=True, contiguous=1, expect=None):
        base = self.alloc(size * CQE_BYTES)
        self.memory.write(base, bytes(size * CQE_BYTES))
        dwords = {6: base & 0xFFFFFFFF, 7: base >> 32, 10: qid | ((size - 1) << 16),
                  11: contiguous | (int(interrupts) << 1) | (vector << 16)}
        command = await self.admin(OPC_CREATE_CQ, dwords)
        if command.status == 0:
            self.cqs[qid] = CompletionQueue(qid, base, size, vector, interrupts)
            self._update_cq_ranges()
        return command

    async def create_sq(self, qid, size, cqid, priority=0, contiguous=1):
        base = self.alloc(size * SQE_BYTES)
        dwords = {6: base & 0xFFFFFFFF, 7: base >> 32, 10: qid | ((size - 1) << 16),
                  11: contiguous | (priority << 1) | (cqid << 16)}
        command = await self.admin(OPC_CREATE_SQ, dwords)
        if command.status == 0:
            self.sqs[qid] = SubmissionQueue(qid, base, size, cqid, priority)
        return command

    async def delete_sq(self, qid):
        command = await self.admin(OPC_DELETE_SQ, {10: qid})
        if command.status == 0:
            self.sqs.pop(qid, None)
        return command

    async def delete_cq(self, qid):
        command = await self.admin(OPC_DELETE_CQ, {10: qid})
        if command.status == 0 and qid in self.cqs:
            self._retire_cq(self.cqs.pop(qid))
            self._update_cq_ranges()
        return command

    async def create_pairs(self, count, size=64, vector=None, interrupts=True):
        for qid in range(1, count + 1):
            command = await self.create_cq(qid, size, qid if vector is None else vector, interrupts)
            if command.status:
                self.fail(f"create CQ {qid} failed with {status_name(command.status)}")
            command = await self.create_sq(qid, size, qid)
            if command.status:
                self.fail(f"create SQ {qid} failed with {status_name(command.status)}")

    # ADMIN
    async def admin(self, opcode, dwords, nsid=0, data_length=0, wait=True, flags=0):
        buffer = None
        words = dict(dwords)
        if data_length:
            buffer = Buffer(self, data_length, contiguous=False)
            buffer.canary()
            words[6] = buffer.prp1 & 0xFFFFFFFF
            words[7] = buffer.prp1 >> 32
            words[8] = buffer.prp2 & 0xFFFFFFFF
            words[9] = buffer.prp2 >> 32
        words[1] = nsid
        command = Command(0, opcode, words)
        command.flags = flags
        command.data = buffer
        await self.submit(command)
        if wait:
            await self.wait(command)
        return command

    async def identify(self, cns, nsid=0):
        command = await self.admin(OPC_IDENTIFY, {10: cns}, nsid=nsid, data_length=4096)
        return command, command.data.read() if command.status == 0 else None

    async def geometry(self):
        command = await self.admin(OPC_GEOMETRY, {}, nsid=1, data_length=4096)
        return command, command.data.read() if command.status == 0 else None

    async def get_log(self, lid, offset, length, nsid=1):
        dwords = ((length // 4) - 1)
        command = await self.admin(OPC_GET_LOG, {10: lid | ((dwords & 0xFFFF) << 16), 11: dwords >> 16,
                                                 12: offset & 0xFFFFFFFF, 13: offset >> 32},
                                   nsid=nsid, data_length=length)
        return command, command.data.read() if command.status == 0 else None

    async def set_features(self, fid, value):
        return await self.admin(OPC_SET_FEATURES, {10: fid, 11: value})

    async def get_features(self, fid):
        return await self.admin(OPC_GET_FEATURES, {10: fid})

    # SUBMISSION
    def _sqe(self, command):
        words = [0] * 16
        for index, value in command.dwords.items():
            words[index] = value & 0xFFFFFFFF
        words[0] = command.opcode | (command.flags << 8) | (command.cid << 16)
        return struct.pack("<16I", *words)

    def _free_cid(self, sq):
        while True:
            cid = sq.next_cid
            sq.next_cid = (sq.next_cid + 1) & 0xFFFF
            if (sq.qid, cid) not in self.outstanding:
                return cid

    async def submit(self, command, ring=True):
        sq = self.sqs.get(command.sqid)
        if sq is None:
            self.fail(f"submit to missing SQ {command.sqid}")
        while (sq.tail + 1) % sq.size == sq.head:
            sq.space = Event()
            await sq.space.wait()
        command.cid = self._free_cid(sq)
        if command.prepare is not None:
            command.prepare(command)
        self.memory.write(sq.base + sq.tail * SQE_BYTES, self._sqe(command))
        command.slot = sq.tail
        sq.tail = (sq.tail + 1) % sq.size
        if sq.tail == 0:
            coverage.sample_queue("sq_wrap")
        if (sq.tail + 1) % sq.size == sq.head:
            coverage.sample_queue("sq_full")
        self.outstanding[(sq.qid, command.cid)] = command
        command.submit_cycle = cycle_now()
        for listener in self.listeners:
            listener.submitted(command)
        if ring:
            await self.ring(sq.qid)
        return command

    async def ring(self, sqid):
        sq = self.sqs[sqid]
        await self.regs.write(REG_DOORBELL + 8 * sqid, sq.tail)

    async def wait(self, command, limit=None):
        await command.done.wait()
        return command

    async def wait_all(self, commands):
        for command in commands:
            await command.done.wait()

    # COMPLETIONS
    def _on_write(self, address, payload, strobes, cycle, burst):
        if MSI_BASE <= address < MSI_BASE + 0x10000:
            return
        for low, high, cq in self.cq_ranges:
            if low <= address < high:
                self._cqe_written(cq, address, strobes, cycle)
                return

    def _cqe_written(self, cq, address, strobes, cycle):
        slot = (address - cq.base) // CQE_BYTES
        if strobes != 0xFFFF or address % CQE_BYTES:
            self.fail(f"CQ {cq.qid}: CQE write at 0x{address:x} with strobes 0x{strobes:04x}")
        if slot != cq.tail_expected:
            self.fail(f"CQ {cq.qid}: CQE written to slot {slot}, the tail is {cq.tail_expected}")
        if (cq.tail_expected + 1) % cq.size == cq.doorbell_head:
            self.fail(f"CQ {cq.qid}: CQE posted into a full queue (slot {slot}, head doorbell {cq.doorbell_head})")
        cq.tail_expected = (cq.tail_expected + 1) % cq.size
        if (cq.tail_expected + 1) % cq.size == cq.doorbell_head:
            coverage.sample_queue("cq_full")
        cq.unconsumed += 1
        cq.written += 1
        if not cq.held:
            self.consume(cq, cycle)

    def consume(self, cq, cycle=None, limit=None):
        cycle = cycle_now() if cycle is None else cycle
        taken = 0
        while cq.unconsumed and (limit is None or taken < limit):
            address = cq.base + cq.head * CQE_BYTES
            raw = self.memory.read(address, CQE_BYTES)
            dw0, dw1, dw2, dw3 = struct.unpack("<4I", raw)
            phase = (dw3 >> 16) & 1
            if phase != cq.phase:
                self.fail(f"CQ {cq.qid}: CQE in slot {cq.head} has phase {phase}, expected {cq.phase}")
            completion = Completion(dw0, dw1, dw2 & 0xFFFF, dw2 >> 16, dw3 & 0xFFFF, phase,
                                    (dw3 >> 17) & 0x7FF, dw3 >> 31, (dw3 >> 30) & 1, cycle, cq.head)
            cq.head = (cq.head + 1) % cq.size
            if cq.head == 0:
                cq.phase ^= 1
                coverage.sample_queue("cq_wrap")
            cq.unconsumed -= 1
            taken += 1
            self._complete(cq, completion)
        if taken and self.auto_doorbell:
            self.doorbell_wake.set()
        return taken

    def _complete(self, cq, completion):
        key = (completion.sqid, completion.cid)
        command = self.outstanding.pop(key, None)
        if command is None:
            self.fail(f"CQ {cq.qid}: CQE for SQ {completion.sqid} CID {completion.cid} matches no outstanding "
                      f"command (status {status_name(completion.status)})")
        sq = self.sqs.get(completion.sqid)
        if sq is not None and sq.cqid != cq.qid:
            self.fail(f"CQE of SQ {sq.qid} posted to CQ {cq.qid}, expected CQ {sq.cqid}")
        if completion.dnr:
            self.fail(f"{command}: DNR set in the CQE")
        if sq is not None:
            self._sq_head(sq, completion.sq_head, command)
        command.completion = completion
        command.complete_cycle = completion.cycle
        self.completed.append(command)
        for listener in self.listeners:
            listener.completed(command)
        command.done.set()

    def _sq_head(self, sq, head, command):
        if head >= sq.size:
            self.fail(f"SQ {sq.qid}: head {head} in a CQE is past the queue size {sq.size}")
        # The head may only move forward, up to the tail the host wrote.
        used_before = (sq.tail - sq.head) % sq.size
        used_after = (sq.tail - head) % sq.size
        if used_after > used_before:
            self.fail(f"SQ {sq.qid}: head moved back from {sq.head} to {head} (tail {sq.tail})")
        consumed = (command.slot + 1) % sq.size
        if self.strict_sq_head and (sq.tail - head) % sq.size > (sq.tail - consumed) % sq.size:
            self.fail(f"SQ {sq.qid}: CQE of the SQE in slot {command.slot} reports head {head}, "
                      f"before that SQE was fetched")
        sq.head = head
        space = getattr(sq, "space", None)
        if space is not None:
            space.set()

    async def _doorbell_loop(self):
        while True:
            await self.doorbell_wake.wait()
            self.doorbell_wake.clear()
            for cq in list(self.cqs.values()):
                if cq.doorbell_head != cq.head:
                    await self.write_cq_doorbell(cq.qid)

    async def write_cq_doorbell(self, qid, value=None):
        cq = self.cqs[qid]
        value = cq.head if value is None else value
        # The design cannot post against a head it has not been told, so the
        # full check uses the value from the moment the write is issued.
        cq.doorbell_head = value
        await self.regs.write(REG_DOORBELL + 8 * qid + 4, value)

    def hold(self, qid, held=True):
        cq = self.cqs[qid]
        cq.held = held
        if not held:
            self.consume(cq)

    # MSI-X
    async def program_msix(self, vector, masked=False):
        address = MSI_BASE + 16 * vector
        data = 0x5A00 + vector
        base = REG_MSIX_TABLE + 16 * vector
        await self.regs.write(base, address & 0xFFFFFFFF)
        await self.regs.write(base + 4, address >> 32)
        await self.regs.write(base + 8, data)
        await self.regs.write(base + 12, 1 if masked else 0)
        self.msi_table[vector] = (address, data)

    def forget_interrupts(self):
        """After rst_n no message is owed for CQEs written before it."""
        for vector in set(self.msi_table) | set(self.msi_credit):
            acked = self.msi_credit.get(vector, 0) + sum(len(cq.ack_cycles) for cq in self.cqs.values()
                                                         if cq.interrupts and cq.vector == vector)
            sent = sum(1 for message in self.msi_messages if message[0] == vector)
            self.msi_credit[vector] = self.msi_credit.get(vector, 0) + sent - acked
        # rst_n masks every vector and clears the table
        self.msi_table.clear()
        self.masked_ever.clear()

    async def mask(self, vector, masked=True):
        if masked:
            self.masked_ever.add(vector)
        await self.regs.write(REG_MSIX_TABLE + 16 * vector + 12, 1 if masked else 0)

    def _on_write_response(self, burst, cycle):
        address = burst.address
        if MSI_BASE <= address < MSI_BASE + 0x10000:
            self._msi(burst, cycle)
            return
        for low, high, cq in self.cq_ranges:
            if low <= address < high:
                cq.ack_cycles.append(cycle)
                return

    def _msi(self, burst, cycle):
        matches = [vector for vector, (address, data) in self.msi_table.items()
                   if address == burst.address]
        if len(matches) != 1:
            self.fail(f"MSI-X write to 0x{burst.address:x} matches no programmed vector")
        vector = matches[0]
        address, data = self.msi_table[vector]
        lane = address % 16
        strobes = burst.strobes[0]
        if burst.beats != 1 or strobes != 0xF << lane:
            self.fail(f"MSI-X write for vector {vector} with {burst.beats} beats and strobes 0x{strobes:04x}")
        value = (burst.data[0] >> (8 * lane)) & 0xFFFFFFFF
        if value != data:
            self.fail(f"MSI-X write for vector {vector} carries 0x{value:x}, expected 0x{data:x}")
        # Messages may cover one CQE each or several together, so the n-th
        # message of a vector needs n CQE writes acknowledged before it.
        acked = sum(1 for cq in self.cqs.values() if cq.interrupts and cq.vector == vector
                    for ack in cq.ack_cycles if ack < burst.accept_cycle)
        sent = 1 + sum(1 for message in self.msi_messages if message[0] == vector)
        if sent > acked + self.msi_credit.get(vector, 0):
            self.fail(f"MSI-X message {sent} on vector {vector} with only {acked} CQE writes acknowledged before it")
        self.msi_messages.append((vector, burst.accept_cycle, cycle))
        for listener in self.listeners:
            if hasattr(listener, "interrupt"):
                listener.interrupt(vector, burst.accept_cycle, cycle)

    # FETCH LOG
    def _on_read(self, burst, cycle):
        for sq in self.sqs.values():
            low = sq.base
            high = sq.base + sq.size * SQE_BYTES
            if low <= burst.address < high:
                first = (burst.address - low) // SQE_BYTES
                count = (burst.beats * 16) // SQE_BYTES
                self.fetch_log.append((cycle, sq.qid, first, count, burst))
                self._mark_fetched(sq.qid, first, count, cycle)
                return

    def _mark_fetched(self, sqid, first, count, cycle):
        for command in self.outstanding.values():
            if command.sqid == sqid and command.fetch_cycle is None and first <= command.slot < first + count \
                    and command.submit_cycle <= cycle:
                command.fetch_cycle = cycle
