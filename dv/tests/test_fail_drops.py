import pyuvm

from tb.config import (CHUNK_FREE, CHUNK_OFFLINE, CHUNK_OPEN, SECTORS_PER_WORDLINE, ST_DATA_XFER_ERROR,
                       ST_INVALID_RESET, ST_OFFLINE_CHUNK, ST_SUCCESS, ST_UNWRITTEN, ST_WRITE_FAULT,
                       ST_WRITE_NEXT_UNIT)
from test_fail_paths import FailPathTest, cycles, suite_media

WL = SECTORS_PER_WORDLINE


class LateDropTest(FailPathTest):
    """A drop in one command, then the drops of a later command of the same chunk."""

    cause = None
    chunk = None

    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        await env.start(pairs=2)
        target = (build.channels - 1, build.dies - 1, self.chunk)
        index = env.index(*target)
        die = env.nand.die(*target[:2])

        # A WRITES WORD LINES 0 TO 2 AND LOSES WORD LINE 1, B WRITES 3 TO 5
        errors = ()
        if self.cause == ST_WRITE_FAULT:
            die.program_failures.add((target[2] // 2, target[2] % 2, 1))
        else:
            errors = {WL + 3}
        first = await env.write(env.lbas(*target, 0, 3 * WL), env.payload(3 * WL, "first"), ring=False,
                                wait=False, write_data_errors=errors)
        second = await env.write(env.lbas(*target, 3 * WL, 3 * WL), env.payload(3 * WL, "second"), ring=False,
                                 wait=False)
        if errors:
            address, _ = first.data.segments[WL + 3]
            env.host_axi.add_error(address + 512, address + 1024)
        self.hold_data(second, [0])
        await env.host.ring(1)
        await first.done.wait()
        env.host_axi.clear_errors()
        self.expect(first, self.cause, ((1 << (2 * WL)) - 1) << WL)
        if second.done.is_set():
            env.fail(f"{second} completed before its held data arrived, the test lost its window")

        # WHILE B'S PROGRAMS ARE STILL OPEN, WRITES TO THE CHUNK FAIL
        refused = ST_OFFLINE_CHUNK if self.cause == ST_WRITE_FAULT else ST_WRITE_NEXT_UNIT
        state = CHUNK_OFFLINE if self.cause == ST_WRITE_FAULT else CHUNK_OPEN
        command = await env.write(env.lbas(*target, 6 * WL, WL), env.payload(WL))
        self.expect(command, refused, (1 << WL) - 1)
        command = await env.write(env.lbas(*target, WL, WL), env.payload(WL))
        self.expect(command, refused, (1 << WL) - 1)
        command = await env.read([build.lba(*target, sector) for sector in (0, 5, WL - 1, WL, 3 * WL)])
        self.expect(command, ST_UNWRITTEN, 0b11000)
        await self.expect_chunk(index, state, WL)
        if second.done.is_set():
            env.fail(f"{second} completed before its held data arrived, the test lost its window")

        # B'S WORD LINES ARE DROPPED WITH THE CAUSE OF A'S FAILURE
        await second.done.wait()
        env.host_axi.clear_delays()
        self.expect(second, self.cause, (1 << (3 * WL)) - 1)
        await self.expect_chunk(index, state, WL)

        # RP IS BACK AT WP
        command = await env.write(env.lbas(*target, 6 * WL, WL), env.payload(WL))
        self.expect(command, refused, (1 << WL) - 1)
        if self.cause == ST_WRITE_FAULT:
            command = await env.chunk_reset([build.lba(*target, 0)])
            self.expect(command, ST_INVALID_RESET, 1)
        else:
            command = await env.write(env.lbas(*target, WL, 2 * WL), env.payload(2 * WL, "again"))
            self.expect(command, ST_SUCCESS, 0)
            command = await env.read(env.lbas(*target, 0, 3 * WL))
            self.expect(command, ST_SUCCESS, 0)
            await self.expect_chunk(index, CHUNK_OPEN, 3 * WL)
        await env.finish()


@pyuvm.test()
class TransferErrorLateDrops(LateDropTest):
    cause = ST_DATA_XFER_ERROR
    chunk = 23


@pyuvm.test()
class ProgramFailureLateDrops(LateDropTest):
    cause = ST_WRITE_FAULT
    chunk = 24


@pyuvm.test()
class TransferErrorDropsOnFiveChunks(FailPathTest):
    """More dropped chunks on one die than it can have open, each written again at WP afterwards."""

    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        await env.start(pairs=2)
        unit = (build.channels // 2, 0)
        chunks = [25 + number for number in range(5)]

        # WORD LINE 0 LOSES ITS DATA, WORD LINE 1 OF ANOTHER COMMAND FOLLOWS IT
        for chunk in chunks:
            first = await env.write(env.lbas(*unit, chunk, 0, WL), env.payload(WL), ring=False, wait=False,
                                    write_data_errors={4})
            second = await env.write(env.lbas(*unit, chunk, WL, WL), env.payload(WL), ring=False, wait=False)
            address, _ = first.data.segments[4]
            env.host_axi.add_error(address, address + 256)
            await env.host.ring(1)
            await env.host.wait_all([first, second])
            env.host_axi.clear_errors()
            self.expect(first, ST_DATA_XFER_ERROR, (1 << WL) - 1)
            self.expect(second, ST_DATA_XFER_ERROR, (1 << WL) - 1)
            await self.expect_chunk(env.index(*unit, chunk), CHUNK_FREE, 0)

        # EVERY CHUNK TAKES ITS FIRST WORD LINE AGAIN
        # Each one is reset after its check, to stay within four open chunks.
        for chunk in chunks:
            command = await env.write(env.lbas(*unit, chunk, 0, WL), env.payload(WL, "again"))
            self.expect(command, ST_SUCCESS, 0)
            command = await env.read(env.lbas(*unit, chunk, 0, WL))
            self.expect(command, ST_SUCCESS, 0)
            await self.expect_chunk(env.index(*unit, chunk), CHUNK_OPEN, WL)
            command = await env.chunk_reset([build.lba(*unit, chunk, 0)])
            self.expect(command, ST_SUCCESS, 0)
        await env.finish()


@pyuvm.test()
class DropCauseOfLowestFailure(FailPathTest):
    """Word line 1 fails to program, word line 2 loses its data, word line 3 follows in another command."""

    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        await env.start(pairs=2)
        target = (2 % build.channels, 0, 36)
        env.nand.die(*target[:2]).program_failures.add((target[2] // 2, target[2] % 2, 1))
        first = await env.write(env.lbas(*target, 0, 3 * WL), env.payload(3 * WL), ring=False, wait=False,
                                write_data_errors={2 * WL + 6})
        second = await env.write(env.lbas(*target, 3 * WL, WL), env.payload(WL), ring=False, wait=False)
        address, _ = first.data.segments[2 * WL + 6]
        env.host_axi.add_error(address, address + 256)
        await env.host.ring(1)
        await env.host.wait_all([first, second])
        env.host_axi.clear_errors()
        self.expect(first, ST_WRITE_FAULT, ((1 << (2 * WL)) - 1) << WL)
        self.expect(second, ST_WRITE_FAULT, (1 << WL) - 1)
        await self.expect_chunk(env.index(*target), CHUNK_OFFLINE, WL)
        await env.finish()


@pyuvm.test()
class ResetBehindProgramFailure(FailPathTest):
    """A reset checked while a failing program of its chunk is still queued."""

    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        await env.start(pairs=2)
        target = (1 % build.channels, build.dies - 1, 35)
        index = env.index(*target)
        env.nand.die(*target[:2]).program_failures.add((target[2] // 2, target[2] % 2, 1))
        write = await env.write(env.lbas(*target, 0, 2 * WL), env.payload(2 * WL), ring=False, wait=False)
        reset = await env.chunk_reset([build.lba(*target, 0)], ring=False, wait=False)
        await env.host.ring(1)
        await env.host.wait_all([write, reset])
        self.expect(write, ST_WRITE_FAULT, ((1 << WL) - 1) << WL)
        self.expect(reset, ST_INVALID_RESET, 1)
        block = (*target[:2], target[2] // 2, target[2] % 2)
        erases = [erase for erase in env.scoreboard.erases if erase[:4] == block]
        if erases:
            env.fail(f"the erase of chunk {index} reached the die after its program failed: {erases}")

        # THE WINDOW STAYS UNTIL THE NEXT RESET OF THE OFFLINE CHUNK
        await self.expect_chunk(index, CHUNK_OFFLINE, WL)
        command = await env.read(env.lbas(*target, 0, WL + 1))
        self.expect(command, ST_UNWRITTEN, 1 << WL)
        command = await env.chunk_reset([build.lba(*target, 0)])
        self.expect(command, ST_INVALID_RESET, 1)
        await self.expect_chunk(index, CHUNK_OFFLINE, WL)
        await env.finish()


@pyuvm.test()
class OfflineResetWindowReuse(FailPathTest):
    """The reset of an offline chunk gives its window to a new chunk while programs of the old one still wait."""

    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        await env.start(pairs=2)
        unit = (build.channels - 1, 0)
        old, new = 40, 48
        old_index, new_index = env.index(*unit, old), env.index(*unit, new)

        # THREE OTHER OPEN CHUNKS HOLD THE UNIT'S OTHER WINDOWS
        for chunk in (42, 44, 46):
            command = await env.write(env.lbas(*unit, chunk, 0, WL), env.payload(WL, "other", chunk))
            self.expect(command, ST_SUCCESS, 0)

        # WORD LINE 1 FAILS, WORD LINES 2 AND 3 WAIT FOR THEIR DATA
        env.nand.die(*unit).program_failures.add((old // 2, old % 2, 1))
        first = await env.write(env.lbas(*unit, old, 0, 2 * WL), env.payload(2 * WL, "old"), ring=False, wait=False)
        second = await env.write(env.lbas(*unit, old, 2 * WL, 2 * WL), env.payload(2 * WL, "held"), ring=False,
                                 wait=False)
        self.hold_data(second, [0, WL])
        await env.host.ring(1)
        await first.done.wait()
        self.expect(first, ST_WRITE_FAULT, ((1 << WL) - 1) << WL)
        await self.expect_chunk(old_index, CHUNK_OFFLINE, WL)

        # THE RESET GIVES THE WINDOW BACK, AND THE NEW CHUNK TAKES IT
        command = await env.chunk_reset([build.lba(*unit, old, 0)])
        self.expect(command, ST_INVALID_RESET, 1)
        third = await env.write(env.lbas(*unit, new, 0, 2 * WL), env.payload(2 * WL, "new"), wait=False)
        await cycles(4000)
        if second.done.is_set() or third.done.is_set():
            env.fail("a write completed before the held data arrived, so the old programs were not open "
                     "across the new attach")

        # THE OLD PROGRAMS END, THEN THE NEW ONES
        await env.host.wait_all([second, third])
        env.host_axi.clear_delays()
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
        await self.expect_chunk(new_index, CHUNK_OPEN, 5 * WL)
        await self.expect_chunk(old_index, CHUNK_OFFLINE, WL)
        await env.finish()
