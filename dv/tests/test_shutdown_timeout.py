import pyuvm

from tb.config import (CHUNK_CLOSED, CHUNK_OFFLINE, REG_CC, REG_CSTS, REG_TIMEOUT_PROG, SECTORS_PER_CHUNK,
                       SECTORS_PER_WORDLINE, ST_SUCCESS)
from tb.ticker import cycle_now
from test_fail_paths import cycles
from test_record import RecordTest

WL = SECTORS_PER_WORDLINE
TIMEOUT = 20_000
READY_AFTER = TIMEOUT + 2_000   # the die answers again soon after its timeout
SHUTDOWN_LIMIT = 1_500_000


@pyuvm.test()
class ShutdownPaddingOnTimedOutDie(RecordTest):
    """A die times out on a padding program while padding of its other chunks is queued.

    The die answers again soon after the timeout, yet it is retired. No
    program, erase or read, record ops included, may reach it after the stuck
    program, the queued padding ends with its chunks offline, the shutdown
    still completes, and after rst_n every chunk of the die is offline.
    """

    fresh = True

    async def body(self):
        env = self.env
        build = env.build
        vendor = env.functional_vendor()
        vendor[REG_TIMEOUT_PROG] = TIMEOUT
        await env.start(pairs=2, vendor=vendor)
        channel, lun = 1 % build.channels, build.dies - 1
        unit = channel * build.dies + lun
        stuck = (channel, lun, 16)
        queued = [(channel, lun, 19), (channel, lun, 22)]
        other = (0, 0, 17)
        written = {stuck: 1, queued[0]: 2, queued[1]: 1, other: 1}

        # OPEN CHUNKS, THREE ON ONE DIE
        commands = [await env.write(env.lbas(*target, 0, count * WL), env.payload(count * WL), wait=False)
                    for target, count in written.items()]
        await env.host.wait_all(commands)
        for command in commands:
            self.expect(command, ST_SUCCESS, 0)

        # THE FIRST PADDING WORD LINE OF THE DIE STAYS BUSY PAST ITS TIMEOUT
        die = env.nand.die(channel, lun)
        first = (stuck[2] // 2, stuck[2] % 2, written[stuck])
        trigger = die.stick("program", match=lambda detail: detail == first, cycles=READY_AFTER)
        env.model.die_stuck(unit)

        # NORMAL SHUTDOWN
        control = await env.regs.read(REG_CC)
        await env.regs.write(REG_CC, (control & ~(3 << 14)) | (1 << 14))
        env.model.shutdown_padding()
        start = cycle_now()
        while not trigger.fired:
            if cycle_now() - start > SHUTDOWN_LIMIT:
                env.fail("the padding program of the stuck chunk never reached the die")
            await cycles(100)
        # Nothing reaches the die while it is busy, so the model can take the
        # timeout now.
        env.model.die_timeout(unit)
        while (await env.regs.read(REG_CSTS)) >> 2 & 3 != 2:
            if cycle_now() - start > SHUTDOWN_LIMIT:
                env.fail(f"CSTS.SHST not complete {SHUTDOWN_LIMIT} cycles after CC.SHN")
            await cycles(500)
        env.log.info("shutdown with a timed-out die took %d cycles", cycle_now() - start)
        if env.model.padding_expected:
            env.fail(f"SHST reads complete, but these word lines were never padded (chunk, word line): "
                     f"{sorted(env.model.padding_expected)}")
        await self.wait_records()

        # NOTHING REACHES THE DIE AFTER THE STUCK PROGRAM, RECORD OPS INCLUDED
        scoreboard = env.scoreboard
        late = [f"program of block {block} plane {plane} word line {wordline}"
                for chan, die_lun, block, plane, wordline, _, cycle in scoreboard.programs
                if (chan, die_lun) == (channel, lun) and cycle > trigger.fired_cycle]
        late += [f"erase of block {block} plane {plane}"
                 for chan, die_lun, block, plane, _, cycle in scoreboard.erases
                 if (chan, die_lun) == (channel, lun) and cycle > trigger.fired_cycle]
        late += [f"read of block {block} plane {plane} page {page}"
                 for (chan, die_lun, block, plane, page), seen in scoreboard.page_reads.items()
                 if (chan, die_lun) == (channel, lun) and any(cycle > trigger.fired_cycle for cycle in seen)]
        if late:
            env.fail(f"{die.name} timed out at its padding program, yet these reached it later: {late}")
        self.expect_no_record_op(unit, trigger.fired_cycle)

        # CHUNK TABLE AND RECORD
        # Fetch stays stopped after the shutdown, so the log is read after a
        # disable and enable, which keep the chunk table.
        await env.host.disable()
        await env.bring_up(vendor, pairs=2, scan=False)
        for target in [stuck] + queued:
            await self.expect_chunk(env.index(*target), CHUNK_OFFLINE, written[target] * WL)
        await self.expect_chunk(env.index(*other), CHUNK_CLOSED, written[other] * WL)
        if scoreboard.media_programs.last_record(unit) is not None:
            env.fail(f"unit {unit} took a record write, though it timed out before any of its chunks went offline")
        await env.check_chunks([env.index(*target) for target in written])

        # RST_N, THE RETIRED DIE REBUILDS OFFLINE THOUGH IT ANSWERS AGAIN
        await env.reset()
        await env.bring_up(vendor, pairs=2)
        for target in [stuck] + queued:
            await self.expect_chunk(env.index(*target), CHUNK_OFFLINE, SECTORS_PER_CHUNK)
        await self.expect_retired(unit)
        await env.check_chunks([env.index(*other)])
        await env.finish(reusable=False)
