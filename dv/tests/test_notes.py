import pyuvm

from tb.config import SECTORS_PER_WORDLINE, ST_SUCCESS, ST_WRITE_FAULT
from tb.logs import CAUSE_ERASE, CAUSE_PROGRAM, CAUSE_REBUILD, LID_NOTE, LOG_LENGTH_MAX
from test_logs import LogTest

WL = SECTORS_PER_WORDLINE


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
        failing = (5 % build.channels, build.dies - 1, 340)
        erasing = (6 % build.channels, 0, 341)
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

        # SEVENTY ERASE FAILURES ON ONE DIE WRAP THE RING
        die_address = (7 % build.channels, 1 % build.dies)
        die = env.nand.die(*die_address)
        numbers = [400 + 2 * step for step in range(70)]
        for number in numbers:
            die.erase_failures.add((number // 2, number % 2))
        for start in (0, 40):
            batch = numbers[start:start + 40][:min(40, 70 - start)]
            command = await env.chunk_reset([build.lba(*die_address, number, 0) for number in batch])
            self.expect(command, ST_WRITE_FAULT, (1 << len(batch)) - 1)
            logs.notify([env.index(*die_address, number) for number in batch], CAUSE_ERASE)
        await self.check_pages()
        for offset in (0, 8, 32 + 32 * 60, 1024, 2048):
            await agent.check_log(LID_NOTE, offset, 64)

        # RAE = 1 KEEPS THE MARK, RAE = 0 MOVES IT
        await agent.check_log(LID_NOTE, rae=1)
        await agent.check_log(LID_NOTE, 0, 16)
        await agent.check_log(LID_NOTE, 0, 16, rae=0)
        await agent.check_log(LID_NOTE, 0, 64)
        command = await env.chunk_reset([build.lba(*die_address, 401, 0), build.lba(*die_address, 403, 0)])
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
        failing = (build.channels - 1, 0, 350)
        env.nand.die(*failing[:2]).program_failures.add((failing[2] // 2, failing[2] % 2, 0))
        self.expect(await env.write(env.lbas(*failing, 0, WL), env.payload(WL)), ST_WRITE_FAULT, (1 << WL) - 1)
        logs.notify([env.index(*failing)], CAUSE_PROGRAM)
        await env.wait_nand_idle(quiet=5_000)
        await self.check_pages()

        # RST_N, THEN THE REBUILD FROM THE MEDIA
        recorded = sorted(unit * 1024 + number for unit, numbers in env.model.recorded.items() for number in numbers
                          if number < 1022)
        await env.reset()
        logs.power_on()
        await env.bring_up(pairs=2)
        logs.notify(recorded, CAUSE_REBUILD)
        await self.check_pages()
        for offset in (0, 32, 8, 2048):
            await agent.check_log(LID_NOTE, offset, 64)
        await env.finish()
