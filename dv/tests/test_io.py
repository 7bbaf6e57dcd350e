import pyuvm

from tb.config import (CHUNK_FREE, HOST_PAGE, MAX_OPEN_PER_PU, SECTORS_PER_WORDLINE, ST_INVALID_FIELD,
                       ST_INVALID_NS, ST_INVALID_OPCODE, ST_LBA_OUT_OF_RANGE, ST_SUCCESS, ST_TOO_MANY_OPEN,
                       ST_UNWRITTEN, ST_WRITE_NEXT_UNIT)
from tb.env import SmTest

WL = SECTORS_PER_WORDLINE
OPC_UNUSED_VENDOR = 0x94


class IoTest(SmTest):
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
class WordLineWritesAndReads(IoTest):
    # About 310,000 cycles alone, rebuild included
    watchdog_cycles = 1_000_000

    async def body(self):
        env = self.env
        build = env.build
        await env.start()
        channels = build.channels

        # TWO WORD LINES ON SIX UNITS IN ONE VECTOR EACH
        targets = [(unit % channels, (unit // channels) % build.dies, 20 + unit) for unit in range(6)]
        commands = []
        for number, (channel, lun, chunk) in enumerate(targets):
            lbas = env.lbas(channel, lun, chunk, 0, 2 * WL)
            commands.append(await env.write(lbas, env.payload(2 * WL, "pair"), sqid=1 + number % 4, wait=False))
        await env.host.wait_all(commands)
        for command in commands:
            env.expect_status(command, ST_SUCCESS)

        # FOUR WORD LINES IN ONE CHUNK MAKE THE FIRST ONE SAFE
        deep = (channels - 1, build.dies - 1, 30)
        for wordline in range(4):
            command = await env.write(env.lbas(*deep, wordline * WL, WL), env.payload(WL, "deep"), sqid=5)
            env.expect_status(command, ST_SUCCESS)
        await env.check_chunks([env.index(*target) for target in targets + [deep]])

        # READ BACK FROM THE BUFFER AND FROM NAND
        for channel, lun, chunk in targets:
            command = await env.read(env.lbas(channel, lun, chunk, 0, 2 * WL), sqid=2)
            self.expect_bitmap(command, 0)
        command = await env.read(env.lbas(*deep, 0, 4 * WL), sqid=3)
        self.expect_bitmap(command, 0)
        command = await env.read(env.lbas(*deep, 3, 1), sqid=3)
        self.expect_bitmap(command, 0)

        # AT AND PAST THE WRITE POINTER
        channel, lun, chunk = targets[0]
        lbas = env.lbas(channel, lun, chunk, 2 * WL - 2, 4) + [build.lba(channel, lun, chunk, 767)]
        command = await env.read(lbas)
        self.expect_bitmap(command, 0b11100)
        env.expect_status(command, ST_UNWRITTEN)

        # ENTRIES OUT OF RANGE
        bad = [build.lba(channel, lun, chunk, 768), build.lba(channel, lun, chunk, 1023),
               build.lba(channel, lun, chunk, 0) | (1 << build.lba_bits), build.lba(channel, lun, chunk, 5)]
        if build.channels < (1 << build.group_bits):
            bad.append(build.lba(build.channels, 0, 0, 0))
        if build.dies < (1 << build.pu_bits):
            bad.append(build.lba(0, build.dies, 0, 0))
        command = await env.read(bad)
        env.expect_status(command, ST_LBA_OUT_OF_RANGE)
        self.expect_bitmap(command, ((1 << len(bad)) - 1) & ~(1 << 3))

        # COMMAND-LEVEL ERRORS
        command = await env.read(env.lbas(channel, lun, chunk, 0, 3), nsid=2)
        env.expect_status(command, ST_INVALID_NS)
        command = await env.io(OPC_UNUSED_VENDOR, env.lbas(channel, lun, chunk, 0, 2))
        env.expect_status(command, ST_INVALID_OPCODE)
        lbas = env.lbas(channel, lun, chunk, 0, 4)
        for list_address in (env.lba_list(lbas) + 4, env.host.alloc(HOST_PAGE) + HOST_PAGE - 16):
            env.host_memory.write(list_address, b"".join(lba.to_bytes(8, "little") for lba in lbas))
            command = await env.read(lbas, list_address=list_address, whole=ST_INVALID_FIELD)
            env.expect_status(command, ST_INVALID_FIELD)
        await env.finish()


@pyuvm.test()
class WriteRuleViolations(IoTest):
    async def body(self):
        env = self.env
        build = env.build
        await env.start(pairs=2)
        target = (0, 0, 50)
        index = env.index(*target)

        # NOT AT THE RESERVATION POINTER, NOT WHOLE WORD LINES
        command = await env.write(env.lbas(*target, WL, WL), env.payload(WL))
        env.expect_status(command, ST_WRITE_NEXT_UNIT)
        self.expect_bitmap(command, (1 << WL) - 1)
        command = await env.write(env.lbas(*target, 0, 6), env.payload(6))
        env.expect_status(command, ST_WRITE_NEXT_UNIT)
        command = await env.write(env.lbas(*target, 0, WL + 6), env.payload(WL + 6))
        self.expect_bitmap(command, (1 << (WL + 6)) - 1)
        self.expect_state(index, CHUNK_FREE)
        await env.check_chunks([index])

        # TWO RUNS IN ONE COMMAND, THEN A SECOND COMMAND AT THE NEW POINTER
        other = (1 % build.channels, 0, 51)
        lbas = env.lbas(*target, 0, WL) + env.lbas(*other, 0, WL) + env.lbas(*target, WL, WL)
        first = await env.write(lbas, env.payload(3 * WL), wait=False)
        second = await env.write(env.lbas(*target, 2 * WL, WL), env.payload(WL), wait=False)
        stale = await env.write(env.lbas(*target, WL, WL), env.payload(WL), wait=False)
        await env.host.wait_all([first, second, stale])
        env.expect_status(first, ST_SUCCESS)
        env.expect_status(second, ST_SUCCESS)
        env.expect_status(stale, ST_WRITE_NEXT_UNIT)

        # A BROKEN RUN INSIDE A GOOD VECTOR
        lbas = env.lbas(*target, 3 * WL, WL) + env.lbas(*other, WL, 5) + env.lbas(*other, WL + 6, 7)
        command = await env.write(lbas, env.payload(len(lbas)))
        self.expect_bitmap(command, ((1 << 12) - 1) << WL)
        await env.check_chunks([index, env.index(*other)])
        await env.finish()


@pyuvm.test()
class OpenChunkLimit(IoTest):
    async def body(self):
        env = self.env
        await env.start(pairs=2)
        channel, lun = env.build.channels - 1, 0

        # FOUR OPEN CHUNKS ON ONE UNIT
        for chunk in range(MAX_OPEN_PER_PU):
            command = await env.write(env.lbas(channel, lun, 10 + chunk, 0, WL), env.payload(WL))
            env.expect_status(command, ST_SUCCESS)
        command = await env.write(env.lbas(channel, lun, 20, 0, WL), env.payload(WL))
        env.expect_status(command, ST_TOO_MANY_OPEN)
        self.expect_bitmap(command, (1 << WL) - 1)

        # ANOTHER UNIT IS NOT AFFECTED
        neighbour = (channel - 1, lun, 25)
        command = await env.write(env.lbas(*neighbour, 0, WL), env.payload(WL))
        env.expect_status(command, ST_SUCCESS)

        # A RESET RELEASES A WINDOW
        command = await env.chunk_reset([env.build.lba(channel, lun, 11, 0)])
        env.expect_status(command, ST_SUCCESS)
        command = await env.write(env.lbas(channel, lun, 20, 0, WL), env.payload(WL))
        env.expect_status(command, ST_SUCCESS)
        await env.check_chunks([env.index(channel, lun, chunk) for chunk in (10, 11, 12, 13, 20)])
        await env.finish()


@pyuvm.test()
class ListsOnBothBeatHalves(IoTest):
    """Lists starting in either half of a host beat, two-read lists among them, and short lists back to back."""

    def list_at(self, lbas, upper):
        env = self.env
        address = env.host.alloc(8 * len(lbas) + 16, align=HOST_PAGE) + (8 if upper else 0)
        for index, lba in enumerate(lbas):
            env.host_memory.write_u64(address + 8 * index, lba)
        return address

    async def body(self):
        env = self.env
        build = env.build
        await env.start(pairs=2)
        source = env.lbas(0, 0, 40, 0, 5 * WL)
        dest = env.lbas(build.channels - 1, build.dies - 1, 41, 0, 5 * WL)

        # 60-ENTRY WRITE, LIST IN THE UPPER HALF OF ITS FIRST BEAT
        command = await env.write(source, env.payload(len(source)), list_address=self.list_at(source, True))
        env.expect_status(command, ST_SUCCESS)

        # 64 AND 33 ENTRIES IN REVERSED ORDER FROM BOTH HALVES
        order = source[::-1] + source[:4]
        for upper in (False, True):
            command = await env.read(order, list_address=self.list_at(order, upper))
            self.expect_bitmap(command, 0)
            command = await env.read(order[:33], list_address=self.list_at(order[:33], upper))
            self.expect_bitmap(command, 0)

        # SHORT LISTS BACK TO BACK
        commands = []
        for number in range(16):
            lbas = source[3 * number:3 * number + 1 + number % 3]
            address = self.list_at(lbas, number % 2 == 1) if len(lbas) > 1 else None
            commands.append(await env.read(lbas, list_address=address, sqid=1 + number % 2, wait=False))
        await env.host.wait_all(commands)
        for command in commands:
            self.expect_bitmap(command, 0)

        # 60-ENTRY COPY, SOURCE LIST IN THE UPPER HALF AND DESTINATION LIST IN THE LOWER
        command = await env.copy(source, dest, list_addresses=(self.list_at(source, True), self.list_at(dest, False)))
        env.expect_status(command, ST_SUCCESS)
        command = await env.read(dest, list_address=self.list_at(dest, True))
        self.expect_bitmap(command, 0)
        await env.finish()
