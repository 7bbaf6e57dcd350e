import cocotb
import pyuvm

from tb.config import (CHUNK_CLOSED, CHUNK_FREE, CHUNK_OFFLINE, REG_TIMEOUT_ERASE, REG_TIMEOUT_PROG,
                       REG_TIMEOUT_READ, SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE, ST_INVALID_RESET,
                       ST_OFFLINE_CHUNK, ST_SUCCESS, ST_UNRECOVERED_READ, ST_WRITE_FAULT)
from tb.ticker import cycle_now
from test_fail_paths import FailPathTest, cycles

WL = SECTORS_PER_WORDLINE
TIMEOUT = 20_000
FIRE_LIMIT = 400_000

# Chunks of the die that times out
OPEN_TWO = 30           # two word lines, buffered
OPEN_ONE = 31
OPEN_THIRD = 32
FREE_RESERVED = 33      # free, a write queued behind the stuck op
FREE_RESET = 44         # free, a reset queued behind the stuck op
FREE_IDLE = 45          # free and untouched
CLOSED = 40             # full in the image
IMAGE_OPEN = 41         # six word lines in the image, open without a window
STUCK_TARGET = 42       # full in the image, the stuck read or erase goes here
OTHER = 30              # chunk written on the other dies


KINDS = ("read", "program", "erase")


def stuck_units(build, kind):
    # Each test of the suite takes its own die offline, and the dies stay
    # offline until rst_n, so the tests share one scan.
    die = ((1 + 2 * KINDS.index(kind)) % build.channels, build.dies - 1)
    neighbour = (die[0], (die[1] + 1) % build.dies)
    remote = ((die[0] + 1) % build.channels, 0)
    return die, [unit for unit in (neighbour, remote) if unit != die]


def suite_media(env):
    chunks = []
    for kind in KINDS:
        die, others = stuck_units(env.build, kind)
        chunks += [(*die, CLOSED, 64), (*die, IMAGE_OPEN, 6), (*die, STUCK_TARGET, 64)]
        chunks += [(*other, CLOSED, 64) for other in others]
    env.preload(sorted(set(chunks)))


class StuckDieTest(FailPathTest):
    """A die that stays busy on one op kind, with work queued behind it."""

    kind = None
    watchdog_cycles = 3_500_000

    def units(self):
        return stuck_units(self.env.build, self.kind)

    async def traffic(self, unit):
        """Writes and reads on another die for as long as the test runs."""
        env = self.env
        commands = []
        while not self.stop:
            chunk = env.model.chunk(env.index(*unit, OTHER))
            if chunk.rp + WL <= SECTORS_PER_CHUNK:
                commands.append(await env.write(env.lbas(*unit, OTHER, chunk.rp, WL), env.payload(WL, "other"),
                                                sqid=4, wait=False))
            commands.append(await env.read(env.lbas(*unit, CLOSED, 7 * WL + 2, 6), sqid=4, wait=False))
            await env.host.wait_all(commands[-2:])
        return commands

    async def stuck_op(self, die):
        raise NotImplementedError

    async def body(self):
        env = self.env
        build = env.build
        die_address, others = self.units()
        unit = die_address[0] * build.dies + die_address[1]
        die = env.nand.die(*die_address)
        suite_media(env)
        vendor = env.functional_vendor()
        vendor.update({REG_TIMEOUT_READ: TIMEOUT, REG_TIMEOUT_PROG: TIMEOUT, REG_TIMEOUT_ERASE: TIMEOUT})
        await env.start(pairs=4, vendor=vendor)

        # THREE OPEN CHUNKS ON THE DIE, THEIR WORD LINES STILL IN THE BUFFER
        commands = [await env.write(env.lbas(*die_address, OPEN_TWO, 0, 2 * WL), env.payload(2 * WL), wait=False),
                    await env.write(env.lbas(*die_address, OPEN_ONE, 0, WL), env.payload(WL), wait=False),
                    await env.write(env.lbas(*die_address, OPEN_THIRD, 0, WL), env.payload(WL), wait=False)]
        await env.host.wait_all(commands)
        for command in commands:
            self.expect(command, ST_SUCCESS, 0)

        # OTHER DIES KEEP WORKING THROUGH ALL OF IT
        self.stop = False
        workers = [cocotb.start_soon(self.traffic(other)) for other in others]

        # THE STUCK OP, THEN WORK QUEUED BEHIND IT
        env.model.die_stuck(unit)
        trigger, stuck = await self.stuck_op(die_address)
        start = cycle_now()
        while not trigger.fired:
            if cycle_now() - start > FIRE_LIMIT:
                env.fail(f"the stuck {self.kind} never reached {die.name}")
            await cycles(200)
        reads = [(CLOSED, 5), (CLOSED, 40 * WL + 1), (IMAGE_OPEN, 10), (OPEN_TWO, 3), (OPEN_TWO, WL + 8),
                 (OPEN_ONE, 2 * WL), (OPEN_THIRD, 11)]
        queued_read = await env.read([build.lba(*die_address, chunk, sector) for chunk, sector in reads],
                                     sqid=2, wait=False)
        queued_write = await env.write(env.lbas(*die_address, OPEN_ONE, WL, WL), env.payload(WL), sqid=2, wait=False)
        reserved = await env.write(env.lbas(*die_address, FREE_RESERVED, 0, WL), env.payload(WL), sqid=3,
                                   wait=False)
        queued_reset = await env.chunk_reset([build.lba(*die_address, FREE_RESET, 0)], sqid=3, wait=False)
        await env.host.wait_all([stuck, queued_read, queued_write, reserved, queued_reset])
        if cycle_now() - trigger.fired_cycle < TIMEOUT:
            env.fail(f"the commands behind the stuck {self.kind} ended {cycle_now() - trigger.fired_cycle} cycles "
                     f"after it started, before the timeout of {TIMEOUT}")
        env.model.die_timeout(unit)
        self.expect_stuck(stuck)
        self.expect(queued_read, ST_UNRECOVERED_READ, 0b0100111)
        self.expect(queued_write, ST_WRITE_FAULT, (1 << WL) - 1)
        self.expect(reserved, ST_WRITE_FAULT, (1 << WL) - 1)
        self.expect(queued_reset, ST_WRITE_FAULT, 1)

        # THE CHUNK LOG AFTER THE TIMEOUT
        await cycles(2000)
        await self.expect_chunk(env.index(*die_address, OPEN_TWO), CHUNK_OFFLINE, self.open_two_wp)
        await self.expect_chunk(env.index(*die_address, OPEN_ONE), CHUNK_OFFLINE, WL)
        await self.expect_chunk(env.index(*die_address, OPEN_THIRD), CHUNK_OFFLINE, WL)
        await self.expect_chunk(env.index(*die_address, FREE_RESERVED), CHUNK_OFFLINE, 0)
        await self.expect_chunk(env.index(*die_address, FREE_RESET), CHUNK_OFFLINE, 0)
        await self.expect_chunk(env.index(*die_address, FREE_IDLE), CHUNK_FREE, 0)
        await self.expect_chunk(env.index(*die_address, CLOSED), CHUNK_CLOSED, SECTORS_PER_CHUNK)
        await self.expect_chunk(env.index(*die_address, IMAGE_OPEN), CHUNK_OFFLINE, 6 * WL)
        self.expect_target()

        # ENTRIES CHECKED AFTER THE TIMEOUT
        command = await env.read(env.lbas(*die_address, OPEN_TWO, 0, self.open_two_wp)
                                 + [build.lba(*die_address, CLOSED, 9), build.lba(*die_address, IMAGE_OPEN, 0),
                                    build.lba(*die_address, OPEN_ONE, WL)])
        flagged = 0b11 << self.open_two_wp
        self.expect(command, ST_UNRECOVERED_READ, flagged | 1 << (self.open_two_wp + 2))
        for chunk in (FREE_IDLE, OPEN_TWO, CLOSED):
            start = env.model.chunk(env.index(*die_address, chunk)).wp
            command = await env.write(env.lbas(*die_address, chunk, start % SECTORS_PER_CHUNK, WL), env.payload(WL))
            self.expect(command, ST_OFFLINE_CHUNK, (1 << WL) - 1)
        command = await env.chunk_reset([build.lba(*die_address, chunk, 0)
                                         for chunk in (OPEN_TWO, FREE_IDLE, CLOSED)])
        self.expect(command, ST_INVALID_RESET, 0b111)
        command = await env.read([build.lba(*die_address, OPEN_TWO, 0)])
        self.expect(command, ST_UNRECOVERED_READ, 1)
        await env.check_chunks([env.index(*die_address, chunk) for chunk in
                                (OPEN_TWO, OPEN_ONE, OPEN_THIRD, FREE_RESERVED, FREE_RESET, FREE_IDLE, CLOSED,
                                 IMAGE_OPEN, STUCK_TARGET)])

        # THE OTHER DIES SAW NOTHING OF IT
        self.stop = True
        for worker in workers:
            for command in await worker:
                if command.completion.bitmap:
                    env.fail(f"{command} on another die failed entries 0x{command.completion.bitmap:x}")
        for other in others:
            command = await env.read(env.lbas(*other, OTHER, 0, WL))
            self.expect(command, ST_SUCCESS, 0)
            await env.check_chunks([env.index(*other, OTHER)])

        # CC.EN CLEARED AND SET WITH THE DIE STILL BUSY
        await env.host.disable()
        await env.bring_up(vendor, pairs=4, scan=False)
        command = await env.read([build.lba(*die_address, IMAGE_OPEN, 0), build.lba(*others[0], CLOSED, 3)])
        self.expect(command, ST_UNRECOVERED_READ, 0b01)
        die.unstick(cycle_now())
        await env.finish()

    open_two_wp = 2 * WL

    def expect_stuck(self, command):
        raise NotImplementedError

    def expect_target(self):
        pass


@pyuvm.test()
class StuckDieRead(StuckDieTest):
    kind = "read"

    async def stuck_op(self, die_address):
        env = self.env
        die = env.nand.die(*die_address)
        block, plane = STUCK_TARGET // 2, STUCK_TARGET % 2
        trigger = die.stick("read", match=lambda detail: detail[:2] == (block, plane))
        command = await env.read([env.build.lba(*die_address, STUCK_TARGET, 100)], sqid=1, wait=False)
        return trigger, command

    def expect_stuck(self, command):
        self.expect(command, ST_UNRECOVERED_READ, 1)


@pyuvm.test()
class StuckDieProgram(StuckDieTest):
    kind = "program"

    async def stuck_op(self, die_address):
        env = self.env
        die = env.nand.die(*die_address)
        block, plane = OPEN_TWO // 2, OPEN_TWO % 2
        trigger = die.stick("program", match=lambda detail: detail == (block, plane, 2))
        command = await env.write(env.lbas(*die_address, OPEN_TWO, 2 * WL, WL), env.payload(WL), sqid=1,
                                  wait=False)
        return trigger, command

    def expect_stuck(self, command):
        self.expect(command, ST_WRITE_FAULT, (1 << WL) - 1)


@pyuvm.test()
class StuckDieErase(StuckDieTest):
    kind = "erase"

    async def stuck_op(self, die_address):
        env = self.env
        die = env.nand.die(*die_address)
        block, plane = STUCK_TARGET // 2, STUCK_TARGET % 2
        trigger = die.stick("erase", match=lambda detail: detail == (block, plane))
        command = await env.chunk_reset([env.build.lba(*die_address, STUCK_TARGET, 0)], sqid=1, wait=False)
        return trigger, command

    def expect_stuck(self, command):
        self.expect(command, ST_WRITE_FAULT, 1)

    def expect_target(self):
        chunk = self.env.model.chunk(self.env.index(*self.units()[0], STUCK_TARGET))
        if chunk.state != CHUNK_OFFLINE:
            self.env.fail(f"model has {chunk.describe()} after its erase timed out")
