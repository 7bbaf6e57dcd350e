import pyuvm

from tb import bch
from tb.config import (CHUNK_FREE, CHUNK_OFFLINE, CODEWORD_BYTES, CODEWORD_DATA_BYTES, CODEWORDS_PER_SECTOR,
                       MARK_COLUMN, PAGE_BYTES, PAGES_PER_WORDLINE, REG_TIMEOUT_ERASE, REG_TIMEOUT_PROG,
                       REG_TIMEOUT_READ, SECTORS_PER_CHUNK, SECTORS_PER_PAGE, SECTORS_PER_WORDLINE,
                       SECTOR_RAW_BYTES, ST_OFFLINE_CHUNK, ST_SUCCESS, ST_WRITE_FAULT)
from tb.logs import CAUSE_ERASE, CAUSE_REBUILD, CAUSE_TIMEOUT, LID_NOTE, LID_SMART, LogAgent
from tb.record import BITMAP_BYTES, SIGNATURE, media_record
from tb.ticker import cycle_now
from test_fail_paths import cycles
from test_plane import DeliveredReads
from test_record import RecordTest

WL = SECTORS_PER_WORDLINE
TIMEOUT = 20_000
PAIR_TIMEOUT = 60_000    # longer than the die is held while the pair's data arrives
FILL_SETTLE = 3_000
REACH_LIMIT = 200_000


def record_page(bits, generation):
    """One page of a record word line as the specification lays it out."""
    data = bytearray(CODEWORD_DATA_BYTES)
    for chunk in bits:
        data[chunk // 8] |= 1 << chunk % 8
    data[BITMAP_BYTES:BITMAP_BYTES + len(SIGNATURE)] = SIGNATURE
    data[BITMAP_BYTES + len(SIGNATURE)] = generation
    first = bch.encode_codeword(bytes(data))
    zero = bch.encode_codeword(bytes(CODEWORD_DATA_BYTES))
    page = bytearray([0xFF]) * PAGE_BYTES
    for slot in range(SECTORS_PER_PAGE):
        for codeword in range(CODEWORDS_PER_SECTOR):
            column = slot * SECTOR_RAW_BYTES + codeword * CODEWORD_BYTES
            page[column:column + CODEWORD_BYTES] = first if slot == 0 and codeword == 0 else zero
    page[MARK_COLUMN:MARK_COLUMN + 2] = b"\x00\x00"
    return page


def preload_record(die, plane, copies):
    """Record word lines 0 onward of one record block, as (bits, generation) each."""
    for wordline, (bits, generation) in enumerate(copies):
        for page in range(PAGES_PER_WORDLINE):
            die.pages[(die.blocks - 1, plane, PAGES_PER_WORDLINE * wordline + page)] = record_page(bits, generation)


class OfflineTest(RecordTest):
    watchdog_cycles = 4_000_000
    fresh = True

    def attach(self):
        self.agent = LogAgent(self.env)
        return self.agent, self.agent.logs

    async def reset_and_rebuild(self, vendor=None, timed_out=()):
        env = self.env
        await env.reset()
        self.agent.logs.power_on()
        await env.bring_up(vendor, pairs=2)
        env.model.power_on_scan(timed_out=set(timed_out))

        # A chunk that the record brings back restarts at WP 0, as the
        # specification's rebuild says, so its earlier WP no longer binds.
        for die in env.nand.all_dies():
            unit = die.channel * env.build.dies + die.lun
            for number in media_record(die):
                env.scoreboard.seen_wp.pop(unit * env.build.chunks + number, None)

    def rebuild_notes(self):
        """Cause 4 entries for every chunk that a record on the media brings back or that a retired die holds."""
        chunks = self.rebuilt_chunks()
        self.agent.logs.notify(chunks, CAUSE_REBUILD)
        return chunks

    def record_ops(self, address):
        """Programs and erases of the record block of one die, in bus order."""
        programs = [(plane, wordline, passed) for channel, lun, block, plane, wordline, passed, _
                    in self.env.scoreboard.programs if (channel, lun, block) == (*address, self.env.build.record_block)]
        erases = [(plane, passed) for channel, lun, block, plane, passed, _ in self.env.scoreboard.erases
                  if (channel, lun, block) == (*address, self.env.build.record_block)]
        return programs, erases

    def expect_record_ops(self, address, programs, erases):
        seen = self.record_ops(address)
        if seen != (programs, erases):
            self.env.fail(f"die {address[0]}.{address[1]}: record programs {seen[0]} and erases {seen[1]}, expected "
                          f"programs {programs} and erases {erases}")

    def expect_generations(self, unit, generations):
        seen = [generation for number, _, generation, _, _ in self.env.scoreboard.media_programs.records
                if number == unit]
        if seen != generations:
            self.env.fail(f"unit {unit}: record generations {seen}, expected {generations}")

    async def erase_failure(self, address, number):
        env = self.env
        env.nand.die(*address).erase_failures.add((number // 2, number % 2))
        command = await env.chunk_reset([env.build.lba(*address, number, 0)])
        self.expect(command, ST_WRITE_FAULT, 1)
        self.agent.logs.notify([env.index(*address, number)], CAUSE_ERASE)
        await self.wait_records()


@pyuvm.test()
class RecordBlockFills(OfflineTest):
    """The last two word lines of the record block fill it, so the next record erases the other block."""

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        address = (3 % build.channels, 2 % build.dies)
        unit = address[0] * build.dies + address[1]
        die = env.nand.die(*address)

        # WORD LINES 0 TO 61 OF PLANE 0 HOLD RECORDS, THE NEWEST WITH GENERATION 254
        older, newest = {500}, {500, 501}
        copies = [(older, (193 + wordline) % 256) for wordline in range(61)] + [(newest, 254)]
        preload_record(die, 0, copies)
        await env.start(pairs=2)
        recorded = self.rebuild_notes()
        if sorted(recorded) != [env.index(*address, number) for number in sorted(newest)]:
            env.fail(f"test setup: the media record brings back {recorded}")
        for number in newest:
            await self.expect_chunk(env.index(*address, number), CHUNK_OFFLINE, 0)
        await agent.check_log(LID_NOTE)

        # THREE ERASE FAILURES, ONE RECORD WRITE EACH
        failed = [510, 512, 514]
        for number in failed:
            await self.erase_failure(address, number)
        self.expect_record_ops(address, [(0, 62, True), (0, 63, True), (1, 0, True)], [(1, True)])
        self.expect_generations(unit, [255, 0, 1])
        self.expect_record(unit, newest | set(failed))
        await env.check_chunks([env.index(*address, number) for number in newest | set(failed)])
        await agent.check_log(LID_NOTE)

        # RST_N, THE REBUILD TAKES THE RECORD FROM PLANE 1
        await self.reset_and_rebuild()
        recorded = self.rebuild_notes()
        expected = sorted(env.index(*address, number) for number in newest | set(failed))
        if sorted(recorded) != expected:
            env.fail(f"the media record brings back chunks {sorted(recorded)}, expected {expected}")
        for index in expected:
            await self.expect_chunk(index, CHUNK_OFFLINE, 0)
        await agent.check_log(LID_NOTE)

        # THE NEXT RECORD GOES TO WORD LINE 1 OF PLANE 1
        await self.erase_failure(address, 516)
        self.expect_record_ops(address, [(0, 62, True), (0, 63, True), (1, 0, True), (1, 1, True)], [(1, True)])
        self.expect_generations(unit, [255, 0, 1, 2])
        self.expect_record(unit, newest | set(failed) | {516})
        await agent.check_log(LID_NOTE)
        await env.finish(reusable=False)


@pyuvm.test()
class RecordEraseFails(OfflineTest):
    """The other record block fails its erase, so the full block is erased and written again in place."""

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        address = (4 % build.channels, 1 % build.dies)
        unit = address[0] * build.dies + address[1]
        die = env.nand.die(*address)

        # PLANE 0 IS FULL, PLANE 1 WILL FAIL ITS ERASE
        preload_record(die, 0, [({20}, (211 + wordline) % 256) for wordline in range(64)])
        die.erase_failures.add((die.blocks - 1, 1))
        await env.start(pairs=2)
        self.rebuild_notes()
        await self.expect_chunk(env.index(*address, 20), CHUNK_OFFLINE, 0)

        # THE RECORD AFTER AN ERASE FAILURE GOES BACK TO WORD LINE 0 OF PLANE 0
        await self.erase_failure(address, 22)
        self.expect_record_ops(address, [(0, 0, True)], [(1, False), (0, True)])
        self.expect_generations(unit, [19])
        self.expect_record(unit, {20, 22})

        # PLANE 1 IS NOT TRIED AGAIN
        await self.erase_failure(address, 24)
        self.expect_record_ops(address, [(0, 0, True), (0, 1, True)], [(1, False), (0, True)])
        self.expect_generations(unit, [19, 20])
        self.expect_record(unit, {20, 22, 24})
        await env.check_chunks([env.index(*address, number) for number in (20, 22, 24)])
        await agent.check_log(LID_NOTE)

        # RST_N, THE REBUILD FINDS THE RECORD IN PLANE 0
        await self.reset_and_rebuild()
        recorded = self.rebuild_notes()
        expected = sorted(env.index(*address, number) for number in (20, 22, 24))
        if sorted(recorded) != expected:
            env.fail(f"the media record brings back chunks {sorted(recorded)}, expected {expected}")
        for index in expected:
            await self.expect_chunk(index, CHUNK_OFFLINE, 0)
        await agent.check_log(LID_NOTE)
        die.erase_failures.clear()
        await env.finish(reusable=False)


@pyuvm.test()
class PairProgramTimeout(OfflineTest):
    """A two-plane program stays busy past its timeout: both chunks go offline and the die is retired."""

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        vendor = env.functional_vendor()
        vendor[REG_TIMEOUT_PROG] = PAIR_TIMEOUT
        await env.start(pairs=2, vendor=vendor)
        address = (2 % build.channels, 1 % build.dies)
        unit = address[0] * build.dies + address[1]
        die = env.nand.die(*address)
        block = 30
        pair = [2 * block, 2 * block + 1]
        blocker = 50

        # A PROGRAM OF ANOTHER CHUNK HOLDS THE DIE WHILE BOTH WORD LINES FILL
        mark = len(die.operations)
        held = await env.write(env.lbas(*address, blocker, 0, WL), env.payload(WL), wait=False)
        die.stuck_kinds.add("program")
        await self.wait_until(lambda: len(die.operations) > mark, "the blocking program never reached the die")
        die.stuck_kinds.discard("program")
        delivered = DeliveredReads(env)
        env.model.die_stuck(unit)
        lbas = env.lbas(*address, pair[0], 0, WL) + env.lbas(*address, pair[1], 0, WL)
        command = await env.write(lbas, env.payload(2 * WL), wait=False)
        length = command.data.length
        await self.wait_until(lambda: delivered.delivered(command.data.ranges()) >= length,
                              f"{command}: the controller did not read all of its data")
        delivered.detach()
        await cycles(FILL_SETTLE)

        # BOTH WORD LINES GO AS ONE PAIR, WHICH STAYS BUSY PAST THE TIMEOUT
        trigger = die.stick("program", match=lambda detail: detail == (block, 0, 0), cycles=PAIR_TIMEOUT + 1000)
        die.busy_until = cycle_now()
        await env.host.wait_all([held, command])
        self.expect(held, ST_SUCCESS, 0)
        self.expect(command, ST_WRITE_FAULT, (1 << 2 * WL) - 1)
        operations = [(operation.kind, tuple(target[:3] for target in operation.targets))
                      for operation in die.operations[mark:] if operation.targets[0][0] == block]
        if operations != [("program", ((block, 0, 0), (block, 1, 0)))] or not trigger.fired:
            env.fail(f"die {address[0]}.{address[1]}: block {block} saw {operations}, expected one two-plane "
                     f"program of word line 0 that stays busy")
        env.model.die_timeout(unit)
        logs.notify([env.index(*address, number) for number in [blocker] + pair], CAUSE_TIMEOUT)
        logs.die_went_offline()
        await self.wait_records()
        self.expect_no_record_op(unit, trigger.fired_cycle)
        self.expect_record_ops(address, [], [])
        await env.check_chunks([env.index(*address, number) for number in [blocker] + pair])
        await agent.check_log(LID_NOTE)
        await agent.check_log(LID_SMART, 0, 16)

        # RST_N, EVERY CHUNK OF THE RETIRED DIE IS OFFLINE AT WP 768
        die.unstick(cycle_now())
        await self.reset_and_rebuild(vendor)
        recorded = self.rebuild_notes()
        expected = sorted(unit * build.chunks + number for number in range(build.chunks)
                          if number not in build.record_chunks)
        if sorted(index for index in recorded if env.model.unit_of(index) == unit) != expected:
            env.fail(f"the rebuild notes {len(recorded)} chunks, expected every chunk of unit {unit} but its "
                     f"record chunks")
        for number in [blocker] + pair:
            await self.expect_chunk(env.index(*address, number), CHUNK_OFFLINE, SECTORS_PER_CHUNK)
        await self.expect_retired(unit)
        await agent.check_log(LID_NOTE)
        await env.finish(reusable=False)

    async def wait_until(self, condition, message):
        start = cycle_now()
        while not condition():
            if cycle_now() - start > REACH_LIMIT:
                self.env.fail(message)
            await cycles(50)


@pyuvm.test()
class QueuedEraseTimeout(OfflineTest):
    """An erase queued behind a program that times out fails with Write Fault and cause 3."""

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        vendor = env.functional_vendor()
        vendor.update({REG_TIMEOUT_PROG: TIMEOUT, REG_TIMEOUT_ERASE: TIMEOUT})
        await env.start(pairs=2, vendor=vendor)
        address = (5 % build.channels, 3 % build.dies)
        unit = address[0] * build.dies + address[1]
        die = env.nand.die(*address)
        stuck, erased, idle = 20, 22, 24
        self.expect(await env.write(env.lbas(*address, stuck, 0, WL), env.payload(WL)), ST_SUCCESS, 0)

        # THE PROGRAM OF WORD LINE 1 STAYS BUSY FOR GOOD
        env.model.die_stuck(unit)
        trigger = die.stick("program", match=lambda detail: detail == (stuck // 2, stuck % 2, 1))
        write = await env.write(env.lbas(*address, stuck, WL, WL), env.payload(WL), wait=False)
        start = cycle_now()
        while not trigger.fired:
            if cycle_now() - start > REACH_LIMIT:
                env.fail("the program of word line 1 never reached the die")
            await cycles(100)

        # A RESET OF A FREE CHUNK QUEUES ITS ERASE BEHIND IT
        mark = len(die.operations)
        reset = await env.chunk_reset([build.lba(*address, erased, 0)], wait=False)
        await env.host.wait_all([write, reset])
        self.expect(write, ST_WRITE_FAULT, (1 << WL) - 1)
        self.expect(reset, ST_WRITE_FAULT, 1)
        sent = [operation for operation in die.operations[mark:] if operation.kind == "erase"]
        if sent:
            env.fail(f"die {address[0]}.{address[1]}: the queued erase reached the die after its timeout: {sent}")
        env.model.die_timeout(unit)
        logs.notify([env.index(*address, stuck), env.index(*address, erased)], CAUSE_TIMEOUT)
        logs.die_went_offline()
        await cycles(2_000)
        await env.check_chunks([env.index(*address, number) for number in (stuck, erased, idle)])
        await self.expect_chunk(env.index(*address, erased), CHUNK_OFFLINE, 0)
        await self.expect_chunk(env.index(*address, idle), CHUNK_FREE, 0)
        await agent.check_log(LID_NOTE)
        await agent.check_log(LID_SMART, 0, 16)
        die.unstick(cycle_now())
        await env.wait_nand_idle(quiet=5_000)
        await env.finish(chan_busy=False, reusable=False)


@pyuvm.test()
class RebuildTimeout(OfflineTest):
    """A die that stays busy from its first read after rst_n: every chunk of it is reported with cause 4."""

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        address = (build.channels - 1, build.dies - 1)
        unit = address[0] * build.dies + address[1]
        healthy = (0, 0)
        vendor = env.functional_vendor()
        vendor.update({REG_TIMEOUT_READ: TIMEOUT, REG_TIMEOUT_PROG: TIMEOUT, REG_TIMEOUT_ERASE: TIMEOUT})

        # THE FIRST PAGE READ OF THE REBUILD NEVER ENDS
        die = env.nand.die(*address)
        trigger = die.stick("read")
        await env.reset()
        await env.bring_up(vendor, pairs=2)
        env.model.power_on_scan(timed_out={unit})
        if not trigger.fired:
            env.fail(f"the rebuild sent no page read to die {address[0]}.{address[1]}")
        chunks = [unit * env.build.chunks + number for number in range(1022)]
        logs.notify(chunks, CAUSE_REBUILD)
        logs.die_went_offline()
        await agent.check_log(LID_NOTE)
        await agent.check_log(LID_NOTE, 0, 64)
        await agent.check_log(LID_SMART, 0, 16)
        for number in (0, 1, 511, 1021):
            await self.expect_chunk(unit * env.build.chunks + number, CHUNK_OFFLINE, SECTORS_PER_CHUNK)

        # THE DIE TAKES NO WORK, THE OTHERS DO
        self.expect(await env.write(env.lbas(*address, 10, 0, WL), env.payload(WL)), ST_OFFLINE_CHUNK,
                    (1 << WL) - 1)
        self.expect(await env.write(env.lbas(*healthy, 10, 0, WL), env.payload(WL)), ST_SUCCESS, 0)
        self.expect(await env.read(env.lbas(*healthy, 10, 0, WL)), ST_SUCCESS, 0)
        await env.check_chunks([env.index(*address, 10), env.index(*healthy, 10)])
        await agent.check_log(LID_NOTE)

        # THE RECORD CHUNKS END OFFLINE WITH WP 0 ON EVERY DIE
        for number in (1022, 1023):
            await self.expect_chunk(unit * env.build.chunks + number, CHUNK_OFFLINE, 0)
        die.unstick(cycle_now())
        await env.finish(chan_busy=False, reusable=False)
