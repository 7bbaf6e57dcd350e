import pyuvm

from tb.config import CHUNK_OFFLINE, CHUNK_OPEN, SECTORS_PER_WORDLINE, ST_INVALID_RESET, ST_SUCCESS, ST_UNWRITTEN, \
    ST_WRITE_FAULT
from tb.ticker import cycle_now
from test_fail_paths import FailPathTest, cycles, suite_media

WL = SECTORS_PER_WORDLINE
BUSY_CYCLES = 40_000     # the blocking program stays busy this long, far below TIMEOUT_PROG
REACH_LIMIT = 200_000


@pyuvm.test()
class OfflineResetWindowReuseBusyDie(FailPathTest):
    """The reset of an offline chunk gives its window away while its dropped programs queue behind a busy die.

    Word line 1 of the old chunk fails. A program of another chunk of the
    die, checked before word lines 2 and 3, then keeps the die busy, so those
    two are still queued when the reset releases the window and a new chunk
    takes it and is written.
    """

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        suite_media(env)
        await env.start(pairs=2)
        unit = (build.channels - 1, build.dies - 1)
        old, blocker, new = 40, 42, 48
        old_index, new_index = env.index(*unit, old), env.index(*unit, new)
        die = env.nand.die(*unit)

        # THREE OTHER OPEN CHUNKS HOLD THE UNIT'S OTHER WINDOWS
        for chunk in (blocker, 44, 46):
            command = await env.write(env.lbas(*unit, chunk, 0, WL), env.payload(WL, "other", chunk))
            self.expect(command, ST_SUCCESS, 0)

        # WORD LINE 1 FAILS, A LONG PROGRAM OF ANOTHER CHUNK IS NEXT ON THE DIE
        die.program_failures.add((old // 2, old % 2, 1))
        trigger = die.stick("program", match=lambda detail: detail == (blocker // 2, blocker % 2, 1),
                            cycles=BUSY_CYCLES)
        first = await env.write(env.lbas(*unit, old, 0, 2 * WL), env.payload(2 * WL, "old"), ring=False, wait=False)
        blocking = await env.write(env.lbas(*unit, blocker, WL, WL), env.payload(WL, "blocker"), ring=False,
                                   wait=False)
        second = await env.write(env.lbas(*unit, old, 2 * WL, 2 * WL), env.payload(2 * WL, "queued"), ring=False,
                                 wait=False)
        await host.ring(1)
        await first.done.wait()
        self.expect(first, ST_WRITE_FAULT, ((1 << WL) - 1) << WL)
        start = cycle_now()
        while not trigger.fired:
            if cycle_now() - start > REACH_LIMIT:
                env.fail(f"the program of word line 1 of chunk {blocker} never reached the die")
            await cycles(100)
        await self.expect_chunk(old_index, CHUNK_OFFLINE, WL)

        # THE RESET GIVES THE WINDOW BACK, AND THE NEW CHUNK TAKES IT
        queued = not second.done.is_set()
        command = await env.chunk_reset([build.lba(*unit, old, 0)])
        self.expect(command, ST_INVALID_RESET, 1)
        third = await env.write(env.lbas(*unit, new, 0, 2 * WL), env.payload(2 * WL, "new"), wait=False)
        env.log.info("word lines 2 and 3 of chunk %d %s when the reset released its window", old,
                     "were still outstanding" if queued else "had already ended")
        if blocking.done.is_set():
            env.fail(f"the program of chunk {blocker} ended before the new chunk took the window, so the die was "
                     f"not busy across the new attach")

        # THE BLOCKING PROGRAM ENDS, THEN THE DROPPED AND THE NEW ONES
        await host.wait_all([blocking, second, third])
        self.expect(blocking, ST_SUCCESS, 0)
        self.expect(second, ST_WRITE_FAULT, (1 << (2 * WL)) - 1)
        self.expect(third, ST_SUCCESS, 0)

        # THE NEW CHUNK READS BACK EXACTLY, FROM THE WINDOW AND LATER FROM NAND
        command = await env.read(env.lbas(*unit, new, 0, 2 * WL))
        self.expect(command, ST_SUCCESS, 0)
        command = await env.write(env.lbas(*unit, new, 2 * WL, 3 * WL), env.payload(3 * WL, "new", 2))
        self.expect(command, ST_SUCCESS, 0)
        command = await env.read(env.lbas(*unit, new, 0, 5 * WL))
        self.expect(command, ST_SUCCESS, 0)
        command = await env.read(env.lbas(*unit, old, 0, WL + 1))
        self.expect(command, ST_UNWRITTEN, 1 << WL)
        command = await env.read(env.lbas(*unit, blocker, 0, 2 * WL))
        self.expect(command, ST_SUCCESS, 0)
        await self.expect_chunk(new_index, CHUNK_OPEN, 5 * WL)
        await self.expect_chunk(old_index, CHUNK_OFFLINE, WL)
        await self.expect_chunk(env.index(*unit, blocker), CHUNK_OPEN, 2 * WL)
        await env.finish()
