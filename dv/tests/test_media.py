import random

import pyuvm

from tb import bch
from tb.config import (PAGES_PER_WORDLINE, REG_RETRY_LEVELS, REG_RETRY_OFFSET, SECTORS_PER_PAGE, SECTORS_PER_WORDLINE,
                       ST_SUCCESS, ST_UNRECOVERED_READ)
from tb.env import SmTest

WL = SECTORS_PER_WORDLINE


def page_of(sector):
    wordline, index = divmod(sector, WL)
    return wordline * PAGES_PER_WORDLINE + index // SECTORS_PER_PAGE, sector % SECTORS_PER_PAGE


def suite_media(env):
    # One image serves every test of the suite, so a single scan at the
    # first test is enough. Bit errors are injected after the scan.
    build = env.build
    image = env.preload([(3 % build.channels, 0, 20, 8), (5 % build.channels, build.dies - 1, 21, 8),
                         (0, build.dies - 1, 22, 4), (build.channels - 1, 0, 23, 6)])
    if not env.reuse:
        image.erased_sectors.add((build.channels - 1, 0, 23, 17))


class MediaTest(SmTest):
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
class BchReference(MediaTest):
    """The testbench encoder against galois's own BCH code."""

    async def body(self):
        import galois
        import numpy

        code = galois.BCH(bch.CODE_LENGTH, bch.CODE_LENGTH - bch.PARITY_BITS, extension_field=galois.GF(2**14))
        if code.t != bch.CORRECTABLE:
            self.env.fail(f"galois gives t = {code.t}")
        rng = random.Random(7)
        for _ in range(3):
            data = rng.randbytes(1024)
            bits = numpy.unpackbits(numpy.frombuffer(data, dtype=numpy.uint8)).astype(int)
            reference = numpy.packbits(numpy.array(code.encode(galois.GF2(bits)), dtype=numpy.uint8)).tobytes()
            if reference != bch.encode_codeword(data):
                self.env.fail("testbench parity differs from galois")


@pyuvm.test()
class BitErrorsWithinLimit(MediaTest):
    async def body(self):
        env = self.env
        target = (3 % env.build.channels, 0, 20)
        suite_media(env)
        await env.start(pairs=1)
        counts = [1, 7, 20, 33, 39, 40]
        for number, count in enumerate(counts):
            self.inject(*target, sector=number * 5, codeword=number % 4, count=count)
        self.inject(*target, sector=40, codeword=0, count=40)
        self.inject(*target, sector=40, codeword=3, count=40)
        command = await env.read([env.build.lba(*target, number * 5) for number in range(len(counts))]
                                 + [env.build.lba(*target, 40)])
        env.expect_status(command, ST_SUCCESS)
        self.expect_bitmap(command, 0)
        await env.finish()


@pyuvm.test()
class BitErrorsAboveLimit(MediaTest):
    async def body(self):
        env = self.env
        target = (5 % env.build.channels, env.build.dies - 1, 21)
        suite_media(env)
        await env.start(pairs=1)
        counts = [41, 45, 52, 60]
        for number, count in enumerate(counts):
            self.inject(*target, sector=2 + number * 7, codeword=(number + 1) % 4, count=count)
        lbas = []
        for number in range(len(counts)):
            lbas += [env.build.lba(*target, 2 + number * 7), env.build.lba(*target, 3 + number * 7)]
        command = await env.read(lbas)
        env.expect_status(command, ST_UNRECOVERED_READ)
        self.expect_bitmap(command, 0b01010101)
        await env.finish()


@pyuvm.test()
class ReadRetryLadder(MediaTest):
    async def body(self):
        env = self.env
        target = (0, env.build.dies - 1, 22)
        suite_media(env)
        vendor = env.functional_vendor()
        vendor.update({REG_RETRY_LEVELS: 2, REG_RETRY_OFFSET: 0x10, REG_RETRY_OFFSET + 4: 0x24})
        await env.start(pairs=1, vendor=vendor)
        # nominal read and first retry fail, the second retry offset decodes
        self.inject(*target, sector=9, codeword=1, count=55)
        self.inject(*target, sector=9, codeword=1, count=12, offset=0x24)
        self.inject(*target, sector=30, codeword=2, count=70)
        die = env.nand.die(*target[:2])

        command = await env.read([env.build.lba(*target, 9), env.build.lba(*target, 10)])
        env.expect_status(command, ST_SUCCESS)
        offsets = [offset for channel, lun, offset, _ in env.scoreboard.features if (channel, lun) == target[:2]]
        if [offset for offset in offsets if offset] != [0x10, 0x24] or offsets[-1] != 0 or die.read_offset != 0:
            env.fail(f"read offsets set on the die: {offsets}, expected 0x10 and 0x24 in turn, then back to 0")

        command = await env.read([env.build.lba(*target, 30)])
        env.expect_status(command, ST_UNRECOVERED_READ)
        if die.read_offset != 0:
            env.fail(f"die left at read offset 0x{die.read_offset:x} after the ladder")
        await env.finish()


@pyuvm.test()
class ErasedSectorBelowWritePointer(MediaTest):
    async def body(self):
        env = self.env
        target = (env.build.channels - 1, 0, 23)
        suite_media(env)
        await env.start(pairs=1)
        command = await env.read([env.build.lba(*target, 16), env.build.lba(*target, 17)])
        env.expect_status(command, ST_UNRECOVERED_READ)
        self.expect_bitmap(command, 0b10)
        await env.finish()
