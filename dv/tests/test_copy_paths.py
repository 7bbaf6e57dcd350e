import random

import pyuvm

from tb import bch
from tb.config import (OPC_VECTOR_COPY, OPC_VECTOR_WRITE, PAGES_PER_WORDLINE, REG_RETRY_LEVELS, REG_RETRY_OFFSET,
                       SECTOR_BYTES, SECTORS_PER_PAGE, SECTORS_PER_WORDLINE, ST_SUCCESS, ST_UNWRITTEN)
from tb.env import SmTest
from tb.nvme import Command

WL = SECTORS_PER_WORDLINE
ST_COPY_SOURCE_FAILED = 0x2F3


class CopyPathTest(SmTest):
    """Copies checked against the data written to their sources.

    A copy that must succeed is given to the reference model as a write of
    the source payloads to the destinations, which lets the die models check
    its programs. Failing copies are not predicted, and their destinations
    lie in chunks that no predicted command touches.
    """

    watchdog_cycles = 3_000_000

    async def copy(self, sources, destinations, sqid=1, datas=None):
        env = self.env
        count = len(sources)
        dwords = {1: 1, 12: count - 1}
        if count == 1:
            dwords.update({10: sources[0] & 0xFFFFFFFF, 11: sources[0] >> 32,
                           14: destinations[0] & 0xFFFFFFFF, 15: destinations[0] >> 32})
        else:
            source_list = env.lba_list(sources)
            dest_list = env.lba_list(destinations)
            dwords.update({10: source_list & 0xFFFFFFFF, 11: source_list >> 32,
                           14: dest_list & 0xFFFFFFFF, 15: dest_list >> 32})
        command = Command(sqid, OPC_VECTOR_COPY, dwords)
        command.entries = count
        command.lbas = list(sources)
        command.note = "copy"
        if datas is not None:
            def prepare(_command):
                command.expect = env.model.predict(OPC_VECTOR_WRITE, destinations, datas)
            command.prepare = prepare
        await env.host.submit(command)
        await command.done.wait()
        return command

    async def read_back(self, lbas, expected):
        env = self.env
        command = await env.read(lbas, predict=False)
        if command.completion.bitmap:
            env.fail(f"{command}: bitmap 0x{command.completion.bitmap:016x} reading copy destinations")
        for index, data in enumerate(expected):
            seen = command.data.read(index * SECTOR_BYTES, SECTOR_BYTES)
            if bytes(seen) != bytes(data):
                env.fail(f"copy destination entry {index} does not hold its source's data")

    def inject(self, channel, lun, chunk, sector, codeword, count, offset=None):
        wordline, index = divmod(sector, WL)
        page = wordline * PAGES_PER_WORDLINE + index // SECTORS_PER_PAGE
        positions = random.Random(f"{chunk}-{sector}-{codeword}-{offset}").sample(range(bch.CODEWORD_BITS), count)
        self.env.nand.die(channel, lun).set_bit_errors(chunk // 2, chunk % 2, page,
                                                       (sector % SECTORS_PER_PAGE) * 4 + codeword, positions, offset)

    def expect(self, command, status, bitmap):
        env = self.env
        if command.completion.status != status or command.completion.bitmap != bitmap:
            env.fail(f"{command}: status 0x{command.completion.status:03x} bitmap 0x{command.completion.bitmap:016x}, "
                     f"expected 0x{status:03x} and 0x{bitmap:016x}")


@pyuvm.test()
class CopyFromNandAndBuffer(CopyPathTest):
    async def body(self):
        env = self.env
        build = env.build
        await env.start()
        source = (0, 0, 40)
        payload = env.payload(4 * WL, "source")
        command = await env.write(env.lbas(*source, 0, 4 * WL), payload)
        env.expect_status(command, ST_SUCCESS)

        # WORD LINE 0 IS SAFE IN NAND, WORD LINE 3 IS ONLY IN THE BUFFER
        dest = (1 % build.channels, 0, 41)
        sources = env.lbas(*source, 0, WL) + env.lbas(*source, 3 * WL, WL)
        expected = payload[:WL] + payload[3 * WL:]
        command = await self.copy(sources, env.lbas(*dest, 0, 2 * WL), datas=expected)
        self.expect(command, ST_SUCCESS, 0)
        await self.read_back(env.lbas(*dest, 0, 2 * WL), expected)

        # WITHIN ONE DIE, IN REVERSE ORDER
        same = (0, 0, 42)
        sources = list(reversed(env.lbas(*source, WL, WL)))
        expected = list(reversed(payload[WL:2 * WL]))
        command = await self.copy(sources, env.lbas(*same, 0, WL), datas=expected)
        self.expect(command, ST_SUCCESS, 0)
        await self.read_back(env.lbas(*same, 0, WL), expected)
        await env.finish()


@pyuvm.test()
class CopySourceUnwritten(CopyPathTest):
    async def body(self):
        env = self.env
        build = env.build
        await env.start()
        source = (0, 0, 44)
        payload = env.payload(4 * WL, "source")
        command = await env.write(env.lbas(*source, 0, 4 * WL), payload)
        env.expect_status(command, ST_SUCCESS)

        # ENTRY 5 READS AT WP, SO ITS WORD LINE IS DROPPED
        dest = (1 % build.channels, 0, 45)
        sources = env.lbas(*source, 0, WL)
        sources[5] = build.lba(*source, 4 * WL)
        command = await self.copy(sources, env.lbas(*dest, 0, WL))
        self.expect(command, ST_COPY_SOURCE_FAILED, (1 << WL) - 1)
        command = await env.read(env.lbas(*dest, 0, 1), predict=False)
        env.expect_status(command, ST_UNWRITTEN)

        # A FAILED DESTINATION CHECK, ONE ENTRY, FROM THE BUFFER
        command = await self.copy([build.lba(*source, 3 * WL)], [build.lba(*dest, 5)])
        self.expect(command, 0x2F0, 1)
        await env.finish(reusable=False)


@pyuvm.test()
class CopySourceUncorrectable(CopyPathTest):
    async def body(self):
        env = self.env
        build = env.build
        vendor = env.functional_vendor()
        vendor.update({REG_RETRY_LEVELS: 1, REG_RETRY_OFFSET: 0x18})
        await env.start(vendor=vendor)
        source = (0, 0, 46)
        payload = env.payload(4 * WL, "source")
        command = await env.write(env.lbas(*source, 0, 4 * WL), payload)
        env.expect_status(command, ST_SUCCESS)

        # SECTOR 5 FAILS AT EVERY OFFSET, SECTOR 7 DECODES ON THE RETRY
        self.inject(*source, sector=5, codeword=2, count=60)
        self.inject(*source, sector=5, codeword=2, count=60, offset=0x18)
        self.inject(*source, sector=7, codeword=1, count=50)
        self.inject(*source, sector=7, codeword=1, count=9, offset=0x18)
        dest = (1 % build.channels, 0, 47)
        command = await self.copy(env.lbas(*source, 0, WL), env.lbas(*dest, 0, WL))
        self.expect(command, ST_COPY_SOURCE_FAILED, (1 << WL) - 1)
        command = await env.read(env.lbas(*dest, 0, 1), predict=False)
        env.expect_status(command, ST_UNWRITTEN)

        # THE RETRIED SOURCE ALONE, WITH A BUFFERED ONE TO MAKE A WORD LINE
        other = (1 % build.channels, 0, 48)
        sectors = [sector for sector in range(WL) if sector != 5] + [3 * WL]
        expected = [payload[sector] for sector in sectors]
        command = await self.copy([build.lba(*source, sector) for sector in sectors], env.lbas(*other, 0, WL),
                                  datas=expected)
        self.expect(command, ST_SUCCESS, 0)
        await self.read_back(env.lbas(*other, 0, WL), expected)
        await env.finish(reusable=False)
