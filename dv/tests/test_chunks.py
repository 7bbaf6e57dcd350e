import pyuvm

from tb.config import (CHUNK_CLOSED, CHUNK_OPEN, SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE, ST_INVALID_RESET,
                       ST_OFFLINE_CHUNK, ST_SUCCESS, ST_UNWRITTEN, ST_WRITE_NEXT_UNIT)
from tb.env import SmTest

WL = SECTORS_PER_WORDLINE


def suite_media(env):
    # One image and one bad block serve every test of the suite, so a single
    # scan at the first test is enough.
    build = env.build
    env.preload([(0, 0, 60, 64), (0, 0, 61, 20)]
                + [(2 % build.channels, 0, 40 + number, 63) for number in range(5)])
    env.add_bad_blocks([(build.channels // 2, build.dies - 1, 10)])


class ChunkTest(SmTest):
    watchdog_cycles = 3_000_000

    def expect_bitmap(self, command, bitmap):
        seen = command.completion.bitmap
        if seen != bitmap:
            self.env.fail(f"{command}: bitmap 0x{seen:016x}, expected 0x{bitmap:016x}")

    def expect_state(self, index, state):
        chunk = self.env.model.chunk(index)
        if chunk.state != state:
            self.env.fail(f"model has {chunk.describe()}, the test expects state {state}")


@pyuvm.test()
class ClosedChunkRefusesWrites(ChunkTest):
    async def body(self):
        env = self.env
        suite_media(env)
        await env.start(pairs=1)
        closed = env.index(0, 0, 60)
        opened = env.index(0, 0, 61)
        self.expect_state(closed, CHUNK_CLOSED)
        self.expect_state(opened, CHUNK_OPEN)
        await env.check_chunks([closed, opened])
        command = await env.write(env.lbas(0, 0, 60, 0, WL), env.payload(WL))
        env.expect_status(command, ST_WRITE_NEXT_UNIT)
        command = await env.write(env.lbas(0, 0, 61, 20 * WL, WL), env.payload(WL))
        env.expect_status(command, ST_SUCCESS)
        command = await env.read(env.lbas(0, 0, 60, 700, 8) + env.lbas(0, 0, 61, 20 * WL - 4, 8))
        self.expect_bitmap(command, 0)
        await env.check_chunks([closed, opened])
        await env.finish()


@pyuvm.test()
class FillFiveChunksOfOneUnit(ChunkTest):
    watchdog_cycles = 4_000_000

    async def body(self):
        env = self.env
        channel, lun = 2 % env.build.channels, 0
        chunks = [40 + number for number in range(5)]
        # Each chunk starts one word line short of full, so the test fills it
        # through the host without programming the whole block.
        suite_media(env)
        await env.start(pairs=1)
        for chunk in chunks:
            index = env.index(channel, lun, chunk)
            self.expect_state(index, CHUNK_OPEN)
            command = await env.write(env.lbas(channel, lun, chunk, 63 * WL, WL), env.payload(WL))
            env.expect_status(command, ST_SUCCESS)
            self.expect_state(index, CHUNK_CLOSED)
        await env.check_chunks([env.index(channel, lun, chunk) for chunk in chunks])
        command = await env.read([env.build.lba(channel, lun, chunk, SECTORS_PER_CHUNK - 1) for chunk in chunks])
        self.expect_bitmap(command, 0)
        command = await env.write(env.lbas(channel, lun, 50, 0, WL), env.payload(WL))
        env.expect_status(command, ST_SUCCESS)
        await env.finish()


@pyuvm.test()
class FullVectorAllUnits(ChunkTest):
    async def body(self):
        env = self.env
        build = env.build
        bad_unit = (build.channels // 2, build.dies - 1)
        suite_media(env)
        units = [(channel, lun) for channel in range(build.channels) for lun in range(build.dies)]
        await env.start(pairs=4)

        # ONE WORD LINE ON EVERY UNIT
        commands = []
        for number, (channel, lun) in enumerate(units):
            lbas = env.lbas(channel, lun, 30, 0, WL)
            commands.append(await env.write(lbas, env.payload(WL), sqid=1 + number % 4, wait=False))
        await env.host.wait_all(commands)
        for command in commands:
            env.expect_status(command, ST_SUCCESS)

        # 64 READ ENTRIES OVER EVERY UNIT, ONE IN AN OFFLINE CHUNK
        lbas = []
        while len(lbas) < 63:
            for channel, lun in units:
                if len(lbas) < 63:
                    lbas.append(build.lba(channel, lun, 30, env.rng.randrange(WL)))
        position = 17
        lbas.insert(position, build.lba(*bad_unit, 10, 0))
        command = await env.read(lbas)
        env.expect_status(command, ST_UNWRITTEN)
        self.expect_bitmap(command, 1 << position)

        # 64 RESET ENTRIES, ONE OFFLINE
        resets = [build.lba(channel, lun, 31 + number // len(units), 0)
                  for number, (channel, lun) in enumerate(units * 2)][:63]
        resets.insert(position, build.lba(*bad_unit, 10, 0))
        command = await env.chunk_reset(resets)
        env.expect_status(command, ST_INVALID_RESET)
        self.expect_bitmap(command, 1 << position)

        # FIVE WORD-LINE RUNS AND A SHORT TAIL, ONE RUN ON THE OFFLINE CHUNK
        lbas = []
        for number in range(5):
            channel, lun = units[(number * 3) % len(units)]
            chunk = 30 if number != 2 else None
            if chunk is None:
                lbas += env.lbas(*bad_unit, 10, 0, WL)
            else:
                lbas += env.lbas(channel, lun, 30, WL, WL)
        lbas += env.lbas(*units[1], 40, 0, 4)
        command = await env.write(lbas, env.payload(len(lbas)))
        env.expect_status(command, ST_OFFLINE_CHUNK)
        self.expect_bitmap(command, (((1 << WL) - 1) << (2 * WL)) | (0xF << 60))
        await env.check_chunks([env.index(*bad_unit, 10)] + [env.index(channel, lun, 30) for channel, lun in units])
        await env.finish()

