import pyuvm

from tb.config import (NAND_ERASE_2, NAND_PROGRAM_1, NAND_PROGRAM_2, NAND_READ_2, NAND_STATUS_ENHANCED,
                       REG_POLL_DELAY_ERASE, REG_POLL_DELAY_PROG, REG_POLL_DELAY_READ, REG_POLL_INTERVAL,
                       REG_RETRY_LEVELS, REG_RETRY_OFFSET, SECTORS_PER_WORDLINE, ST_SUCCESS)
from tb.ticker import cycle_now
from test_fail_paths import FailPathTest, cycles

WL = SECTORS_PER_WORDLINE
IMAGE_CHUNK = 30
IMAGE_WORDLINES = 4
REACH_LIMIT = 200_000
POLL_SLACK = 60          # bus cycles of the poll itself and of the sequencer around the delay
INTERVAL_SLACK = 30
HOLD = 6_000             # busy time of a held op, past every delay below

# Old and new value of each register, far enough apart that a poll shows which one it took
DELAYS = {"read": (REG_POLL_DELAY_READ, 1_200, 2_900),
          "program": (REG_POLL_DELAY_PROG, 1_500, 3_300),
          "erase": (REG_POLL_DELAY_ERASE, 1_800, 3_700)}
CONFIRM = {"read": NAND_READ_2, "program": NAND_PROGRAM_2, "erase": NAND_ERASE_2}
INTERVALS = (90, 640)
OFFSETS = ((0x11, 0x22), (0x33, 0x44))


class BusLog:
    """Command bytes that the dies of one channel latch, with their cycles."""

    def __init__(self, env, channel):
        self.records = []
        env.nand.channels[channel].command_listeners.append(self.latched)

    def latched(self, channel, die, byte, cycle):
        self.records.append((die.lun, byte, cycle))

    def of(self, lun, since=0):
        return [(byte, cycle) for record_lun, byte, cycle in self.records if record_lun == lun and cycle >= since]


class ChannelSettingTest(FailPathTest):
    fresh = True
    watchdog_cycles = 1_500_000

    def build_phase(self):
        super().build_phase()
        self.problems = []

    async def begin(self, vendor_update):
        env = self.env
        build = env.build
        self.address = (2 % build.channels, build.dies - 1)
        env.preload([(*self.address, IMAGE_CHUNK, IMAGE_WORDLINES)])
        # The rebuild polls with the short delays, and the test's values are
        # written once the controller is up.
        await env.start(pairs=2)
        await env.write_vendor(vendor_update)
        self.bus = BusLog(env, self.address[0])
        self.die = env.nand.die(*self.address)

    async def wait_byte(self, byte, since, what):
        start = cycle_now()
        while True:
            seen = [cycle for value, cycle in self.bus.of(self.address[1], since) if value == byte]
            if seen:
                return seen[0]
            if cycle_now() - start > REACH_LIMIT:
                self.env.fail(f"{what}: no {byte:02x}h reached die {self.address[0]}.{self.address[1]}")
            await cycles(4)

    def polls_after(self, confirm, end=None):
        return [cycle for byte, cycle in self.bus.of(self.address[1], confirm)
                if byte == NAND_STATUS_ENHANCED and (end is None or cycle < end)]

    def first_poll(self, confirm, delay, what):
        polls = self.polls_after(confirm)
        if not polls:
            self.problems.append(f"{what}: no status poll after the confirm at cycle {confirm}")
            return
        seen = polls[0] - confirm
        self.env.log.info("%s: first poll %d cycles after the confirm, delay %d", what, seen, delay)
        if not delay <= seen <= delay + POLL_SLACK:
            self.problems.append(f"{what}: first status poll {seen} cycles after the confirm, expected {delay} "
                                 f"to {delay + POLL_SLACK} (POLL_DELAY when the op started)")

    def report(self):
        if self.problems:
            self.env.fail("; ".join(self.problems))

    def op(self, kind, number, wordline):
        """Submit one op of the kind on the test's die; returns the command."""
        env = self.env
        target = (*self.address, number)
        if kind == "read":
            return env.read(env.lbas(*self.address, IMAGE_CHUNK, wordline * WL, 1), wait=False)
        if kind == "program":
            return env.write(env.lbas(*target, wordline * WL, WL), env.payload(WL), wait=False)
        return env.chunk_reset([env.build.lba(*target, 0)], wait=False)


@pyuvm.test()
class PollDelaysFromNextOp(ChannelSettingTest):
    """Each POLL_DELAY written during an op of its kind leaves that op alone and times the next."""

    async def body(self):
        env = self.env
        await self.begin({register: old for register, old, _ in DELAYS.values()})
        chunks = {"program": 12, "erase": 14}

        for kind, (register, old, new) in DELAYS.items():
            # THE REGISTER CHANGES ONCE THE OP IS ON THE BUS
            # A program is changed during its data input, a read and an erase
            # after their confirm, both before the first poll is due.
            since = cycle_now()
            command = await self.op(kind, chunks.get(kind), 0)
            await self.wait_byte(NAND_PROGRAM_1 if kind == "program" else CONFIRM[kind], since, kind)
            await env.regs.write(register, new)
            written = cycle_now()
            await command.done.wait()
            self.expect(command, ST_SUCCESS, 0)
            confirm = await self.wait_byte(CONFIRM[kind], since, kind)
            if kind == "program" and written >= confirm:
                env.fail("test timing: POLL_DELAY_PROG written after the confirm of the program")
            if kind != "program" and written > confirm + old:
                env.fail(f"test timing: POLL_DELAY of the {kind} written {written - confirm} cycles after the "
                         f"confirm, past the old delay")
            self.first_poll(confirm, old, f"{kind} running while POLL_DELAY changed from {old} to {new}")

            # THE NEXT OP OF THE KIND TAKES THE NEW VALUE
            since = cycle_now()
            command = await self.op(kind, chunks.get(kind), 1 if kind != "erase" else 0)
            await command.done.wait()
            self.expect(command, ST_SUCCESS, 0)
            confirm = await self.wait_byte(CONFIRM[kind], since, kind)
            self.first_poll(confirm, new, f"next {kind} after POLL_DELAY changed to {new}")
        self.report()
        await env.check_chunks([env.index(*self.address, number) for number in chunks.values()])
        await env.finish(reusable=False)


@pyuvm.test()
class PollIntervalFromNextOp(ChannelSettingTest):
    """POLL_INTERVAL written while a read is being polled leaves its polls alone and spaces the next read's."""

    async def body(self):
        env = self.env
        old, new = INTERVALS
        delay = DELAYS["read"][1]
        await self.begin({REG_POLL_DELAY_READ: delay, REG_POLL_INTERVAL: old})
        block, plane = IMAGE_CHUNK // 2, IMAGE_CHUNK % 2
        outcomes = []
        for step, interval in enumerate(INTERVALS):
            # A READ THAT STAYS BUSY FOR HOLD CYCLES
            page = 3 * step
            trigger = self.die.stick("read", match=lambda detail, page=page: detail == (block, plane, page),
                                     cycles=HOLD)
            since = cycle_now()
            command = await self.op("read", None, step)
            confirm = await self.wait_byte(NAND_READ_2, since, "held read")
            if step == 0:
                # The interval changes once the polls have begun.
                while len(self.polls_after(confirm)) < 3:
                    if cycle_now() - confirm > REACH_LIMIT:
                        env.fail("held read: fewer than three polls")
                    await cycles(4)
                await env.regs.write(REG_POLL_INTERVAL, new)
            await command.done.wait()
            self.expect(command, ST_SUCCESS, 0)
            if not trigger.fired:
                env.fail(f"test setup: read {step} was not held busy")
            ready = trigger.fired_cycle + HOLD
            polls = self.polls_after(confirm, ready + interval + INTERVAL_SLACK + 1)
            gaps = [later - earlier for earlier, later in zip(polls, polls[1:])]
            what = ("read running while POLL_INTERVAL changed from {} to {}".format(old, new) if step == 0
                    else f"next read after POLL_INTERVAL changed to {new}")
            env.log.info("%s: poll gaps %s", what, gaps)
            outcomes.append(gaps)
            wrong = [gap for gap in gaps if not interval <= gap <= interval + INTERVAL_SLACK]
            if not gaps:
                self.problems.append(f"{what}: fewer than two polls")
            elif wrong:
                self.problems.append(f"{what}: polls {len(gaps) + 1}, gaps {sorted(set(wrong))[:6]} cycles outside "
                                     f"{interval} to {interval + INTERVAL_SLACK} (POLL_INTERVAL when the op "
                                     f"started)")
            if polls and polls[-1] < ready:
                self.problems.append(f"{what}: no poll after the die was ready at cycle {ready}")
        self.report()
        await env.finish(reusable=False)


@pyuvm.test()
class RetryOffsetsFromNextOp(ChannelSettingTest):
    """RETRY_OFFSET written while a retry read is busy: that retry keeps its offset, the next retry takes the new one.

    Each retry is an op of its own, so the second retry of the same host
    read is the next op. The codeword decodes at the old and the new second
    offset only, so both reads succeed at their second retry.
    """

    async def body(self):
        env = self.env
        old, new = OFFSETS
        vendor = {REG_RETRY_LEVELS: 2}
        vendor.update({REG_RETRY_OFFSET + 4 * level: value for level, value in enumerate(old)})
        await self.begin(vendor)
        sector = 5
        self.inject(*self.address, IMAGE_CHUNK, sector, 2, 60)
        for offset in (old[1], new[1]):
            self.inject(*self.address, IMAGE_CHUNK, sector, 2, 0, offset=offset)
        block, plane = IMAGE_CHUNK // 2, IMAGE_CHUNK % 2
        die = self.die
        lba = env.build.lba(*self.address, IMAGE_CHUNK, sector)

        # THE OFFSETS CHANGE WHILE THE FIRST RETRY READ IS BUSY
        trigger = die.stick("read", match=lambda detail: detail[:2] == (block, plane) and die.read_offset == old[0],
                            cycles=HOLD)
        since = cycle_now()
        command = await env.read([lba], wait=False)
        start = cycle_now()
        while not trigger.fired:
            if cycle_now() - start > REACH_LIMIT:
                env.fail(f"no page read at offset 0x{old[0]:02x} reached the die")
            await cycles(20)
        await env.write_vendor({REG_RETRY_OFFSET + 4 * level: value for level, value in enumerate(new)})
        if cycle_now() >= trigger.fired_cycle + HOLD:
            env.fail("test timing: the offsets were written after the held retry read had ended")
        await command.done.wait()

        # A LATER READ TAKES THE NEW OFFSETS FROM ITS FIRST RETRY
        command_next = await env.read([lba], wait=False)
        await command_next.done.wait()
        await env.wait_nand_idle()

        # The offset goes back to 0 after each transfer, which may follow the
        # completion, so both reads are taken from one list.
        seen = [offset for channel, lun, offset, cycle in env.scoreboard.features
                if (channel, lun) == self.address and cycle >= since]
        expected = [old[0], 0, new[1], 0, new[0], 0, new[1], 0]
        if seen != expected:
            self.problems.append(f"Set Features values {[hex(value) for value in seen]}, expected "
                                 f"{[hex(value) for value in expected]} (the first retry keeps 0x{old[0]:02x} "
                                 f"and every later retry takes the new offsets)")
        self.report()
        self.expect(command, ST_SUCCESS, 0)
        self.expect(command_next, ST_SUCCESS, 0)
        await env.finish(reusable=False)
