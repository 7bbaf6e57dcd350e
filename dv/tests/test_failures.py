import random

import pyuvm

from tb import bch
from tb.config import (CHUNK_OFFLINE, PAGES_PER_WORDLINE, REG_TIMEOUT_PROG, SECTORS_PER_PAGE, SECTORS_PER_WORDLINE,
                       ST_INVALID_RESET, ST_OFFLINE_CHUNK, ST_SUCCESS, ST_WRITE_FAULT)
from tb.env import SmTest

WL = SECTORS_PER_WORDLINE


def page_of(sector):
    wordline, index = divmod(sector, WL)
    return wordline * PAGES_PER_WORDLINE + index // SECTORS_PER_PAGE, sector % SECTORS_PER_PAGE


class FailureTest(SmTest):
    watchdog_cycles = 3_000_000

    def expect_bitmap(self, command, bitmap):
        seen = command.completion.bitmap
        if seen != bitmap:
            self.env.fail(f"{command}: bitmap 0x{seen:016x}, expected 0x{bitmap:016x}")

    def inject(self, channel, lun, chunk, sector, codeword, count, offset=None, seed=0):
        die = self.env.nand.die(channel, lun)
        page, slot = page_of(sector)
        positions = random.Random(f"{seed}-{chunk}-{sector}-{codeword}-{offset}").sample(range(bch.CODEWORD_BITS),
                                                                                           count)
        die.set_bit_errors(chunk // 2, chunk % 2, page, slot * 4 + codeword, positions, offset)


@pyuvm.test()
class ProgramFailure(FailureTest):
    async def body(self):
        env = self.env
        target = (2 % env.build.channels, 0, 24)
        index = env.index(*target)
        await env.start(pairs=2)
        env.nand.die(*target[:2]).program_failures.add((target[2] // 2, target[2] % 2, 2))

        # WORD LINES 0 AND 1 PASS, 2 FAILS
        command = await env.write(env.lbas(*target, 0, 3 * WL), env.payload(3 * WL))
        env.expect_status(command, ST_WRITE_FAULT)
        self.expect_bitmap(command, ((1 << WL) - 1) << (2 * WL))
        if env.model.chunk(index).state != CHUNK_OFFLINE:
            env.fail("model did not take the chunk offline")
        await env.check_chunks([index])

        # THE OFFLINE CHUNK SERVES READS BELOW ITS WRITE POINTER
        command = await env.read(env.lbas(*target, 0, 2 * WL + 2))
        self.expect_bitmap(command, 0b11 << (2 * WL))
        command = await env.write(env.lbas(*target, 2 * WL, WL), env.payload(WL))
        env.expect_status(command, ST_OFFLINE_CHUNK)

        # A RESET OF IT FAILS, AND LATER READS COME FROM NAND OR ARE FLAGGED
        command = await env.chunk_reset([env.build.lba(*target, 0)])
        env.expect_status(command, ST_INVALID_RESET)
        command = await env.read(env.lbas(*target, 0, 2 * WL))
        self.expect_bitmap(command, 0)
        await env.check_chunks([index])
        await env.finish()


@pyuvm.test()
class EraseFailure(FailureTest):
    async def body(self):
        env = self.env
        target = (1 % env.build.channels, env.build.dies - 1, 25)
        index = env.index(*target)
        await env.start(pairs=1)
        env.nand.die(*target[:2]).erase_failures.add((target[2] // 2, target[2] % 2))
        command = await env.write(env.lbas(*target, 0, WL), env.payload(WL))
        env.expect_status(command, ST_SUCCESS)
        command = await env.chunk_reset([env.build.lba(*target, 0)])
        env.expect_status(command, ST_WRITE_FAULT)
        if env.model.chunk(index).state != CHUNK_OFFLINE:
            env.fail("model did not take the chunk offline")
        command = await env.write(env.lbas(*target, WL, WL), env.payload(WL))
        env.expect_status(command, ST_OFFLINE_CHUNK)
        await env.check_chunks([index])
        await env.finish()


@pyuvm.test()
class ProgramTimeout(FailureTest):
    async def body(self):
        env = self.env
        target = (3 % env.build.channels, 1 % env.build.dies, 26)
        die = env.nand.die(*target[:2])
        vendor = env.functional_vendor()
        vendor[REG_TIMEOUT_PROG] = 20000
        await env.start(pairs=1, vendor=vendor)
        die.stuck_kinds.add("program")
        command = await env.write(env.lbas(*target, 0, WL), env.payload(WL))
        env.expect_status(command, ST_WRITE_FAULT)
        self.expect_bitmap(command, (1 << WL) - 1)
        if env.model.chunk(env.index(*target)).state != CHUNK_OFFLINE:
            env.fail("model did not take the chunk offline")
        await env.check_chunks([env.index(*target)])
        await env.finish(chan_busy=False, reusable=False)

