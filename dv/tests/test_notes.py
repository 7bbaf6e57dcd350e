import pyuvm

from tb.config import (CHUNK_OFFLINE, CHUNK_OPEN, REG_TIMEOUT_READ, SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE,
                       ST_SUCCESS, ST_UNRECOVERED_READ, ST_WRITE_FAULT)
from tb.logs import CAUSE_ERASE, CAUSE_PROGRAM, CAUSE_REBUILD, CAUSE_TIMEOUT, LID_NOTE, LOG_LENGTH_MAX
from tb.ticker import cycle_now
from test_logs import LogTest
from test_record import RecordTest

WL = SECTORS_PER_WORDLINE
TIMEOUT = 20_000


@pyuvm.test()
class ChunkNotifications(LogTest):
    """Program and erase failures fill the ring, which wraps and counts what was lost since the last read."""

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        await env.start(pairs=2)
        await self.check_pages()

        # ONE ENTRY FOR A PROGRAM FAILURE, ONE FOR AN ERASE FAILURE
        failing = (5 % build.channels, build.dies - 1, 20)
        erasing = (6 % build.channels, 0, 21)
        env.nand.die(*failing[:2]).program_failures.add((failing[2] // 2, failing[2] % 2, 0))
        self.expect(await env.write(env.lbas(*failing, 0, WL), env.payload(WL)), ST_WRITE_FAULT, (1 << WL) - 1)
        logs.notify([env.index(*failing)], CAUSE_PROGRAM)
        await self.check_pages()
        env.nand.die(*erasing[:2]).erase_failures.add((erasing[2] // 2, erasing[2] % 2))
        self.expect(await env.chunk_reset([build.lba(*erasing, 0)], sqid=2), ST_WRITE_FAULT, 1)
        logs.notify([env.index(*erasing)], CAUSE_ERASE)
        for offset, length in ((0, 32), (8, 8), (32, 32), (36, 56), (60, 12), (0, LOG_LENGTH_MAX)):
            await agent.check_log(LID_NOTE, offset, length)

        # A READ WITH RAE = 0 SETS THE MARK
        await agent.check_log(LID_NOTE, rae=0)

        # SEVENTY ERASE FAILURES WRAP THE RING
        # The failures are spread over three dies, one command each, because
        # a die of the reduced build has only 31 even chunks below its record.
        batches = [((7 % build.channels, (1 + step) % build.dies), [2 * number for number in range(size)])
                   for step, size in enumerate((24, 23, 23))]
        for die_address, numbers in batches:
            die = env.nand.die(*die_address)
            for number in numbers:
                die.erase_failures.add((number // 2, number % 2))
            command = await env.chunk_reset([build.lba(*die_address, number, 0) for number in numbers])
            self.expect(command, ST_WRITE_FAULT, (1 << len(numbers)) - 1)
            logs.notify([env.index(*die_address, number) for number in numbers], CAUSE_ERASE)
        await self.check_pages()
        for offset in (0, 8, 32 + 32 * 60, 1024, 2048):
            await agent.check_log(LID_NOTE, offset, 64)

        # RAE = 1 KEEPS THE MARK, RAE = 0 MOVES IT
        await agent.check_log(LID_NOTE, rae=1)
        await agent.check_log(LID_NOTE, 0, 16)
        await agent.check_log(LID_NOTE, 0, 16, rae=0)
        await agent.check_log(LID_NOTE, 0, 64)
        die_address = batches[0][0]
        command = await env.chunk_reset([build.lba(*die_address, 1, 0), build.lba(*die_address, 3, 0)])
        self.expect(command, ST_SUCCESS, 0)
        await self.check_pages()
        await env.finish()


@pyuvm.test()
class RebuildNotifications(LogTest):
    """After rst_n the ring restarts with one entry for every chunk the offline record brings back."""

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        await env.start(pairs=2)
        failing = (build.channels - 1, 0, 50)
        env.nand.die(*failing[:2]).program_failures.add((failing[2] // 2, failing[2] % 2, 0))
        self.expect(await env.write(env.lbas(*failing, 0, WL), env.payload(WL)), ST_WRITE_FAULT, (1 << WL) - 1)
        logs.notify([env.index(*failing)], CAUSE_PROGRAM)
        await env.wait_nand_idle(quiet=5_000)
        await self.check_pages()

        # RST_N, THEN THE REBUILD FROM THE MEDIA
        recorded = sorted(unit * build.chunks + number for unit, numbers in env.model.recorded.items()
                          for number in numbers if number not in build.record_chunks)
        await env.reset()
        logs.power_on()
        await env.bring_up(pairs=2)
        logs.notify(recorded, CAUSE_REBUILD)
        await self.check_pages()
        for offset in (0, 32, 8, 2048):
            await agent.check_log(LID_NOTE, offset, 64)
        await env.finish()


@pyuvm.test()
class RebuiltOpenChunksOfTimedOutDie(LogTest, RecordTest):
    """Open chunks that the rebuild found, never written since, go offline with their die, which is then retired."""

    fresh = True
    watchdog_cycles = 2_500_000

    async def body(self):
        env = self.env
        build = env.build
        die_address = (3 % build.channels, build.dies - 1)
        other = (die_address[0], 0) if build.dies > 1 else ((die_address[0] + 1) % build.channels, 0)
        unit = die_address[0] * build.dies + die_address[1]
        # Six open chunks, more than the four windows a unit can hold
        open_chunks = {20: 1, 21: 5, 30: 30, 31: 63, 32: 2, 33: 12}
        stuck_target, closed = 40, 41
        env.preload([(*die_address, number, wordlines) for number, wordlines in open_chunks.items()]
                    + [(*die_address, stuck_target, 64), (*die_address, closed, 64), (*other, 20, 3)])
        agent, logs = self.attach()
        vendor = env.functional_vendor()
        vendor[REG_TIMEOUT_READ] = TIMEOUT
        await env.start(pairs=2, vendor=vendor)
        for number in open_chunks:
            if env.model.chunk(env.index(*die_address, number)).state != CHUNK_OPEN:
                env.fail(f"test setup: the model does not rebuild chunk {number} as open")
        await env.check_chunks([env.index(*die_address, number) for number in open_chunks])
        await self.check_pages()

        # A READ STAYS BUSY PAST ITS TIMEOUT, THEN THE DIE ANSWERS AGAIN
        die = env.nand.die(*die_address)
        env.model.die_stuck(unit)
        trigger = die.stick("read", match=lambda detail: detail[:2] == (stuck_target // 2, stuck_target % 2),
                            cycles=TIMEOUT + 1000)
        command = await env.read([build.lba(*die_address, stuck_target, 30)], sqid=1)
        self.expect(command, ST_UNRECOVERED_READ, 1)
        taken = env.model.die_timeout(unit)
        if sorted(taken) != sorted(env.index(*die_address, number) for number in open_chunks):
            env.fail(f"test setup: the model took chunks {taken} offline")
        logs.notify(taken, CAUSE_TIMEOUT)
        logs.die_went_offline()
        await self.wait_records()

        # EVERY OPEN CHUNK OF THE DIE IS OFFLINE, NO RECORD OP REACHES THE DIE
        await self.check_pages()
        checked = taken + [env.index(*die_address, closed), env.index(*die_address, stuck_target),
                           env.index(*other, 20)]
        await env.check_chunks(checked)
        self.expect_no_record_op(unit, trigger.fired_cycle)
        if env.scoreboard.media_programs.last_record(unit) is not None:
            env.fail(f"unit {unit} took a record write, though it timed out before any of its chunks went offline")

        # RST_N, THE RETIRED DIE REBUILDS OFFLINE THOUGH IT ANSWERS AGAIN
        die.unstick(cycle_now())
        await env.reset()
        logs.power_on()
        await env.bring_up(pairs=2, vendor=vendor)
        logs.notify(self.rebuilt_chunks(), CAUSE_REBUILD)
        for index in taken + [env.index(*die_address, closed)]:
            await self.expect_chunk(index, CHUNK_OFFLINE, SECTORS_PER_CHUNK)
        await self.expect_state(env.index(*other, 20), CHUNK_OPEN)
        await self.expect_retired(unit)
        await env.check_chunks(checked)
        await self.check_pages()
        await env.finish(reusable=False)
