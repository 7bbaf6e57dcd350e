import pyuvm

from tb.config import (CHUNK_OFFLINE, CHUNK_OPEN, NAND_READ_1, NAND_SET_FEATURES, REG_TIMEOUT_ERASE,
                       REG_TIMEOUT_PROG, REG_TIMEOUT_READ, SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE, ST_INVALID_RESET,
                       ST_OFFLINE_CHUNK, ST_SUCCESS, ST_UNRECOVERED_READ, ST_WRITE_FAULT)
from tb.ticker import cycle_now
from test_record import RecordTest

WL = SECTORS_PER_WORDLINE
TIMEOUT = 20_000
IMAGE_CHUNK = 20
IMAGE_WORDLINES = 6
STALE_OFFSET = 0x30


@pyuvm.test()
class ResetWithStuckDieAndStaleOffset(RecordTest):
    """rst_n with one die still busy and another still at a retry offset."""

    fresh = True

    async def body(self):
        env = self.env
        build = env.build
        stuck = (6 % build.channels, 1 % build.dies)
        stale = (5 % build.channels, 2 % build.dies)
        healthy = (4 % build.channels, 0)
        stuck_unit = stuck[0] * build.dies + stuck[1]
        env.preload([(*unit, IMAGE_CHUNK, IMAGE_WORDLINES) for unit in (stuck, stale, healthy)])
        vendor = env.functional_vendor()
        vendor.update({REG_TIMEOUT_READ: TIMEOUT, REG_TIMEOUT_PROG: TIMEOUT, REG_TIMEOUT_ERASE: TIMEOUT})
        await env.start(pairs=2, vendor=vendor)

        # ONE DIE STAYS BUSY FOR GOOD
        command = await env.write(env.lbas(*stuck, 30, 0, WL), env.payload(WL))
        self.expect(command, ST_SUCCESS, 0)
        die = env.nand.die(*stuck)
        env.model.die_stuck(stuck_unit)
        die.stick("program", match=lambda detail: detail == (30 // 2, 30 % 2, 1))
        command = await env.write(env.lbas(*stuck, 30, WL, WL), env.payload(WL))
        self.expect(command, ST_WRITE_FAULT, (1 << WL) - 1)
        env.model.die_timeout(stuck_unit)

        # ANOTHER IS LEFT AT A RETRY OFFSET, WHERE ITS FIRST WORD LINES DO NOT DECODE
        other = env.nand.die(*stale)
        other.read_offset = STALE_OFFSET
        for sector in (0, 1, (IMAGE_WORDLINES - 1) * WL):
            self.inject(*stale, IMAGE_CHUNK, sector, codeword=0, count=70, offset=STALE_OFFSET)

        # RST_N, THEN THE REBUILD MUST END
        self.nand_commands = []
        for channel in env.nand.channels:
            channel.command_listeners.append(
                lambda channel, die, byte, cycle: self.nand_commands.append((cycle, channel.index, die.lun, byte)))
        await env.reset()
        reset_cycle = cycle_now()
        await env.bring_up(vendor, pairs=2)
        env.model.power_on_scan(timed_out={stuck_unit})

        # THE STALE OFFSET IS SET BACK BEFORE THE FIRST PAGE READ
        commands = [(cycle, byte) for cycle, channel, lun, byte in self.nand_commands
                    if (channel, lun) == stale and cycle > reset_cycle]
        first_read = next((cycle for cycle, byte in commands if byte == NAND_READ_1), None)
        offsets = [(offset, cycle) for group, pu, offset, cycle in env.scoreboard.features
                   if (group, pu) == stale and cycle > reset_cycle]
        if first_read is None or not offsets or offsets[0][0] != 0 or offsets[0][1] > first_read:
            env.fail(f"die {stale[0]}.{stale[1]}: read offsets set after rst_n {offsets}, first page read at "
                     f"{first_read}; expected offset 0 before the first read")
        if not any(byte == NAND_SET_FEATURES for _, byte in commands):
            env.fail(f"die {stale[0]}.{stale[1]}: no Set Features after rst_n")
        await self.expect_chunk(env.index(*stale, IMAGE_CHUNK), CHUNK_OPEN, IMAGE_WORDLINES * WL)
        command = await env.read(env.lbas(*stale, IMAGE_CHUNK, 0, 2) + [build.lba(*stale, IMAGE_CHUNK,
                                                                                 (IMAGE_WORDLINES - 1) * WL)])
        self.expect(command, ST_SUCCESS, 0)

        # EVERY CHUNK OF THE BUSY DIE IS OFFLINE
        for number in (30, IMAGE_CHUNK, 50):
            await self.expect_state(env.index(*stuck, number), CHUNK_OFFLINE)
        command = await env.write(env.lbas(*stuck, 60, 0, WL), env.payload(WL))
        self.expect(command, ST_OFFLINE_CHUNK, (1 << WL) - 1)
        command = await env.chunk_reset([build.lba(*stuck, 60, 0)])
        self.expect(command, ST_INVALID_RESET, 1)

        # THE OTHER DIES WORK
        for unit in (healthy, stale):
            command = await env.write(env.lbas(*unit, 31, 0, WL), env.payload(WL))
            self.expect(command, ST_SUCCESS, 0)
            command = await env.read(env.lbas(*unit, 31, 0, WL))
            self.expect(command, ST_SUCCESS, 0)
        await env.check_chunks([env.index(*unit, number) for unit in (healthy, stale)
                                for number in (31, IMAGE_CHUNK)])

        # THE BUSY DIE'S CHUNKS ARE UNKNOWN, SO EVERY READ OF THEM FAILS
        for number in (IMAGE_CHUNK, 50):
            await self.expect_chunk(env.index(*stuck, number), CHUNK_OFFLINE, SECTORS_PER_CHUNK)
        command = await env.read([build.lba(*stuck, IMAGE_CHUNK, 0), build.lba(*healthy, IMAGE_CHUNK, 0),
                                  build.lba(*stuck, 50, 700)])
        self.expect(command, ST_UNRECOVERED_READ, 0b101)
        await env.finish(reusable=False)
