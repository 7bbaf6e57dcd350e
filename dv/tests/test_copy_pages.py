import pyuvm

from tb.config import (PAGES_PER_WORDLINE, REG_POLL_DELAY_READ, REG_RETRY_LEVELS, REG_RETRY_OFFSET, SECTORS_PER_PAGE,
                       SECTORS_PER_WORDLINE, ST_COPY_SOURCE_FAILED, ST_SUCCESS, ST_UNWRITTEN)
from tb.env import SmTest
from tb.ticker import cycle_now
from test_copy_paths import CopyPathTest

WL = SECTORS_PER_WORDLINE
ARRAY_READ_CYCLES = 1725
SOURCE = (0, 0, 40)
SOURCE_WORDLINES = 8
DESTINATION_CHUNK = 42

# A copy's destination runs cover whole word lines, so the largest copy of
# whole pages that can pass in one command is five word lines (60 sectors).
SECTORS = 5 * WL


@pyuvm.test()
class CopyReadsEachPageOnce(SmTest):
    """A read and a copy of the same 15 whole pages on one die, timed, with the die reads counted."""

    watchdog_cycles = 3_000_000

    def page_keys(self, sectors):
        keys = []
        for sector in sectors:
            wordline, index = divmod(sector, WL)
            page = wordline * PAGES_PER_WORDLINE + index // SECTORS_PER_PAGE
            key = (SOURCE[0], SOURCE[1], SOURCE[2] // 2, SOURCE[2] % 2, page)
            if key not in keys:
                keys.append(key)
        return keys

    def reads_per_page(self, keys, start, end):
        page_reads = self.env.scoreboard.page_reads
        return [len([cycle for cycle in page_reads.get(key, ()) if start <= cycle <= end]) for key in keys]

    async def measure(self, issue):
        env = self.env
        await env.quiesce()
        await env.wait_nand_idle()
        start = cycle_now()
        command = await issue()
        env.expect_status(command, ST_SUCCESS)
        return command, start, cycle_now()

    async def body(self):
        env = self.env
        build = env.build
        env.preload([(*SOURCE, SOURCE_WORDLINES)])
        await env.start(pairs=1)
        env.nand.set_timing(read=ARRAY_READ_CYCLES)
        env.nand.set_pacing("onfi800")
        await env.regs.write(REG_POLL_DELAY_READ, ARRAY_READ_CYCLES)

        sectors = list(range(SECTORS))
        keys = self.page_keys(sectors)
        sources = [build.lba(*SOURCE, sector) for sector in sectors]
        destination = (1 % build.channels, 0, DESTINATION_CHUNK)
        destinations = env.lbas(*destination, 0, SECTORS)

        read, read_start, read_end = await self.measure(lambda: env.read(sources))
        copy, copy_start, copy_end = await self.measure(lambda: env.copy(sources, destinations))
        read_counts = self.reads_per_page(keys, read_start, read_end)
        copy_counts = self.reads_per_page(keys, copy_start, copy_end)
        env.log.info("read of %d sectors in %d pages: %d die reads, %d cycles", SECTORS, len(keys),
                     sum(read_counts), read_end - read_start)
        env.log.info("copy of the same sectors: %d die reads, %d cycles", sum(copy_counts), copy_end - copy_start)

        # DESTINATIONS HOLD THE SOURCES
        check = await env.read(destinations, predict=False)
        for index in range(SECTORS):
            if check.data.sector(index) != env.model.image.sector_data(*SOURCE, index):
                env.fail(f"destination {index} does not hold source sector {index}")

        # ONE ARRAY READ A PAGE
        for name, counts in (("read", read_counts), ("copy", copy_counts)):
            for key, count in zip(keys, counts):
                if count != 1:
                    env.fail(f"the {name} read page {key[4]} of the source {count} times, the limit is one")
        await env.finish()


@pyuvm.test()
class CopyPageAcrossTwoChunks(CopyPathTest):
    """Source pages whose sectors go to two destination chunks, once clean and once with two of them lost."""

    async def body(self):
        env = self.env
        build = env.build
        vendor = env.functional_vendor()
        vendor.update({REG_RETRY_LEVELS: 1, REG_RETRY_OFFSET: 0x18})
        env.preload([(*SOURCE, SOURCE_WORDLINES)])
        await env.start(vendor=vendor)
        other = 1 % build.channels

        # Entry i copies sector i + 2, so entries 10 to 13 share page 4 and
        # the word line of entry 11 ends in one chunk and that of entry 12
        # starts in another.
        def plan(first):
            sectors = [first + 2 + index for index in range(2 * WL)]
            sources = [build.lba(*SOURCE, sector) for sector in sectors]
            destinations = env.lbas(other, 0, 50, 0, WL) + env.lbas(other, 0, 51, 0, WL)
            return sectors, sources, destinations

        sectors, sources, destinations = plan(0)
        expected = [env.model.image.sector_data(*SOURCE, sector) for sector in sectors]
        command = await self.copy(sources, destinations, datas=expected)
        self.expect(command, ST_SUCCESS, 0)
        await self.read_back(destinations, expected)

        # SECTORS OF ENTRIES 11 AND 12 FAIL AT EVERY OFFSET
        sectors, sources, destinations = plan(2 * WL)
        destinations = env.lbas(other, 0, 52, 0, WL) + env.lbas(other, 0, 53, 0, WL)
        for sector in (sectors[11], sectors[12]):
            self.inject(*SOURCE, sector=sector, codeword=1, count=60)
            self.inject(*SOURCE, sector=sector, codeword=1, count=60, offset=0x18)
        command = await self.copy(sources, destinations)
        self.expect(command, ST_COPY_SOURCE_FAILED, (1 << (2 * WL)) - 1)
        for chunk in (52, 53):
            read = await env.read(env.lbas(other, 0, chunk, 0, 1), predict=False)
            env.expect_status(read, ST_UNWRITTEN)
        await env.finish(reusable=False)
