import random
import struct

import pyuvm
from cocotb.triggers import Timer

from tb import bch
from tb.config import (CHUNK_OFFLINE, CHUNK_STATE_NAMES, CLOCK_PERIOD_PS, LID_CHUNK_INFO, PAGES_PER_WORDLINE,
                       REG_RETRY_LEVELS, REG_RETRY_OFFSET, REG_TIMEOUT_ERASE, REG_TIMEOUT_PROG, REG_TIMEOUT_READ,
                       SECTORS_PER_PAGE, SECTORS_PER_WORDLINE, ST_OFFLINE_CHUNK, ST_SUCCESS, ST_UNRECOVERED_READ,
                       ST_UNWRITTEN, ST_WRITE_FAULT, status_name)
from tb.env import SmTest

WL = SECTORS_PER_WORDLINE
IMAGE_CHUNK = 30
IMAGE_WORDLINES = 4
TIMEOUT = 20_000
HELD_DATA_CYCLES = 120_000


async def cycles(count):
    await Timer(count * CLOCK_PERIOD_PS, unit="ps")


def page_of(sector):
    wordline, index = divmod(sector, WL)
    return wordline * PAGES_PER_WORDLINE + index // SECTORS_PER_PAGE, sector % SECTORS_PER_PAGE


def suite_media(env):
    # Chunk 30 holds four word lines on every unit, for the reads that
    # spread over all of them. The scan of the first test reads it.
    build = env.build
    env.preload([(channel, lun, IMAGE_CHUNK, IMAGE_WORDLINES)
                 for channel in range(build.channels) for lun in range(build.dies)])


class FailPathTest(SmTest):
    watchdog_cycles = 3_000_000

    def expect_bitmap(self, command, bitmap):
        seen = command.completion.bitmap
        if seen != bitmap:
            self.env.fail(f"{command}: bitmap 0x{seen:016x}, expected 0x{bitmap:016x}")

    def expect(self, command, status, bitmap):
        self.env.expect_status(command, status)
        self.expect_bitmap(command, bitmap)

    def inject(self, channel, lun, chunk, sector, codeword, count, offset=None, seed=0):
        die = self.env.nand.die(channel, lun)
        page, slot = page_of(sector)
        positions = random.Random(f"{seed}-{chunk}-{sector}-{codeword}-{offset}").sample(range(bch.CODEWORD_BITS),
                                                                                           count)
        die.set_bit_errors(chunk // 2, chunk % 2, page, slot * 4 + codeword, positions, offset)

    async def expect_chunk(self, index, state, wp):
        """The log's own view of one chunk, besides the model's check."""
        env = self.env
        command, data = await env.host.get_log(LID_CHUNK_INFO, 32 * index, 32)
        if command.status:
            env.fail(f"chunk log read of chunk {index} failed with {status_name(command.status)}")
        start, _, pointer = struct.unpack_from("<QQQ", data, 8)
        if (data[0], pointer - start) != (state, wp):
            env.fail(f"chunk {index}: the log reports {CHUNK_STATE_NAMES.get(data[0], hex(data[0]))} with WP "
                     f"{pointer - start}, expected {CHUNK_STATE_NAMES[state]} with WP {wp}")
        env.scoreboard.check_descriptor(index, data)

    def hold_data(self, command, entries, delay=HELD_DATA_CYCLES):
        """Keep the first 256 bytes of each listed entry's data away for `delay` cycles."""
        axi = self.env.host_axi
        axi.reorder = True
        for entry in entries:
            address, _ = command.data.segments[entry]
            axi.add_delay(address, address + 256, delay)


@pyuvm.test()
class RetriesExhaustedOneOfSixtyFour(FailPathTest):
    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        vendor = env.functional_vendor()
        vendor.update({REG_RETRY_LEVELS: 3, REG_RETRY_OFFSET: 0x10, REG_RETRY_OFFSET + 4: 0x20,
                       REG_RETRY_OFFSET + 8: 0x30})
        await env.start(pairs=2, vendor=vendor)

        # TWO SECTORS ON EVERY UNIT, IN ONE COMMAND OF 64
        rng = random.Random(env.seed)
        units = [(channel, lun) for lun in range(build.dies) for channel in range(build.channels)]
        targets = []
        while len(targets) < 64:
            for channel, lun in units:
                for sector in rng.sample(range(IMAGE_WORDLINES * WL), 2):
                    targets.append((channel, lun, sector))
        targets = targets[:64]
        rng.shuffle(targets)
        flagged = 41
        recovered = next(number for number in range(64) if targets[number][:2] != targets[flagged][:2])
        plain = next(number for number in range(64) if targets[number][:2] not in
                     (targets[flagged][:2], targets[recovered][:2]))

        # One codeword stays bad at every offset, another decodes only at
        # the second retry offset, and a third needs no retry.
        channel, lun, sector = targets[flagged]
        self.inject(channel, lun, IMAGE_CHUNK, sector, codeword=2, count=64)
        channel, lun, sector = targets[recovered]
        self.inject(channel, lun, IMAGE_CHUNK, sector, codeword=1, count=58)
        self.inject(channel, lun, IMAGE_CHUNK, sector, codeword=1, count=30, offset=0x20)
        channel, lun, sector = targets[plain]
        self.inject(channel, lun, IMAGE_CHUNK, sector, codeword=0, count=40)

        command = await env.read([build.lba(channel, lun, IMAGE_CHUNK, sector) for channel, lun, sector in targets])
        self.expect(command, ST_UNRECOVERED_READ, 1 << flagged)
        if env.scoreboard.checked_reads < 63:
            env.fail(f"only {env.scoreboard.checked_reads} entries were compared with the written data")

        # THE LADDER RAN ON THE FLAGGED DIE AND LEFT IT AT THE NOMINAL OFFSET
        channel, lun, _ = targets[flagged]
        offsets = [offset for group, pu, offset, _ in env.scoreboard.features if (group, pu) == (channel, lun)]
        if [offset for offset in offsets if offset] != [0x10, 0x20, 0x30] or offsets[-1] != 0:
            env.fail(f"read offsets set on die {channel}.{lun}: {offsets}, expected 0x10, 0x20, 0x30, then 0")
        for die in env.nand.all_dies():
            if die.read_offset:
                env.fail(f"{die.name} left at read offset 0x{die.read_offset:x}")

        # THE SAME COMMAND AGAIN FLAGS THE SAME ENTRY
        command = await env.read([build.lba(channel, lun, IMAGE_CHUNK, sector) for channel, lun, sector in targets])
        self.expect(command, ST_UNRECOVERED_READ, 1 << flagged)
        await env.finish()


@pyuvm.test()
class ProgramFailureReadsInFlight(FailPathTest):
    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        await env.start(pairs=4)
        target = (2 % build.channels, 1 % build.dies, 51)
        index = env.index(*target)
        die = env.nand.die(*target[:2])

        # FOUR WORD LINES, THE LAST THREE UNSAFE IN THE BUFFER
        command = await env.write(env.lbas(*target, 0, 4 * WL), env.payload(4 * WL, "base"))
        self.expect(command, ST_SUCCESS, 0)

        # SLOW BUFFER READS, THEN WORD LINE 5 FAILS UNDER THEM
        env.dram_axi.set_latency(read=(80, 240))
        env.host_axi.set_latency(write=(60, 160))
        die.program_failures.add((target[2] // 2, target[2] % 2, 5))
        write = await env.write(env.lbas(*target, 4 * WL, 3 * WL), env.payload(3 * WL, "failing"), sqid=1,
                                wait=False)
        rng = random.Random(env.seed + 5)
        reads = []
        others = []

        async def read_some(sqid):
            sectors = rng.sample(range(WL, 4 * WL), 10) + [rng.randrange(4 * WL, 5 * WL),
                                                           rng.randrange(5 * WL, 7 * WL)]
            reads.append(await env.read([build.lba(*target, sector) for sector in sectors], sqid=sqid,
                                        wait=False))

        while not write.done.is_set():
            await read_some(2 + len(reads) % 2)
            await cycles(2000)
        for number in range(3):
            # Writes elsewhere take the slots that the failure freed.
            other = ((target[0] + 1 + number) % build.channels, 0, 52)
            start = env.model.chunk(env.index(*other)).rp
            others.append(await env.write(env.lbas(*other, start, WL), env.payload(WL, "reuse"), sqid=4,
                                          wait=False))
            await read_some(2 + len(reads) % 2)
            await cycles(300)
        await env.host.wait_all(reads + others)
        self.expect(write, ST_WRITE_FAULT, ((1 << (2 * WL)) - 1) << WL)
        for command in others:
            self.expect(command, ST_SUCCESS, 0)
        for command in reads:
            # the last entry lies on the failed word line
            if not command.completion.bitmap >> 11 & 1:
                env.fail(f"{command}: a read of the failed word line returned data")
        env.dram_axi.set_latency(read=(4, 4))
        env.host_axi.set_latency(write=(2, 2))

        # THE OFFLINE CHUNK KEEPS EVERYTHING BELOW ITS FINAL WP
        await self.expect_chunk(index, CHUNK_OFFLINE, 5 * WL)
        command = await env.read(env.lbas(*target, 0, 5 * WL))
        self.expect(command, ST_SUCCESS, 0)
        command = await env.read(env.lbas(*target, 5 * WL, 2 * WL))
        self.expect(command, ST_UNWRITTEN, (1 << (2 * WL)) - 1)
        command = await env.write(env.lbas(*target, 5 * WL, WL), env.payload(WL))
        self.expect(command, ST_OFFLINE_CHUNK, (1 << WL) - 1)
        await env.finish()


@pyuvm.test()
class RetryRestoreTimeout(FailPathTest):
    """Two dies time out while a retry sets the read offset back, one after a pass that decoded."""

    # Three times the longest other test of the suite (about 394,000 cycles)
    watchdog_cycles = 1_200_000

    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        vendor = env.functional_vendor()
        # The record op of each stuck die polls it until the program limit,
        # one die after the other, so every limit is kept short.
        vendor.update({REG_RETRY_LEVELS: 2, REG_RETRY_OFFSET: 0x10, REG_RETRY_OFFSET + 4: 0x20,
                       REG_TIMEOUT_READ: TIMEOUT, REG_TIMEOUT_PROG: TIMEOUT, REG_TIMEOUT_ERASE: TIMEOUT})
        await env.start(pairs=2, vendor=vendor)
        recovered = (0, 0)
        lost = (build.channels - 1, build.dies - 1)
        healthy = (1, 0)

        # SECTOR 5 DECODES AT THE FIRST OFFSET, SECTOR 9 AT NONE
        self.inject(*recovered, IMAGE_CHUNK, 5, codeword=1, count=60)
        self.inject(*recovered, IMAGE_CHUNK, 5, codeword=1, count=10, offset=0x10)
        self.inject(*lost, IMAGE_CHUNK, 9, codeword=3, count=62)
        triggers = [env.nand.die(*address).stick("feature", match=lambda offset: offset == 0)
                    for address in (recovered, lost)]
        lbas = (env.lbas(*recovered, IMAGE_CHUNK, 4, 4) + env.lbas(*lost, IMAGE_CHUNK, 8, 4)
                + env.lbas(*healthy, IMAGE_CHUNK, 0, 4))
        # A fresh start sets every die's offset to 0 after rst_n, so only the
        # offsets set since the read count.
        first = len(env.scoreboard.features)
        command = await env.read(lbas)
        for trigger in triggers:
            if not trigger.fired:
                env.fail("the command ended before both dies were stuck in the offset restore")
        self.expect(command, ST_UNRECOVERED_READ, 1 << 5)
        for address in (recovered, lost):
            offsets = [offset for group, pu, offset, _ in env.scoreboard.features[first:]
                       if (group, pu) == address]
            if offsets != [0x10, 0]:
                env.fail(f"read offsets set on die {address[0]}.{address[1]}: {offsets}, expected 0x10, then 0")

        # NO SECOND COMPLETION, AND BOTH DIES ARE OFFLINE
        await cycles(5000)
        for address in (recovered, lost):
            env.model.die_timeout(address[0] * build.dies + address[1])
        await env.check_chunks([env.index(*address, IMAGE_CHUNK) for address in (recovered, lost, healthy)])
        for address in (recovered, lost):
            await self.expect_chunk(env.index(*address, IMAGE_CHUNK), CHUNK_OFFLINE, IMAGE_WORDLINES * WL)
        command = await env.read(env.lbas(*lost, IMAGE_CHUNK, 0, 2) + env.lbas(*healthy, IMAGE_CHUNK, 4, 2))
        self.expect(command, ST_UNRECOVERED_READ, 0b11)
        command = await env.write(env.lbas(*recovered, IMAGE_CHUNK, IMAGE_WORDLINES * WL, WL), env.payload(WL))
        self.expect(command, ST_OFFLINE_CHUNK, (1 << WL) - 1)

        # BOTH RECORD OPS TIME OUT AND THE BUSES GO QUIET
        await env.wait_nand_idle(limit=3 * TIMEOUT)
        await env.finish(reusable=False)
