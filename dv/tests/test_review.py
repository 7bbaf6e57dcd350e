import dataclasses
import random
import struct

import pyuvm
from cocotb.triggers import Event, Timer

from tb import bch
from tb.config import (CHUNK_CLOSED, CHUNK_FREE, CHUNK_OPEN, CHUNK_STATE_NAMES, CLOCK_PERIOD_PS, LID_CHUNK_INFO,
                       NAND_PROGRAM_2, NUM_TAGS, PAGE_PROGRAM_BYTES, PAGES_PER_WORDLINE, REG_CC, REG_CSTS,
                       REG_DRAIN_LIMIT, REG_POLL_DELAY_PROG, REG_POLL_DELAY_READ, REG_POLL_INTERVAL,
                       REG_READ_GUARD, SECTOR_BYTES, SECTORS_PER_CHUNK, SECTORS_PER_PAGE, SECTORS_PER_WORDLINE,
                       ST_ABORT_SQ_DELETED, ST_SUCCESS, ST_UNRECOVERED_READ, ST_UNWRITTEN, ST_WRITE_NEXT_UNIT,
                       status_name)
from tb.env import SmTest
from tb.nand import DieTiming
from tb.ticker import cycle_now

WL = SECTORS_PER_WORDLINE
CC_ENABLE = 1 | (6 << 16) | (4 << 20)
LATER_ENABLE_LIMIT = 1000
CAP_TIMEOUT_CYCLES = 575_000_000
WORDLINE_TRANSFER = PAGES_PER_WORDLINE * PAGE_PROGRAM_BYTES // 2
DRAIN_SLACK = 20_000
BUFFER_SLOTS = (32 << 20) // SECTOR_BYTES
POLL_DELAY_MAX = 0xFFFF


async def cycles(count):
    await Timer(count * CLOCK_PERIOD_PS, unit="ps")


def drain_bound(timing, drain_limit, poll_interval):
    # Each die ends the program or erase it holds, after at most one word
    # line transfer that had already started on its bus. The slack covers
    # host, DRAM and decoder transfers that were issued before the clear.
    longest = max(timing.read, timing.program, timing.erase) + poll_interval
    return drain_limit + WORDLINE_TRANSFER + longest + DRAIN_SLACK


class ReviewTest(SmTest):
    watchdog_cycles = 2_500_000
    fetch_mark = 0

    def expect_bitmap(self, command, bitmap):
        seen = command.completion.bitmap
        if seen != bitmap:
            self.env.fail(f"{command}: bitmap 0x{seen:016x}, expected 0x{bitmap:016x}")

    def unwritten_lba(self, number):
        build = self.env.build
        return build.lba(number % build.channels, (number // build.channels) % build.dies, 44 + number % 16, 0)

    # CHUNK LOG
    async def descriptor(self, index):
        command, data = await self.env.host.get_log(LID_CHUNK_INFO, 32 * index, 32)
        if command.status:
            self.env.fail(f"chunk log read of chunk {index} failed with {status_name(command.status)}")
        start, _, pointer = struct.unpack_from("<QQQ", data, 8)
        return data[0], pointer - start

    async def expect_chunk(self, index, state, wp):
        seen_state, seen_wp = await self.descriptor(index)
        if (seen_state, seen_wp) != (state, wp):
            seen_name = CHUNK_STATE_NAMES.get(seen_state, hex(seen_state))
            self.env.fail(f"chunk {index}: the log reports {seen_name} with WP {seen_wp}, expected "
                          f"{CHUNK_STATE_NAMES[state]} with WP {wp}")

    # NAND EVENTS
    def watch_nand(self):
        self.nand_commands = []
        self.program_confirm = Event()
        for channel in self.env.nand.channels:
            channel.command_listeners.append(self._nand_command)

    def _nand_command(self, channel, die, byte, cycle):
        self.nand_commands.append((cycle, channel.index, die.lun, byte))
        if byte == NAND_PROGRAM_2:
            self.program_confirm.set()

    def confirms(self, channel, lun):
        return [cycle for cycle, index, number, byte in self.nand_commands
                if (index, number, byte) == (channel, lun, NAND_PROGRAM_2)]

    def programs_of(self, channel, lun, chunk):
        return sorted(wordline for group, pu, block, plane, wordline, passed, _ in self.env.scoreboard.programs
                      if (group, pu, block, plane) == (channel, lun, chunk // 2, chunk % 2) and passed)

    # CONTROLLER ENABLE
    async def wait_not_ready(self, start, limit):
        env = self.env
        while (await env.regs.read(REG_CSTS)) & 1:
            if cycle_now() - start > limit:
                env.fail(f"CSTS.RDY still set {cycle_now() - start} cycles after CC.EN was cleared, "
                         f"the bound is {limit}")
            await cycles(50)
        return cycle_now() - start

    async def clear_enable(self, limit):
        cleared = cycle_now()
        self.env.log.info("clearing CC.EN at cycle %d", cleared)
        await self.env.regs.write(REG_CC, CC_ENABLE & ~1)
        taken = await self.wait_not_ready(cleared, limit)
        self.env.log.info("CSTS.RDY fell %d cycles after CC.EN was cleared (bound %d)", taken, limit)

    def mark_fetches(self):
        self.fetch_mark = len(self.env.host.fetch_log)

    def fetched(self):
        return {(sqid, slot) for _, sqid, first, count, _ in self.env.host.fetch_log[self.fetch_mark:]
                for slot in range(first, first + count)}

    def fetched_slots(self, qid):
        return {slot for sqid, slot in self.fetched() if sqid == qid}

    def settle_fetched(self, commands):
        """Fetched commands must have their CQE, and the others leave the host's list."""
        host = self.env.host
        fetched = self.fetched()
        for command in commands:
            if (command.sqid, command.slot) in fetched:
                if command.completion is None:
                    self.env.fail(f"{command} was fetched but had no CQE when CSTS.RDY fell")
            else:
                host.outstanding.pop((command.sqid, command.cid), None)

    async def enable_again(self):
        env = self.env
        host = env.host
        host.outstanding.clear()
        env.model.controller_reset()
        await host.setup_admin()
        start = cycle_now()
        await env.regs.write(REG_CC, CC_ENABLE)
        taken = await host.wait_ready(1, LATER_ENABLE_LIMIT, poll=20)
        env.log.info("CSTS.RDY rose %d cycles after the later enable", cycle_now() - start)
        return taken


@pyuvm.test()
class RebuildUnreadableWordLine(ReviewTest):
    fresh = True

    def inject(self, channel, lun, chunk, wordline, count):
        # The first codeword of the lower page, past what the code corrects.
        positions = random.Random(f"{chunk}-{wordline}").sample(range(bch.CODEWORD_BITS), count)
        self.env.nand.die(channel, lun).set_bit_errors(chunk // 2, chunk % 2, PAGES_PER_WORDLINE * wordline, 0,
                                                       positions)

    async def body(self):
        env = self.env
        build = env.build
        full = (1 % build.channels, build.dies - 1, 30)
        short = (build.channels - 1, 0, 31)
        full_index = env.index(*full)
        short_index = env.index(*short)
        env.preload([(*full, 64), (*short, 10)])
        self.inject(*full, wordline=32, count=48)
        self.inject(*short, wordline=9, count=52)
        await env.start(pairs=1)

        # THE SEARCH GOES BY THE MARKS, THE DECODE ONLY CLOSES
        await self.expect_chunk(full_index, CHUNK_CLOSED, SECTORS_PER_CHUNK)
        await self.expect_chunk(short_index, CHUNK_CLOSED, 10 * WL)
        await env.check_chunks([full_index, short_index])

        # DATA AROUND THE BAD CODEWORD, THE BAD SECTOR FLAGGED
        bad = 32 * WL
        sectors = [10 * WL, 10 * WL + 5, bad, bad + 1, bad + WL, 50 * WL + 3, 50 * WL + 11]
        command = await env.read([build.lba(*full, sector) for sector in sectors])
        env.expect_status(command, ST_UNRECOVERED_READ)
        self.expect_bitmap(command, 1 << sectors.index(bad))

        sectors = [0, 9 * WL - 1, 9 * WL, 9 * WL + SECTORS_PER_PAGE, 10 * WL - 1, 10 * WL]
        command = await env.read([build.lba(*short, sector) for sector in sectors])
        env.expect_status(command, ST_UNRECOVERED_READ)
        self.expect_bitmap(command, (1 << 2) | (1 << 5))

        # CLOSED CHUNKS REFUSE WRITES AND CAN STILL BE RESET
        command = await env.write(env.lbas(*short, 10 * WL, WL), env.payload(WL))
        env.expect_status(command, ST_WRITE_NEXT_UNIT)
        command = await env.write(env.lbas(*full, 0, WL), env.payload(WL))
        env.expect_status(command, ST_WRITE_NEXT_UNIT)
        command = await env.chunk_reset([build.lba(*short, 0)])
        env.expect_status(command, ST_SUCCESS)
        await self.expect_chunk(short_index, CHUNK_FREE, 0)
        command = await env.write(env.lbas(*short, 0, WL), env.payload(WL))
        env.expect_status(command, ST_SUCCESS)
        command = await env.read(env.lbas(*short, 0, WL))
        self.expect_bitmap(command, 0)
        await env.check_chunks([full_index, short_index])
        await env.finish()


@pyuvm.test()
class FullCompletionQueueOtherQueueMoves(ReviewTest):
    fresh = True

    async def body(self):
        env = self.env
        host = env.host
        build = env.build
        slow_chunk = (0, 0, 38)
        fast_chunks = [(channel, build.dies - 1, 39) for channel in range(build.channels)]
        env.preload([(*slow_chunk, 2)] + [(*chunk, 2) for chunk in fast_chunks])
        await env.start(pairs=0)
        for qid in (1, 2):
            await host.program_msix(qid)
        await host.create_cq(1, 2, vector=1)
        await host.create_sq(1, 64, 1)
        await host.create_cq(2, 64, vector=2)
        await host.create_sq(2, 64, 2)
        self.mark_fetches()

        # CQ 1 HOLDS ONE ENTRY AND THE HOST NEVER READS IT
        host.hold(1)
        slow = []
        for number in range(50):
            lba = build.lba(*slow_chunk, number % (2 * WL)) if number % 5 == 0 else self.unwritten_lba(number)
            slow.append(await env.read([lba], sqid=1, wait=False))
        start = cycle_now()
        while host.cqs[1].unconsumed < 1:
            if cycle_now() - start > 50_000:
                env.fail("no CQE on CQ 1 for the first read of SQ 1")
            await cycles(200)
        await cycles(3000)
        if self.fetched_slots(1) != {slow[0].slot}:
            env.fail(f"SQ 1 entries {sorted(self.fetched_slots(1))} fetched while its CQ had room for one")

        # SQ 2 COMPLETES WHILE CQ 1 STAYS FULL
        fast = []
        for number in range(20):
            channel, lun, chunk = fast_chunks[number % len(fast_chunks)]
            first = (number * 5) % (2 * WL - 3)
            fast.append(await env.read(env.lbas(channel, lun, chunk, first, 1 + number % 4), sqid=2, wait=False))
        await host.wait_all(fast)
        for command in fast:
            self.expect_bitmap(command, 0)
        if host.cqs[1].unconsumed != 1 or self.fetched_slots(1) != {slow[0].slot}:
            env.fail(f"CQ 1 holds {host.cqs[1].unconsumed} CQEs and SQ 1 entries {sorted(self.fetched_slots(1))} "
                     f"were fetched, expected one of each")

        # THE HOST READS CQ 1 AGAIN
        host.hold(1, False)
        await host.wait_all(slow)
        for number, command in enumerate(slow):
            env.expect_status(command, ST_SUCCESS if number % 5 == 0 else ST_UNWRITTEN)
        await env.finish()


@pyuvm.test()
class ResetBehindQueuedReads(ReviewTest):
    fresh = True
    slow_read = 1000

    async def body(self):
        env = self.env
        build = env.build
        channel, lun = build.channels // 2, build.dies - 1
        target = (channel, lun, 33)
        neighbour = (channel, lun, 34)
        written = (channel, lun, 35)
        env.preload([(*target, 8), (*neighbour, 8)])
        vendor = env.functional_vendor()
        vendor[REG_READ_GUARD] = 1
        await env.start(pairs=1, vendor=vendor)
        indices = [env.index(*chunk) for chunk in (target, neighbour, written)]
        env.nand.set_timing(read=self.slow_read)
        await env.regs.write(REG_POLL_DELAY_READ, self.slow_read)

        # READS, A WRITE AND THE RESET IN ONE QUEUE
        before = [await env.read([build.lba(*target, sector) for sector in range(start, 8 * WL, 13)], wait=False)
                  for start in (0, 6)]
        write = await env.write(env.lbas(*written, 0, 2 * WL), env.payload(2 * WL), wait=False)
        reset = await env.chunk_reset([build.lba(*target, 0)], wait=False)
        after = await env.read([build.lba(*target, sector) for sector in (0, 50, 8 * WL - 1)], wait=False)
        other = await env.read([build.lba(*neighbour, sector) for sector in range(1, 8 * WL, 11)], wait=False)
        last = await env.read(env.lbas(*target, 4, 4), wait=False)
        await env.host.wait_all(before + [write, reset, after, other, last])

        for command in before + [other]:
            self.expect_bitmap(command, 0)
        env.expect_status(write, ST_SUCCESS)
        env.expect_status(reset, ST_SUCCESS)
        for command in (after, last):
            env.expect_status(command, ST_UNWRITTEN)
            self.expect_bitmap(command, (1 << command.entries) - 1)

        # THE ERASE WAITED FOR EVERY EARLIER READ OF ITS CHUNK
        block, plane = target[2] // 2, target[2] % 2
        erases = [cycle for group, pu, number, side, _, cycle in env.scoreboard.erases
                  if (group, pu, number, side) == (channel, lun, block, plane)]
        if len(erases) != 1:
            env.fail(f"{len(erases)} erases of chunk {indices[0]} reached the die, expected one")
        reads = [cycle for (group, pu, number, side, _), cycles_seen in env.scoreboard.page_reads.items()
                 if (group, pu, number, side) == (channel, lun, block, plane) for cycle in cycles_seen
                 if cycle >= before[0].submit_cycle]
        if not reads or max(reads) > erases[0]:
            env.fail(f"page reads of chunk {indices[0]} at cycles {sorted(reads)[-3:]}, the erase at {erases[0]}")

        # THE CHUNK IS FREE AND TAKES WRITES FROM SECTOR 0
        await self.expect_chunk(indices[0], CHUNK_FREE, 0)
        await env.check_chunks(indices)
        command = await env.read([build.lba(*target, 0)])
        env.expect_status(command, ST_UNWRITTEN)
        command = await env.write(env.lbas(*target, 0, WL), env.payload(WL))
        env.expect_status(command, ST_SUCCESS)
        command = await env.read(env.lbas(*target, 0, WL))
        self.expect_bitmap(command, 0)
        await env.check_chunks(indices)
        await env.finish()


@pyuvm.test()
class DisableDuringFirstProgram(ReviewTest):
    timing = DieTiming(read=80, program=6000, erase=500, feature=8)
    poll_interval = 16

    async def body(self):
        env = self.env
        build = env.build
        vendor = env.functional_vendor()
        vendor[REG_POLL_INTERVAL] = self.poll_interval
        await env.start(pairs=1, vendor=vendor)
        target = (2 % build.channels, 1 % build.dies, 32)
        index = env.index(*target)
        self.watch_nand()

        # FOUR WORD LINES RESERVED, THE FIRST ON THE DIE
        write = await env.write(env.lbas(*target, 0, 4 * WL), env.payload(4 * WL), wait=False)
        while not self.confirms(*target[:2]):
            self.program_confirm.clear()
            await self.program_confirm.wait()
        env.model.allow_abort(write.expect)
        await self.clear_enable(drain_bound(self.timing, 0, self.poll_interval))

        # ONLY THAT WORD LINE WAS PROGRAMMED
        if write.completion is None:
            env.fail(f"{write} had no CQE when CSTS.RDY fell")
        if len(self.confirms(*target[:2])) != 1 or self.programs_of(*target) != [0]:
            env.fail(f"{len(self.confirms(*target[:2]))} programs reached the die and word lines "
                     f"{self.programs_of(*target)} passed, expected word line 0 alone")
        env.expect_status(write, ST_ABORT_SQ_DELETED)
        self.expect_bitmap(write, ((1 << (4 * WL)) - 1) & ~((1 << WL) - 1))

        # RP RETURNS TO WP
        await self.enable_again()
        await env.host.create_pairs(1, 64)
        await self.expect_chunk(index, CHUNK_OPEN, WL)
        await env.check_chunks([index])
        command = await env.write(env.lbas(*target, 0, WL), env.payload(WL))
        env.expect_status(command, ST_WRITE_NEXT_UNIT)
        command = await env.write(env.lbas(*target, WL, WL), env.payload(WL))
        env.expect_status(command, ST_SUCCESS)
        command = await env.write(env.lbas(*target, WL, WL), env.payload(WL))
        env.expect_status(command, ST_WRITE_NEXT_UNIT)
        command = await env.read(env.lbas(*target, 0, 2 * WL))
        self.expect_bitmap(command, 0)
        await self.expect_chunk(index, CHUNK_OPEN, 2 * WL)
        await env.check_chunks([index])
        await env.finish()


@pyuvm.test()
class DisableWithFullCompletionQueue(ReviewTest):
    timing = DieTiming(read=80, program=4000, erase=500, feature=8)
    drain_limit = 5000
    poll_interval = 16

    async def body(self):
        env = self.env
        host = env.host
        build = env.build
        vendor = env.functional_vendor()
        vendor[REG_DRAIN_LIMIT] = self.drain_limit
        vendor[REG_POLL_INTERVAL] = self.poll_interval
        await env.start(pairs=0, vendor=vendor)
        for qid in (1, 2):
            await host.program_msix(qid)
        await host.create_cq(1, 2, vector=1)
        await host.create_sq(1, 16, 1)
        await host.create_cq(2, 64, vector=2)
        await host.create_sq(2, 64, 2)
        self.mark_fetches()
        targets = [(0, 0, 36), (build.channels - 1, build.dies - 1, 37)]
        for target in targets:
            command = await env.write(env.lbas(*target, 0, WL), env.payload(WL), sqid=2)
            env.expect_status(command, ST_SUCCESS)

        # CQ 1 FULL, THE HOST STOPS READING IT
        host.hold(1)
        stalled = [await env.read([self.unwritten_lba(number)], sqid=1, wait=False) for number in range(6)]
        start = cycle_now()
        while host.cqs[1].unconsumed < 1:
            if cycle_now() - start > 50_000:
                env.fail("no CQE on CQ 1")
            await cycles(200)

        # PROGRAMS AND READS IN FLIGHT ON SQ 2
        traffic = []
        programs = len(env.scoreboard.programs)
        for target in targets:
            traffic.append(await env.write(env.lbas(*target, WL, 3 * WL), env.payload(3 * WL), sqid=2, wait=False))
            traffic.append(await env.read(env.lbas(*target, 0, WL), sqid=2, wait=False))
        start = cycle_now()
        while len(env.scoreboard.programs) == programs:
            if cycle_now() - start > 200_000:
                env.fail("no program reached a die")
            await cycles(100)

        # CLEAR CC.EN
        for command in stalled + traffic:
            if command.expect is not None:
                env.model.allow_abort(command.expect)
        bound = drain_bound(self.timing, self.drain_limit, self.poll_interval)
        env.log.info("drain bound %d cycles, CAP.TO is %d", bound, CAP_TIMEOUT_CYCLES)
        await self.clear_enable(bound)
        if host.cqs[1].unconsumed != 1 or self.fetched_slots(1) != {stalled[0].slot}:
            env.fail(f"CQ 1 holds {host.cqs[1].unconsumed} CQEs and SQ 1 entries {sorted(self.fetched_slots(1))} "
                     f"were fetched, expected one of each")
        host.auto_doorbell = False
        host.consume(host.cqs[1])
        host.auto_doorbell = True
        self.settle_fetched(stalled + traffic)

        # ENABLE AGAIN: EACH WRITE POINTER COVERS THE PASSED WORD LINES
        await self.enable_again()
        await host.create_pairs(1, 64)
        indices = [env.index(*target) for target in targets]
        for target, index in zip(targets, indices):
            passed = self.programs_of(*target)
            if passed != list(range(len(passed))):
                env.fail(f"chunk {index}: word lines {passed} passed on the die, not a prefix")
            await self.expect_chunk(index, CHUNK_OPEN, WL * len(passed))
        await env.check_chunks(indices)
        for target, index in zip(targets, indices):
            wp = env.model.chunk(index).wp
            command = await env.write(env.lbas(*target, wp, WL), env.payload(WL))
            env.expect_status(command, ST_SUCCESS)
            command = await env.read(env.lbas(*target, 0, wp + WL))
            self.expect_bitmap(command, 0)
        await env.check_chunks(indices)
        await env.finish()


@pyuvm.test()
class ReadsPassWritesWaitingForSlots(ReviewTest):
    fresh = True
    watchdog_cycles = 3_000_000
    long_program = 120_000
    poll_interval = 1024
    pinned_wordlines = 2
    write_wordlines = 5

    async def body(self):
        env = self.env
        host = env.host
        build = env.build
        if build.dies < 2 or build.units < 16:
            env.fail(f"the buffer cannot be filled in a build of {build.units} units")
        write_units = [(channel, lun) for lun in range(build.dies - 1) for channel in range(build.channels)]
        read_units = [(channel, build.dies - 1) for channel in range(build.channels)]
        pinned = [(channel, lun, 40) for channel, lun in write_units + read_units]
        filled = [(channel, lun, 41) for channel, lun in write_units]
        stored = [(channel, lun, 42) for channel, lun in read_units]
        writes = NUM_TAGS - 1
        demand = len(pinned) * self.pinned_wordlines * WL + writes * self.write_wordlines * WL
        assert demand > BUFFER_SLOTS, "the writes do not fill the buffer"
        env.preload([(*chunk, 8) for chunk in stored])
        vendor = env.functional_vendor()
        vendor[REG_POLL_INTERVAL] = self.poll_interval
        await env.start(pairs=0, vendor=vendor)
        for qid in (1, 2):
            await host.program_msix(qid)
        await host.create_cq(1, 256, vector=1)
        await host.create_sq(1, 256, 1)
        await host.create_cq(2, 64, vector=2)
        await host.create_sq(2, 64, 2)
        self.mark_fetches()

        # UNSAFE WORD LINES THAT STAY IN THE BUFFER
        commands = [await env.write(env.lbas(*chunk, 0, self.pinned_wordlines * WL),
                                    env.payload(self.pinned_wordlines * WL), sqid=2, wait=False) for chunk in pinned]
        await host.wait_all(commands)
        for command in commands:
            env.expect_status(command, ST_SUCCESS)
        env.log.info("%d unsafe word lines in the buffer at cycle %d", len(commands) * self.pinned_wordlines,
                     cycle_now())

        # SLOW PROGRAMS, THEN ONE WRITE PER FREE TAG BUT ONE
        env.nand.set_timing(program=self.long_program)
        await env.regs.write(REG_POLL_DELAY_PROG, POLL_DELAY_MAX)
        large = []
        for number in range(writes):
            chunk = filled[number % len(filled)]
            start = env.model.chunk(env.index(*chunk)).rp
            count = self.write_wordlines * WL
            large.append(await env.write(env.lbas(*chunk, start, count), env.payload(count), sqid=1, ring=False,
                                         wait=False))
        await host.ring(1)
        start = cycle_now()
        while len(self.fetched_slots(1)) < writes:
            if cycle_now() - start > 100_000:
                env.fail(f"{len(self.fetched_slots(1))} of {writes} writes fetched")
            await cycles(500)
        env.log.info("%d writes of %d sectors fetched at cycle %d", writes, self.write_wordlines * WL, cycle_now())
        await cycles(5000)

        # READS FROM NAND AND FROM THE BUFFER KEEP COMPLETING
        reads = []
        for number in range(2):
            lbas = [build.lba(*stored[(number + index) % len(stored)], (7 * index + number) % (8 * WL))
                    for index in range(16)]
            reads.append(await env.read(lbas, sqid=2, wait=False))
        lbas = [build.lba(*pinned[index % len(pinned)], (5 * index) % (self.pinned_wordlines * WL))
                for index in range(16)]
        reads.append(await env.read(lbas, sqid=2, wait=False))
        await host.wait_all(reads)
        for command in reads:
            self.expect_bitmap(command, 0)
            env.log.info("%s done %d cycles after it was submitted", command,
                         command.complete_cycle - command.submit_cycle)

        # A slot comes free only once a word line is safe, after four
        # programs of its chunk, so none can have been freed yet.
        for chunk in filled:
            passed = self.programs_of(*chunk)
            if len(passed) > 3:
                env.fail(f"word lines {passed} of chunk {env.index(*chunk)} were programmed before the reads "
                         f"completed, so the reads may have waited for buffer slots")
        unfinished = [command for command in large if command.completion is None]
        if not unfinished:
            env.fail("every write finished before the reads, the buffer was never full")

        # CC.EN ENDS THE WRITES
        for command in large:
            env.model.allow_abort(command.expect)
        bound = drain_bound(dataclasses.replace(self.timing, program=self.long_program), 0, self.poll_interval)
        await self.clear_enable(bound)
        self.settle_fetched(large)
        env.nand.set_timing(program=self.timing.program)
        await self.enable_again()
        await host.create_pairs(2, 64)
        await env.regs.write(REG_POLL_DELAY_PROG, self.timing.program)

        # WRITE POINTERS COVER THE WORD LINES THAT PASSED
        for chunk in pinned:
            await self.expect_chunk(env.index(*chunk), CHUNK_OPEN, self.pinned_wordlines * WL)
        for chunk in filled:
            index = env.index(*chunk)
            passed = self.programs_of(*chunk)
            if passed != list(range(len(passed))):
                env.fail(f"chunk {index}: word lines {passed} passed on the die, not a prefix")
            await self.expect_chunk(index, CHUNK_OPEN if passed else CHUNK_FREE, WL * len(passed))
            self.settle_model(index, len(passed))
        await env.check_chunks([env.index(*chunk) for chunk in pinned + filled])
        for chunk in filled[:2]:
            wp = env.model.chunk(env.index(*chunk)).wp
            command = await env.write(env.lbas(*chunk, wp, WL), env.payload(WL))
            env.expect_status(command, ST_SUCCESS)
            command = await env.read(env.lbas(*chunk, 0, wp + WL))
            self.expect_bitmap(command, 0)
        await env.finish()

    def settle_model(self, index, wordlines):
        # The model moves WP up to the first failed word line of each write,
        # which overshoots when an earlier write to the chunk was cut short
        # too, so the chunk is set from the word lines that passed.
        chunk = self.env.model.chunk(index)
        chunk.wp = chunk.rp = WL * wordlines
        chunk.state = CHUNK_OPEN if wordlines else CHUNK_FREE
