import dataclasses

import pyuvm

from tb.config import (CHUNK_CLOSED, CHUNK_OFFLINE, CHUNK_OPEN, PAGES_PER_WORDLINE, REG_CC, REG_CSTS,
                       SECTORS_PER_WORDLINE, ST_SUCCESS, ST_WRITE_FAULT)
from tb.ticker import cycle_now
from test_fail_paths import cycles
from test_record import SHUTDOWN_LIMIT, RecordTest

WL = SECTORS_PER_WORDLINE
SLOW_PROGRAM = 60_000


@pyuvm.test()
class PaddingProgramFailure(RecordTest):
    """The first padding word line of a chunk fails at a normal shutdown."""

    async def body(self):
        env = self.env
        build = env.build
        await env.start(pairs=2)
        target = (3 % build.channels, 2 % build.dies, 20)
        healthy = (4 % build.channels, 0, 21)
        index = env.index(*target)
        commands = [await env.write(env.lbas(*target, 0, 3 * WL), env.payload(3 * WL), wait=False),
                    await env.write(env.lbas(*healthy, 0, WL), env.payload(WL), wait=False)]
        await env.host.wait_all(commands)
        for command in commands:
            self.expect(command, ST_SUCCESS, 0)

        # CC.SHN WITH A FAILURE ON THE FIRST PADDING WORD LINE
        env.nand.die(*target[:2]).program_failures.add((target[2] // 2, target[2] % 2, 3))
        control = await env.regs.read(REG_CC)
        await env.regs.write(REG_CC, (control & ~(3 << 14)) | (1 << 14))
        env.model.shutdown_padding()
        start = cycle_now()
        while (await env.regs.read(REG_CSTS)) >> 2 & 3 != 2:
            if cycle_now() - start > SHUTDOWN_LIMIT:
                env.fail(f"CSTS.SHST not complete {SHUTDOWN_LIMIT} cycles after CC.SHN")
            await cycles(500)
        paddings = [(chunk, wordline, passed) for chunk, wordline, passed, _ in env.scoreboard.media_programs.paddings]
        if (index, 3, False) not in paddings or any(chunk == index and wordline > 3 for chunk, wordline, _ in paddings):
            env.fail(f"padding programs {paddings}: expected word line 3 of chunk {index} to fail and end its padding")
        if env.model.padding_expected:
            env.fail(f"word lines never padded: {sorted(env.model.padding_expected)}")
        self.expect_record(target[0] * build.dies + target[1], {target[2]})

        # AFTER A DISABLE AND ENABLE THE OFFLINE CHUNK STILL SERVES ITS DATA FROM THE BUFFER
        await env.host.disable()
        await env.bring_up(pairs=2, scan=False)
        await self.expect_chunk(index, CHUNK_OFFLINE, 3 * WL)
        await self.expect_chunk(env.index(*healthy), CHUNK_CLOSED, WL)
        submitted = cycle_now()
        command = await env.read(env.lbas(*target, 0, 3 * WL))
        self.expect(command, ST_SUCCESS, 0)
        block = (*target[:2], target[2] // 2, target[2] % 2)
        reads = [(key, cycle) for key, cycles_seen in env.scoreboard.page_reads.items() for cycle in cycles_seen
                 if key[:4] == block and cycle >= submitted]
        if reads:
            env.fail(f"unsafe sectors of offline chunk {index} were read from the die: {reads[:4]}")
        command = await env.read(env.lbas(*healthy, 0, WL))
        self.expect(command, ST_SUCCESS, 0)
        await env.check_chunks([index, env.index(*healthy)])
        await env.finish()


@pyuvm.test()
class RecordProgramFailure(RecordTest):
    """The first record program of a die fails, so the record moves to the other block."""

    async def body(self):
        env = self.env
        build = env.build
        await env.start(pairs=2)
        unit = (6 % build.channels, 3 % build.dies)
        number = unit[0] * build.dies + unit[1]
        die = env.nand.die(*unit)
        target = (*unit, 40)
        if any(key[0] == build.record_block for key in die.pages):
            env.fail(f"test setup: die {unit[0]}.{unit[1]} already holds a record")
        die.program_failures.add((build.record_block, 0, 0))
        die.program_failures.add((target[2] // 2, target[2] % 2, 1))
        command = await env.write(env.lbas(*target, 0, 2 * WL), env.payload(2 * WL))
        self.expect(command, ST_WRITE_FAULT, ((1 << WL) - 1) << WL)
        await self.wait_records()

        # THE FAILED COPY IN PLANE 0, THE SAME RECORD AGAIN IN PLANE 1 AFTER ITS ERASE
        programs = [(plane, wordline, passed) for channel, lun, block, plane, wordline, passed, _
                    in env.scoreboard.programs if (channel, lun, block) == (*unit, build.record_block)]
        erases = [(plane, passed) for channel, lun, block, plane, passed, _ in env.scoreboard.erases
                  if (channel, lun, block) == (*unit, build.record_block)]
        if programs != [(0, 0, False), (1, 0, True)] or erases != [(1, True)]:
            env.fail(f"record programs {programs} and erases {erases} on die {unit[0]}.{unit[1]}; expected word "
                     f"line 0 of plane 0 to fail, then plane 1 erased and written at word line 0")
        self.expect_record(number, {target[2]})

        # RST_N, THE REBUILD TAKES THE RECORD FROM PLANE 1
        die.program_failures.discard((build.record_block, 0, 0))
        await env.reset()
        await env.bring_up(pairs=2)
        env.model.power_on_scan()
        await self.expect_state(env.index(*target), CHUNK_OFFLINE)
        await env.check_chunks([env.index(*target)])
        await env.finish()


@pyuvm.test()
class RecordProgramCutByReset(RecordTest):
    """A power cut during a record program keeps the records written before it."""

    async def body(self):
        env = self.env
        build = env.build
        await env.start(pairs=2)
        unit = (5 % build.channels, 1 % build.dies)
        number = unit[0] * build.dies + unit[1]
        die = env.nand.die(*unit)
        chunks = [30, 31, 32, 33]

        # THREE RECORD WRITES, ONE AFTER EACH PROGRAM FAILURE
        for chunk in chunks:
            die.program_failures.add((chunk // 2, chunk % 2, 1))
            command = await env.write(env.lbas(*unit, chunk, 0, 2 * WL), env.payload(2 * WL))
            self.expect(command, ST_WRITE_FAULT, ((1 << WL) - 1) << WL)
            if chunk != chunks[-1]:
                await self.wait_records()
                self.expect_record(number, set(chunks[:chunks.index(chunk) + 1]))
                continue

            # THE FOURTH RECORD PROGRAM IS CUT BY A POWER LOSS
            records = len(env.scoreboard.media_programs.records)
            die.timing = dataclasses.replace(die.timing, program=SLOW_PROGRAM)
            start = cycle_now()
            while len(env.scoreboard.media_programs.records) == records:
                if cycle_now() - start > 400_000:
                    env.fail("the record program after the fourth failure never started")
                await cycles(200)
        programmed = [key for key in die.pages if key[0] == build.record_block]
        die.tear_mode = "garbage"
        await env.reset(power_cut=True)
        die.tear_mode = "erased"
        die.timing = dataclasses.replace(die.timing, program=env.timing.program)
        torn = [key for key in die.torn_pages if key[0] == build.record_block]
        if len(torn) != PAGES_PER_WORDLINE:
            env.fail(f"the power cut tore record pages {torn}, expected the three pages of one word line "
                     f"(record pages before it: {sorted(programmed)})")

        # THE REBUILD FALLS BACK TO THE RECORD BELOW THE TORN ONE
        await env.bring_up(pairs=2)
        env.model.power_on_scan()
        for chunk in chunks[:-1]:
            await self.expect_state(env.index(*unit, chunk), CHUNK_OFFLINE)
        await self.expect_chunk(env.index(*unit, chunks[-1]), CHUNK_OPEN, WL)
        await env.check_chunks([env.index(*unit, chunk) for chunk in chunks])
        command = await env.read(env.lbas(*unit, chunks[-1], 0, WL))
        self.expect(command, ST_SUCCESS, 0)
        await env.finish(reusable=False)
