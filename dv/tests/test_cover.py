import random

import cocotb
import pyuvm
from cocotb.triggers import Timer

from tb import bch
from tb.axi import RESP_DECERR, RESP_SLVERR
from tb.config import (CLOCK_PERIOD_PS, HOST_PAGE, MAX_OPEN_PER_PU, OPC_ABORT, OPC_AER, OPC_CHUNK_RESET,
                       OPC_CREATE_CQ, OPC_CREATE_SQ, OPC_DELETE_CQ, OPC_DELETE_SQ, OPC_GET_FEATURES,
                       OPC_SET_FEATURES, OPC_VECTOR_READ, OPC_VECTOR_WRITE, REG_DOORBELL, REG_TIMEOUT_ERASE,
                       REG_TIMEOUT_PROG, SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE, ST_ABORT_SQ_DELETED,
                       ST_COPY_SOURCE_FAILED, ST_CQ_INVALID, ST_DATA_XFER_ERROR, ST_FEATURE_NOT_SAVEABLE,
                       ST_INVALID_FIELD, ST_INVALID_NS, ST_INVALID_OPCODE, ST_INVALID_QDELETE, ST_INVALID_RESET,
                       ST_INVALID_VECTOR, ST_LBA_OUT_OF_RANGE, ST_OFFLINE_CHUNK, ST_QID_INVALID, ST_QSIZE_INVALID,
                       ST_SUCCESS, ST_TOO_MANY_OPEN, ST_UNRECOVERED_READ, ST_UNWRITTEN, ST_WRITE_FAULT,
                       ST_WRITE_NEXT_UNIT, WORDLINES_PER_BLOCK, status_name)
from tb.config import REG_TIMEOUT_READ, SECTORS_PER_PAGE
from tb.env import SmTest
from tb.ticker import cycle_now
from test_fail_paths import page_of
from test_plane import FILL_SETTLE, REACH_LIMIT, PlaneTest, pair_lbas

WL = SECTORS_PER_WORDLINE
ENTRY_COUNTS = (1, 2, 12, 13, 24, 25, 64)
OPC_UNUSED_ADMIN = 0x7F
OPC_UNUSED_VENDOR = 0x94
ST_AER_LIMIT = 0x105
ST_INVALID_LOG_PAGE = 0x109
FID_ARBITRATION = 0x01
FID_COALESCING = 0x08
FID_UNSUPPORTED = 0x05
AER_LIMIT = 4
EVENT_WAIT = 3_000
BAD_CHUNK = 52
IMAGE_CHUNK = 54
IMAGE_WORDLINES = 4
FULL_CHUNK = 56  # preloaded one word line short of closed
UNCORRECTABLE_BITS = 45
SMALL_QUEUE = 4
QUEUE_LIMIT = 20_000
LIST_HOLD = 4_000
SETTLE = 300
DATA_HOLD = 6_000
ST_ABORT_REQUESTED = 0x007
DIE_TIMEOUT = 20_000  # past the hold of the blocking program
PAIR_BLOCK = 5


async def cycles(count):
    await Timer(count * CLOCK_PERIOD_PS, unit="ps")


class CoverTest(SmTest):
    watchdog_cycles = 400_000

    def expect(self, command, status, what):
        if command.completion.status != status:
            self.env.fail(f"{what}: {status_name(command.completion.status)}, expected {status_name(status)}")

    def spread(self, count, chunk, sector=0):
        """One entry on each unit in turn, the next chunk number once every unit has one."""
        build = self.env.build
        units = [(channel, lun) for lun in range(build.dies) for channel in range(build.channels)]
        return [build.lba(*units[index % len(units)], chunk + index // len(units), sector)
                for index in range(count)]


@pyuvm.test()
class AdminStatuses(CoverTest):
    """Every status of every admin command, from the admin command rules."""

    async def body(self):
        env = self.env
        host = env.host
        build = env.build
        await env.start(pairs=1)
        spare = 2
        top = build.io_queues

        # QUEUE CREATION CHECKS, IN THEIR ORDER
        base = host.alloc(HOST_PAGE)
        cases = [
            (OPC_CREATE_CQ, {6: base, 10: spare | (63 << 16), 11: 0}, ST_INVALID_FIELD, "create CQ with PC = 0"),
            (OPC_CREATE_CQ, {6: base, 10: 0 | (63 << 16), 11: 1}, ST_QID_INVALID, "create CQ 0"),
            (OPC_CREATE_CQ, {6: base, 10: (top + 1) | (63 << 16), 11: 1}, ST_QID_INVALID, "create CQ above the limit"),
            (OPC_CREATE_CQ, {6: base, 10: 1 | (63 << 16), 11: 1}, ST_QID_INVALID, "create CQ already in use"),
            (OPC_CREATE_CQ, {6: base, 10: spare | (1024 << 16), 11: 1}, ST_QSIZE_INVALID, "create CQ of 1,025"),
            (OPC_CREATE_CQ, {6: base, 10: spare, 11: 1}, ST_QSIZE_INVALID, "create CQ of one entry"),
            (OPC_CREATE_CQ, {6: base, 10: spare | (63 << 16), 11: 1 | ((top + 1) << 16)}, ST_INVALID_VECTOR,
             "create CQ with a vector past the table"),
            (OPC_CREATE_SQ, {6: base, 10: spare | (63 << 16), 11: spare << 16}, ST_INVALID_FIELD,
             "create SQ with PC = 0"),
            (OPC_CREATE_SQ, {6: base, 10: 0 | (63 << 16), 11: 1 | (1 << 16)}, ST_QID_INVALID, "create SQ 0"),
            (OPC_CREATE_SQ, {6: base, 10: 1 | (63 << 16), 11: 1 | (1 << 16)}, ST_QID_INVALID,
             "create SQ already in use"),
            (OPC_CREATE_SQ, {6: base, 10: spare | (1024 << 16), 11: 1 | (spare << 16)}, ST_QSIZE_INVALID,
             "create SQ of 1,025"),
            (OPC_CREATE_SQ, {6: base, 10: spare | (63 << 16), 11: 1 | (spare << 16)}, ST_CQ_INVALID,
             "create SQ on a missing CQ"),
            (OPC_DELETE_SQ, {10: 0}, ST_QID_INVALID, "delete SQ 0"),
            (OPC_DELETE_SQ, {10: spare}, ST_QID_INVALID, "delete a missing SQ"),
            (OPC_DELETE_CQ, {10: top + 1}, ST_QID_INVALID, "delete CQ above the limit"),
            (OPC_DELETE_CQ, {10: 1}, ST_INVALID_QDELETE, "delete a CQ with an SQ on it"),
        ]
        for opcode, dwords, status, what in cases:
            self.expect(await host.admin(opcode, dwords), status, what)

        # A PAIR MADE AND TAKEN DOWN
        self.expect(await host.create_cq(spare, 16, vector=spare, interrupts=False), ST_SUCCESS, "create CQ")
        self.expect(await host.create_sq(spare, 16, spare), ST_SUCCESS, "create SQ")
        self.expect(await host.delete_sq(spare), ST_SUCCESS, "delete SQ")
        self.expect(await host.delete_cq(spare), ST_SUCCESS, "delete CQ")

        # LOGS, IDENTIFY, GEOMETRY
        command, _ = await host.get_log(0x02, 0, 512)
        self.expect(command, ST_SUCCESS, "SMART log")
        command, _ = await host.get_log(0x02, 2, 64)
        self.expect(command, ST_INVALID_FIELD, "SMART log at offset 2")
        command, _ = await host.get_log(0x03, 0, 64)
        self.expect(command, ST_INVALID_LOG_PAGE, "log 0x03")
        command, _ = await host.identify(1)
        self.expect(command, ST_SUCCESS, "Identify controller")
        command, _ = await host.identify(3)
        self.expect(command, ST_INVALID_FIELD, "Identify CNS 3")
        command, _ = await host.identify(2, nsid=0xFFFFFFFF)
        self.expect(command, ST_INVALID_NS, "Identify CNS 2 of NSID 0xFFFFFFFF")
        command, _ = await host.geometry()
        self.expect(command, ST_SUCCESS, "geometry")

        # FEATURES
        self.expect(await host.set_features(FID_COALESCING, 0), ST_SUCCESS, "Set Interrupt Coalescing")
        self.expect(await host.set_features(FID_UNSUPPORTED, 0), ST_INVALID_FIELD, "Set FID 0x05")
        self.expect(await host.admin(OPC_SET_FEATURES, {10: FID_ARBITRATION | (1 << 31), 11: 0}),
                    ST_FEATURE_NOT_SAVEABLE, "Set Arbitration with SV = 1")
        self.expect(await host.get_features(FID_COALESCING), ST_SUCCESS, "Get Interrupt Coalescing")
        self.expect(await host.admin(OPC_GET_FEATURES, {10: FID_COALESCING | (4 << 8)}), ST_INVALID_FIELD,
                    "Get Interrupt Coalescing with SEL 4")

        # ABORT OF NOTHING, AN UNKNOWN OPCODE
        command = await host.admin(OPC_ABORT, {10: 1 | (0xFFF0 << 16)})
        self.expect(command, ST_SUCCESS, "Abort of an unknown CID")
        if command.completion.dw0 & 1 != 1:
            env.fail("Abort of an unknown CID reports it aborted")
        self.expect(await host.admin(OPC_UNUSED_ADMIN, {}), ST_INVALID_OPCODE, "admin opcode 0x7F")

        # EVENT REQUESTS: ONE ANSWERED, FOUR PARKED, ONE REFUSED, FOUR ENDED BY THE DISABLE
        answered = await host.admin(OPC_AER, {}, wait=False)
        await cycles(EVENT_WAIT)
        await env.regs.write(REG_DOORBELL + 8 * spare, 0)
        await cycles(EVENT_WAIT)
        if answered.completion is None:
            env.fail("no event after a doorbell write to a missing queue")
        self.expect(answered, ST_SUCCESS, "event request after a doorbell to a missing queue")
        if answered.completion.dw0 & 0xFFFF07 != 0x010000:
            env.fail(f"event DW0 0x{answered.completion.dw0:08x}, expected type 0, info 0, log 0x01")
        parked = [await host.admin(OPC_AER, {}, wait=False) for _ in range(AER_LIMIT)]
        await cycles(EVENT_WAIT)
        self.expect(await host.admin(OPC_AER, {}), ST_AER_LIMIT, "a fifth event request")
        await host.disable()
        for command in parked:
            if command.completion is None:
                env.fail(f"{command} still waits after CSTS.RDY fell")
            self.expect(command, ST_ABORT_SQ_DELETED, "an event request at the disable")
        await env.resume(pairs=1)
        await env.finish()


@pyuvm.test()
class IoShapes(CoverTest):
    """Each I/O opcode with each entry count, and the command checks of each opcode."""

    fresh = True

    async def body(self):
        env = self.env
        build = env.build
        bad = (0, build.dies - 1, BAD_CHUNK)
        image = (1 % build.channels, 0, IMAGE_CHUNK)
        full = (1 % build.channels, 0, FULL_CHUNK)
        env.add_bad_blocks([bad])
        env.preload([(*image, IMAGE_WORDLINES), (*full, WORDLINES_PER_BLOCK - 1)])
        await env.start(pairs=1)

        # ENTRY COUNTS, WITH OUTCOMES FROM THE MODEL
        for number, count in enumerate(ENTRY_COUNTS):
            chunk = 10 + 2 * number
            read = await env.read(self.spread(count, chunk))
            env.expect_status(read, ST_UNWRITTEN)
            wrong = await env.write(self.spread(count, chunk, WL), env.payload(count))
            env.expect_status(wrong, ST_WRITE_NEXT_UNIT)
            sources = self.spread(count, chunk, 0)
            destinations = self.spread(count, chunk + 1, WL)
            copy = await env.copy(sources, destinations)
            env.expect_status(copy, ST_WRITE_NEXT_UNIT)
            reset = await env.chunk_reset(self.spread(count, chunk))
            env.expect_status(reset, ST_SUCCESS)

        # COMMAND CHECKS OF EACH OPCODE
        lbas = self.spread(4, 40)
        for opcode in (OPC_VECTOR_READ, OPC_VECTOR_WRITE, OPC_CHUNK_RESET):
            datas = env.payload(4) if opcode == OPC_VECTOR_WRITE else None
            command = await env.io(opcode, lbas, datas, nsid=2)
            env.expect_status(command, ST_INVALID_NS)
            misaligned = env.lba_list(lbas) + 4
            env.host_memory.write(misaligned, b"".join(lba.to_bytes(8, "little") for lba in lbas))
            command = await env.io(opcode, lbas, datas, list_address=misaligned, whole=ST_INVALID_FIELD)
            env.expect_status(command, ST_INVALID_FIELD)
            command = await self.list_error(opcode, lbas, datas)
            env.expect_status(command, ST_DATA_XFER_ERROR)
            beyond = [build.lba(0, 0, 40, SECTORS_PER_CHUNK)] + lbas[1:]
            command = await env.io(opcode, beyond, datas)
            env.expect_status(command, ST_LBA_OUT_OF_RANGE)
        command = await env.copy(lbas, self.spread(4, 41), nsid=2)
        env.expect_status(command, ST_INVALID_NS)
        misaligned = env.lba_list(lbas) + 4
        env.host_memory.write(misaligned, b"".join(lba.to_bytes(8, "little") for lba in lbas))
        command = await env.copy(lbas, self.spread(4, 41), list_addresses=(None, misaligned),
                                 whole=ST_INVALID_FIELD)
        env.expect_status(command, ST_INVALID_FIELD)
        command = await env.copy(lbas, [build.lba(0, 0, 41, SECTORS_PER_CHUNK)] + self.spread(4, 41)[1:])
        env.expect_status(command, ST_LBA_OUT_OF_RANGE)
        address = env.lba_list(lbas)
        error = env.host_axi.add_error(address, address + 8 * len(lbas), RESP_DECERR)
        command = await env.copy(lbas, self.spread(4, 41), list_addresses=(address, None), list_error=True)
        env.host_axi.errors.remove(error)
        env.expect_status(command, ST_DATA_XFER_ERROR)
        command = await env.io(OPC_UNUSED_VENDOR, lbas)
        env.expect_status(command, ST_INVALID_OPCODE)

        # A WORD LINE WRITTEN, READ AND COPIED
        channels = build.channels
        source = (0, 0, 42)
        command = await env.write(env.lbas(*source, 0, WL), env.payload(WL))
        env.expect_status(command, ST_SUCCESS)
        command = await env.read(env.lbas(*source, 0, WL))
        env.expect_status(command, ST_SUCCESS)
        command = await env.copy(env.lbas(*source, 0, WL), env.lbas(1 % channels, 0, 42, 0, WL))
        env.expect_status(command, ST_SUCCESS)

        # COPY SOURCES THAT FAIL THEIR CHECK
        command = await env.copy(env.lbas(*source, WL, WL), env.lbas(2 % channels, 0, 42, 0, WL))
        env.expect_status(command, ST_UNWRITTEN)
        mixed = env.lbas(*source, 0, WL - 1) + [build.lba(*source, WL)]
        command = await env.copy(mixed, env.lbas(3 % channels, 0, 42, 0, WL))
        env.expect_status(command, ST_COPY_SOURCE_FAILED)

        # AN UNCORRECTABLE COPY SOURCE, A WRITE TO ITS DESTINATION CHUNK BEHIND IT
        die = env.nand.die(*image[:2])
        page, slot = page_of(0)
        positions = random.Random(env.seed).sample(range(bch.CODEWORD_BITS), UNCORRECTABLE_BITS)
        die.set_bit_errors(IMAGE_CHUNK // 2, IMAGE_CHUNK % 2, page, slot * 4, positions)
        target = (2 % channels, build.dies - 1, 46)
        copy = await env.copy(env.lbas(*image, 0, WL), env.lbas(*target, 0, WL), wait=False)
        write = await env.write(env.lbas(*target, WL, WL), env.payload(WL), wait=False)
        await env.host.wait_all([copy, write])
        die.bit_errors.clear()
        env.expect_status(copy, ST_UNRECOVERED_READ)
        if write.completion.status not in (ST_COPY_SOURCE_FAILED, ST_WRITE_NEXT_UNIT):
            env.fail(f"{write}: {status_name(write.completion.status)} behind a copy whose source failed")

        # THE OPEN-CHUNK LIMIT OF ONE UNIT
        unit = (channels - 1, build.dies - 1)
        for chunk in range(44, 44 + MAX_OPEN_PER_PU):
            command = await env.write(env.lbas(*unit, chunk, 0, WL), env.payload(WL))
            env.expect_status(command, ST_SUCCESS)
        command = await env.write(env.lbas(*unit, 50, 0, WL), env.payload(WL))
        env.expect_status(command, ST_TOO_MANY_OPEN)
        command = await env.copy(env.lbas(*source, 0, WL), env.lbas(*unit, 51, 0, WL))
        env.expect_status(command, ST_TOO_MANY_OPEN)

        # A CHUNK NAMED TWICE BY ONE RESET, AND A FACTORY BAD BLOCK
        twice = build.lba(*unit, 44, 0)
        command = await env.chunk_reset([twice, twice])
        env.expect_status(command, ST_INVALID_RESET)
        command = await env.write(env.lbas(*bad, 0, WL), env.payload(WL))
        env.expect_status(command, ST_OFFLINE_CHUNK)
        command = await env.copy(env.lbas(*source, 0, WL), env.lbas(*bad, 0, WL))
        env.expect_status(command, ST_OFFLINE_CHUNK)
        command = await env.chunk_reset([build.lba(*bad, 0)])
        env.expect_status(command, ST_INVALID_RESET)

        # A CHUNK WRITTEN TO CLOSED, THEN RESET
        command = await env.write(env.lbas(*full, (WORDLINES_PER_BLOCK - 1) * WL, WL), env.payload(WL))
        env.expect_status(command, ST_SUCCESS)
        await env.check_chunks([env.index(*full)])
        command = await env.chunk_reset([build.lba(*full, 0)])
        env.expect_status(command, ST_SUCCESS)
        await env.check_chunks([env.index(*full)])
        await env.finish()

    async def list_error(self, opcode, lbas, datas):
        env = self.env
        address = env.lba_list(lbas)
        error = env.host_axi.add_error(address, address + 8 * len(lbas), RESP_DECERR)
        command = await env.io(opcode, lbas, datas, list_address=address, list_error=True)
        env.host_axi.errors.remove(error)
        return command


@pyuvm.test()
class TwoPlaneTimeouts(PlaneTest):
    """A two-plane program and a two-plane erase that never end take their dies offline."""

    fresh = True

    async def body(self):
        env = self.env
        build = env.build
        vendor = env.functional_vendor()
        vendor.update({REG_TIMEOUT_PROG: DIE_TIMEOUT, REG_TIMEOUT_ERASE: DIE_TIMEOUT})
        await self.begin(vendor=vendor)

        # PROGRAM OF WORD LINE 0 ON BOTH PLANES, WORD LINE 1 DROPPED BEHIND IT
        program_die = (build.channels - 1, build.dies - 1)
        erase_die = (build.channels - 2, build.dies - 1)
        erase_nand = env.nand.die(*erase_die)
        records_before = self.record_programs(erase_nand)
        write = await self.stuck_pair(program_die, "program",
                                      lambda: self.write(pair_lbas(env, *program_die, PAIR_BLOCK, 2), wait=False))
        self.expect_entries(write, list(range(4 * WL)), ST_WRITE_FAULT)

        # ERASE OF BOTH PLANES
        # The timeout above writes the offline record on every other die.
        # The erase die's record program must start before the die is held,
        # or the hold takes it for the blocking program.
        await self.wait_until(lambda: self.record_programs(erase_nand) > records_before, REACH_LIMIT,
                              f"the record write of the first timeout never reached die {erase_nand.name}")
        lbas = [build.lba(*erase_die, 2 * PAIR_BLOCK + plane, 0) for plane in (0, 1)]
        reset = await self.stuck_pair(erase_die, "erase", lambda: self.chunk_reset(lbas, wait=False))
        self.expect_entries(reset, [0, 1], ST_WRITE_FAULT)

        for die_address in (program_die, erase_die):
            await env.check_chunks([env.index(*die_address, 2 * PAIR_BLOCK + plane) for plane in (0, 1)])
            env.nand.die(*die_address).unstick(cycle_now())
        self.held.detach()
        self.delivered.detach()
        # Both dies stay offline until rst_n, so the next test starts afresh.
        await env.finish(reusable=False)

    def record_programs(self, die):
        record_block = self.env.build.record_block
        return sum(1 for operation in die.operations
                   if operation.kind == "program" and operation.targets[0][0] == record_block)

    async def stuck_pair(self, die_address, kind, submit):
        """Queue a pair behind a held die, then let the die stay busy on it."""
        env = self.env
        build = env.build
        die = env.nand.die(*die_address)
        unit = die_address[0] * build.dies + die_address[1]
        blocker = await self.hold_die(*die_address)
        env.model.die_stuck(unit)
        command = await submit()
        if kind == "program":
            await self.wait_fills(command)
        else:
            await cycles(FILL_SETTLE)
        count = len(die.operations)
        die.stuck_kinds.add(kind)
        self.release_die()
        await self.wait_until(lambda: len(die.operations) > count, REACH_LIMIT,
                              f"the two-plane {kind} never reached die {die.name}")
        operation = die.operations[count]
        if not operation.paired:
            env.fail(f"die {die.name} started {self.describe(operation)}, expected a two-plane {kind}")
        await env.host.wait_all([blocker, command])
        env.model.die_timeout(unit)
        self.expect_entries(blocker, [], None)
        return command


@pyuvm.test()
class FaultsAndQueueLimits(CoverTest):
    """Flagged codewords, word lines dropped behind a failure, and an SQ and a CQ filled to the last entry."""

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        image = (1 % build.channels, 0, IMAGE_CHUNK)
        env.preload([(*image, IMAGE_WORDLINES)])
        await env.start(pairs=1)

        # ONE AND THREE UNCORRECTABLE CODEWORDS IN A SECTOR
        die = env.nand.die(*image[:2])
        rng = random.Random(env.seed)
        for sector, codewords in ((1, 1), (2, 3)):
            page, slot = page_of(sector)
            for codeword in range(codewords):
                positions = rng.sample(range(bch.CODEWORD_BITS), UNCORRECTABLE_BITS)
                die.set_bit_errors(IMAGE_CHUNK // 2, IMAGE_CHUNK % 2, page, slot * 4 + codeword, positions)
        command = await env.read(env.lbas(*image, 0, 4))
        die.bit_errors.clear()
        self.expect_failed(command, ST_UNRECOVERED_READ, 0b0110)

        # A PROGRAM FAILURE WITH A WORD LINE BEHIND IT
        failing = (3 % build.channels, 1 % build.dies, 48)
        die = env.nand.die(*failing[:2])
        die.program_failures.add((failing[2] // 2, failing[2] % 2, 0))
        command = await env.write(env.lbas(*failing, 0, 2 * WL), env.payload(2 * WL))
        die.program_failures.clear()
        self.expect_failed(command, ST_WRITE_FAULT, (1 << (2 * WL)) - 1)

        # A HOST TRANSFER ERROR WITH A WORD LINE BEHIND IT
        errored = (4 % build.channels, 1 % build.dies, 49)
        command = await env.write(env.lbas(*errored, 0, 2 * WL), env.payload(2 * WL), ring=False, wait=False,
                                  write_data_errors={5})
        address, _ = command.data.segments[5]
        error = env.host_axi.add_error(address + 1024, address + 2048, RESP_SLVERR)
        await host.ring(1)
        await command.done.wait()
        env.host_axi.errors.remove(error)
        self.expect_failed(command, ST_DATA_XFER_ERROR, (1 << (2 * WL)) - 1)

        # A COPY WHOSE DESTINATION WORD LINE FAILS TO PROGRAM
        destination = (5 % build.channels, 1 % build.dies, 51)
        die = env.nand.die(*destination[:2])
        die.program_failures.add((destination[2] // 2, destination[2] % 2, 0))
        command = await env.copy(env.lbas(*image, WL, WL), env.lbas(*destination, 0, WL))
        die.program_failures.clear()
        self.expect_failed(command, ST_WRITE_FAULT, (1 << WL) - 1)
        await env.check_chunks([env.index(*failing), env.index(*errored), env.index(*destination)])

        # AN SQ AND A CQ OF FOUR ENTRIES FILLED TO THE LAST
        qid = 2
        self.expect(await host.create_cq(qid, SMALL_QUEUE, vector=qid, interrupts=False), ST_SUCCESS, "create CQ")
        self.expect(await host.create_sq(qid, SMALL_QUEUE, qid), ST_SUCCESS, "create SQ")
        lba = build.lba(0, 0, 60, 0)
        reads = [await env.read([lba], sqid=qid, ring=False, wait=False) for _ in range(SMALL_QUEUE - 1)]
        cq = host.cqs[qid]
        host.hold(qid)
        await host.ring(qid)
        start = cycle_now()
        while cq.written < SMALL_QUEUE - 1:
            if cycle_now() - start > QUEUE_LIMIT:
                env.fail(f"{cq.written} of {SMALL_QUEUE - 1} completions reached CQ {qid}")
            await cycles(100)
        host.hold(qid, False)
        for command in reads:
            await command.done.wait()
            env.expect_status(command, ST_UNWRITTEN)
        self.expect(await host.delete_sq(qid), ST_SUCCESS, "delete SQ")
        self.expect(await host.delete_cq(qid), ST_SUCCESS, "delete CQ")
        await env.finish()

    def expect_failed(self, command, status, bitmap):
        self.env.expect_status(command, status)
        if command.completion.bitmap != bitmap:
            self.env.fail(f"{command}: bitmap 0x{command.completion.bitmap:x}, expected 0x{bitmap:x}")


@pyuvm.test()
class AbortAndDeletionWhileListsLoad(CoverTest):
    """Commands with their LBA lists held back, aborted or caught by the deletion of their queue at admission.

    Reads stuck on one die hold every op credit, so each command still waits
    at admission when its Abort or the deletion reaches it, whatever its list
    read does. Only the CC.EN clear at the end leaves the outcome to timing.
    """

    fresh = True
    watchdog_cycles = 600_000
    credit_chunk = 40
    credit_reads = 16        # 16 x 64 entries, more than the 960 op credits admission holds
    credit_settle = 4_000
    credit_timeout = 80_000  # past the Aborts and the deletion while the reads are stuck

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        stuck = (build.channels - 1, build.dies - 1)
        unit = stuck[0] * build.dies + stuck[1]
        env.preload([(*stuck, self.credit_chunk, 64)])
        vendor = env.functional_vendor()
        vendor[REG_TIMEOUT_READ] = self.credit_timeout
        await env.start(pairs=2, vendor=vendor)
        env.host_axi.reorder = True

        # READS STUCK ON ONE DIE HOLD EVERY OP CREDIT
        # Every entry names a page of its own, so each takes one op.
        die = env.nand.die(*stuck)
        env.model.die_stuck(unit)
        trigger = die.stick("read")
        lbas = [build.lba(*stuck, self.credit_chunk, SECTORS_PER_PAGE * page) for page in range(64)]
        reads = [await env.read(lbas, sqid=1, wait=False) for _ in range(self.credit_reads)]
        await cycles(self.credit_settle)
        if not trigger.fired:
            env.fail(f"no read reached die {stuck[0]}.{stuck[1]}")

        # ONE OF EACH OPCODE, ABORTED
        # An aborted command may complete only once the commands ahead of it
        # have left admission, so its completion is checked after the timeout.
        aborted = await self.held_commands(1, 40, ST_ABORT_REQUESTED)
        await cycles(SETTLE)
        self.expect_held(reads, "the Aborts")
        aborts = [await host.admin(OPC_ABORT, {10: command.sqid | (command.cid << 16)}, wait=False)
                  for command in aborted]
        await host.wait_all(aborts)
        self.expect_held(reads, "the Aborts completed")
        for command, abort in zip(aborted, aborts):
            self.expect(abort, ST_SUCCESS, f"Abort of {command}")
            if abort.completion.dw0 & 1:
                env.fail(f"Abort of {command} reports it not aborted, while every op credit was held")

        # ONE OF EACH OPCODE, THEIR QUEUE DELETED
        deleted = await self.held_commands(2, 44, ST_ABORT_SQ_DELETED)
        await cycles(SETTLE)
        self.expect_held(reads, "the deletion")
        deletion = cocotb.start_soon(host.delete_sq(2))
        await cycles(SETTLE)
        self.expect_held(reads, "the deletion started")
        self.expect(await deletion, ST_SUCCESS, "Delete I/O SQ 2")
        for command in deleted:
            if command.completion is None:
                env.fail(f"{command} has no completion after its queue was deleted")
        self.expect(await host.create_sq(2, 64, 2), ST_SUCCESS, "Create I/O SQ 2 again")

        # THE DIE TIMES OUT, ITS READS FAIL AND THE CREDITS RETURN
        await host.wait_all(reads + aborted)
        env.model.die_timeout(unit)
        for command, abort in zip(aborted, aborts):
            env.log.info("%s: submitted %d, Abort done %d, completed %d", command, command.submit_cycle,
                         abort.complete_cycle, command.complete_cycle)
            every = (1 << command.entries) - 1
            if (command.completion.status, command.completion.bitmap) != (ST_ABORT_REQUESTED, every):
                env.fail(f"{command}: {status_name(command.completion.status)} bitmap "
                         f"0x{command.completion.bitmap:x} after an Abort that reported it aborted")

        # ONE OF EACH OPCODE AND A WRITE WAITING FOR ITS DATA, CC.EN CLEARED
        commands = await self.held_commands(1, 48, ST_ABORT_SQ_DELETED, whole=False)
        target = (5 % build.channels, 0, 50)
        write = await env.write(env.lbas(*target, 0, 2 * WL), env.payload(2 * WL), sqid=2, wait=False)
        address, _ = write.data.segments[0]
        env.host_axi.add_delay(address, address + 256, DATA_HOLD)
        commands.append(write)
        await cycles(SETTLE)
        for command in commands:
            env.model.allow_abort(command.expect)
        await host.disable()
        for command in commands:
            if command.completion is None:
                env.fail(f"{command} has no completion after CSTS.RDY fell")
        env.host_axi.clear_delays()
        env.host_axi.reorder = False
        await env.resume(pairs=2)
        await env.check_chunks([env.index(*target), env.index(*stuck, self.credit_chunk)])
        die.unstick(cycle_now())
        await env.wait_nand_idle(quiet=5_000)
        await env.finish(chan_busy=False, reusable=False)

    def expect_held(self, reads, what):
        for command in reads:
            if command.done.is_set():
                self.env.fail(f"test setup: {command} completed before {what}, so the op credits were not held")

    async def held_commands(self, sqid, chunk, status, whole=True):
        """A read, a write, a reset and a copy that all fail their checks, with lists held back.

        With whole set, each is expected to end with the status on every
        entry. Otherwise the status is allowed beside the checks' own.
        """
        env = self.env
        build = env.build
        lbas = self.spread(4, chunk)
        beyond = [build.lba(0, 0, chunk, SECTORS_PER_CHUNK + index) for index in range(4)]
        outcome = status if whole else None
        commands = []
        for opcode, entries in ((OPC_VECTOR_READ, lbas), (OPC_VECTOR_WRITE, lbas), (OPC_CHUNK_RESET, beyond)):
            address = env.lba_list(entries)
            env.host_axi.add_delay(address, address + 8 * len(entries), LIST_HOLD)
            datas = env.payload(len(entries)) if opcode == OPC_VECTOR_WRITE else None
            commands.append(await env.io(opcode, entries, datas, sqid=sqid, list_address=address, wait=False,
                                         whole=outcome))
        address = env.lba_list(lbas)
        env.host_axi.add_delay(address, address + 8 * len(lbas), LIST_HOLD)
        commands.append(await env.copy(lbas, self.spread(4, chunk + 1), sqid=sqid, list_addresses=(address, None),
                                       wait=False, whole=outcome))
        if not whole:
            for command in commands:
                for entry in command.expect.entries:
                    entry.allowed = entry.allowed | {status}
        return commands
