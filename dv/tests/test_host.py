import pyuvm
from cocotb.triggers import Timer

from tb.axi import RESP_DECERR, RESP_SLVERR
from tb.config import CLOCK_PERIOD_PS, HOST_PAGE, REG_CSTS, SECTORS_PER_WORDLINE, ST_DATA_XFER_ERROR, ST_SUCCESS
from tb.env import SmTest
from tb.ticker import cycle_now

WL = SECTORS_PER_WORDLINE


async def cycles(count):
    await Timer(count * CLOCK_PERIOD_PS, unit="ps")


class HostTest(SmTest):
    watchdog_cycles = 3_000_000

    def expect_bitmap(self, command, bitmap):
        seen = command.completion.bitmap
        if seen != bitmap:
            self.env.fail(f"{command}: bitmap 0x{seen:016x}, expected 0x{bitmap:016x}")

    def unwritten_lba(self, number):
        build = self.env.build
        return build.lba(number % build.channels, (number // build.channels) % build.dies, 10 + number % 40, 0)

    def fetched_slots(self, qid, since=0):
        slots = set()
        for cycle, sqid, first, count, burst in self.env.host.fetch_log[since:]:
            if sqid == qid:
                slots.update(range(first, first + count))
        return slots


def spread_lbas(env, chunk, runs, start=0):
    """Word-line runs on different units, so their programs overlap."""
    build = env.build
    units = [(channel, lun) for lun in range(build.dies) for channel in range(build.channels)][:runs]
    lbas = []
    for channel, lun in units:
        lbas += env.lbas(channel, lun, chunk, start, WL)
    return lbas


@pyuvm.test()
class PrpListsAcrossPages(HostTest):
    async def body(self):
        env = self.env
        await env.start(pairs=2)

        # 60 SECTORS: OFFSET DATA, A LIST THAT CROSSES INTO A SECOND PAGE
        lbas = spread_lbas(env, 50, 5)
        command = await env.write(lbas, env.payload(len(lbas)), offset=0x200, list_offset=HOST_PAGE - 80)
        env.expect_status(command, ST_SUCCESS)
        if len(command.data.list_pages) != 2:
            env.fail("test setup: the PRP list should span two pages")
        command = await env.read(lbas, offset=0x44, list_offset=HOST_PAGE - 8 * 3)
        self.expect_bitmap(command, 0)

        # ONE AND TWO PAGES WITHOUT A LIST
        command = await env.read(lbas[7:8], offset=0)
        self.expect_bitmap(command, 0)
        command = await env.read(lbas[8:9], offset=0x7FC)
        self.expect_bitmap(command, 0)
        command = await env.read(lbas[20:22], offset=0x10, contiguous=True)
        self.expect_bitmap(command, 0)

        # 64 ENTRIES, THE LIST STARTING NEAR THE END OF ITS PAGE
        command = await env.read(lbas + lbas[:4], offset=0x800, list_offset=HOST_PAGE - 8 * 40)
        self.expect_bitmap(command, 0)
        await env.finish()


@pyuvm.test()
class HostTransferErrors(HostTest):
    async def body(self):
        env = self.env
        host = env.host
        axi = env.host_axi
        await env.start(pairs=2)
        lbas = spread_lbas(env, 52, 5)
        command = await env.write(lbas, env.payload(len(lbas)))
        env.expect_status(command, ST_SUCCESS)

        # SLVERR ON THE SECOND PAGE OF A PRP LIST
        read = await env.read(lbas, list_offset=HOST_PAGE - 64, ring=False, wait=False, list_error=True)
        second = read.data.list_pages[1]
        axi.add_error(second, second + HOST_PAGE, RESP_SLVERR)
        await host.ring(1)
        await read.done.wait()
        env.expect_status(read, ST_DATA_XFER_ERROR)
        self.expect_bitmap(read, (1 << len(lbas)) - 1)
        axi.clear_errors()

        # DECERR ON AN LBA LIST
        address = env.lba_list(lbas[10:16])
        axi.add_error(address, address + 48, RESP_DECERR)
        read = await env.read(lbas[10:16], list_address=address, list_error=True)
        env.expect_status(read, ST_DATA_XFER_ERROR)
        self.expect_bitmap(read, (1 << 6) - 1)
        axi.clear_errors()

        # SLVERR ON WRITE DATA HALFWAY THROUGH THE SECOND WORD LINE OF A CHUNK
        target = (env.build.channels - 1, 0, 53)
        write_lbas = env.lbas(*target, 0, 2 * WL) + spread_lbas(env, 54, 1)
        write = await env.write(write_lbas, env.payload(len(write_lbas)), ring=False, wait=False,
                                write_data_errors={WL + 5})
        address, length = write.data.segments[WL + 5]
        axi.add_error(address + 1024, address + 2048, RESP_SLVERR)
        await host.ring(1)
        await write.done.wait()
        axi.clear_errors()
        await env.check_chunks([env.index(*target)])
        chunk = env.model.chunk(env.index(*target))
        command = await env.write(env.lbas(*target, chunk.wp, WL), env.payload(WL))
        env.expect_status(command, ST_SUCCESS)

        # DECERR ON READ DATA TO THE HOST
        read = await env.read(lbas[:2 * WL], ring=False, wait=False, read_data_errors={3})
        address, length = read.data.segments[3]
        axi.add_error(address + 16, address + 32, RESP_DECERR)
        await host.ring(1)
        await read.done.wait()
        axi.clear_errors()
        command = await env.read(lbas[:2 * WL])
        self.expect_bitmap(command, 0)

        # SLVERR ON AN SQE FETCH IS FATAL
        lost = await env.read([self.unwritten_lba(1)], sqid=2, ring=False, wait=False, predict=False)
        sq = host.sqs[2]
        slot = (sq.tail - 1) % sq.size
        axi.add_error(sq.base + 64 * slot, sq.base + 64 * slot + 64, RESP_SLVERR)
        await host.ring(2)
        start = cycle_now()
        while not (await env.regs.read(REG_CSTS)) & 2:
            if cycle_now() - start > 20000:
                env.fail("CSTS.CFS not set after an SQE fetch error")
            await cycles(200)
        host.outstanding.pop((2, lost.cid), None)
        await env.finish(chan_busy=False, reusable=False)


@pyuvm.test()
class WriteDataErrorInsideBurst(HostTest):
    """An error on one beat inside a data read fails its entry, with the beats before it already taken."""

    async def body(self):
        env = self.env
        axi = env.host_axi
        await env.start(pairs=1)
        target = (0, 0, 55)
        lbas = env.lbas(*target, 0, 2 * WL)
        failed = WL + 2
        write = await env.write(lbas, env.payload(len(lbas)), ring=False, wait=False, write_data_errors={failed})
        address, length = write.data.segments[failed]
        # the eighth beat of the fifth 256-byte read of the entry
        beat = ((address + 1024) & ~0xFF) + 16 * 7
        if not address <= beat < address + length:
            env.fail(f"test setup: beat 0x{beat:x} outside entry {failed} at 0x{address:x}")
        axi.add_error(beat, beat + 16, RESP_SLVERR)
        await env.host.ring(1)
        await write.done.wait()
        axi.clear_errors()
        await env.check_chunks([env.index(*target)])

        wp = env.model.chunk(env.index(*target)).wp
        command = await env.write(env.lbas(*target, wp, WL), env.payload(WL))
        env.expect_status(command, ST_SUCCESS)
        command = await env.read(env.lbas(*target, 0, wp + WL))
        self.expect_bitmap(command, 0)
        await env.finish()


class ResetMidTrafficBase(HostTest):
    power_cut = False
    tear_mode = "erased"
    chunk_base = 55

    async def body(self):
        env = self.env
        build = env.build
        await env.start(pairs=4)
        for die in env.nand.all_dies():
            die.tear_mode = self.tear_mode
        targets = [(channel % build.channels, channel % build.dies, self.chunk_base + channel)
                   for channel in range(6)]

        # SOME WORD LINES DONE BEFORE THE RESET
        for target in targets[:3]:
            command = await env.write(env.lbas(*target, 0, WL), env.payload(WL), sqid=1)
            env.expect_status(command, ST_SUCCESS)

        # TRAFFIC IN FLIGHT
        pending = []
        for number, target in enumerate(targets):
            start = env.model.chunk(env.index(*target)).rp
            pending.append(await env.write(env.lbas(*target, start, 2 * WL), env.payload(2 * WL),
                                           sqid=1 + number % 4, wait=False))
            pending.append(await env.read(env.lbas(*target, 0, 4), sqid=1 + number % 4, wait=False))
        programs = len(env.scoreboard.programs)
        while len(env.scoreboard.programs) < programs + 2:
            await cycles(500)
        await cycles(60)
        await env.regs.master.wait()

        # RESET, THEN THE SCAN REBUILDS THE TABLE FROM THE MEDIA
        await env.reset(power_cut=self.power_cut, clear_port=False)
        await env.bring_up(pairs=2)
        indices = [env.index(*target) for target in targets]
        await env.check_chunks(indices)
        # first sector, one in the middle and the last word line below WP
        lbas = []
        for target, index in zip(targets, indices):
            wp = env.model.chunk(index).wp
            if wp:
                sectors = sorted({0, wp // 2} | set(range(max(0, wp - WL), wp)))
                lbas += [env.build.lba(*target, sector) for sector in sectors]
        for position in range(0, len(lbas), 64):
            await env.read(lbas[position:position + 64])
        await env.finish()


@pyuvm.test()
class ResetMidTraffic(ResetMidTrafficBase):
    pass
