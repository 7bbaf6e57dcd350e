import cocotb
import pyuvm

from tb.axi import RESP_SLVERR
from tb.config import (CHUNK_FREE, CHUNK_OPEN, MAX_ENTRIES, NAND_PROGRAM_1, NAND_PROGRAM_PLANE_NEXT, NAND_READ_2,
                       OPC_CHUNK_RESET, OPC_VECTOR_WRITE, REG_READ_GUARD, SECTOR_BYTES, SECTORS_PER_WORDLINE,
                       ST_ABORT_SQ_DELETED, ST_DATA_XFER_ERROR, ST_INVALID_RESET, ST_LBA_OUT_OF_RANGE, ST_SUCCESS)
from tb.ticker import cycle_now
from test_review import ReviewTest, cycles

WL = SECTORS_PER_WORDLINE
READ_CHUNK = 40
READ_WORDLINES = 4
BLOCKER_CHUNK = 50
FILL_SETTLE = 3000
REACH_LIMIT = 200_000
HELD_CYCLES = 50_000_000  # past any watchdog, and small enough for the simulator's timers


def suite_media(env):
    # Every test of the suite reads this image, so the scan runs once.
    build = env.build
    env.preload([(channel, lun, READ_CHUNK, READ_WORDLINES) for channel in range(build.channels)
                 for lun in range(build.dies)])


def pair_lbas(env, channel, lun, block, wordlines, first=0):
    """Word lines of chunks 2b and 2b+1 in turn, each run whole."""
    lbas = []
    for wordline in range(first, first + wordlines):
        for plane in (0, 1):
            lbas += env.lbas(channel, lun, 2 * block + plane, wordline * WL, WL)
    return lbas


class HeldReads:
    """Host memory reads that stay unanswered until released."""

    def __init__(self, env):
        self.ranges = []
        self.held = []
        self.observers = env.host_axi.ar_observers
        self.observers.append(self._accepted)

    def detach(self):
        self.release()
        self.observers.remove(self._accepted)

    def hold(self, start, end):
        self.ranges.append((start, end))

    def _accepted(self, burst, cycle):
        if any(start <= burst.address < end for start, end in self.ranges):
            burst.due = cycle + HELD_CYCLES
            self.held.append(burst)

    def release(self):
        self.ranges.clear()
        for burst in self.held:
            burst.due = cycle_now()
        self.held.clear()


class DeliveredReads:
    """Bytes of host memory that read bursts have returned, by range."""

    def __init__(self, env):
        self.bursts = []
        self.observers = env.host_axi.r_last_observers
        self.observers.append(self._returned)

    def _returned(self, burst, cycle):
        self.bursts.append((burst.address, 16 * burst.beats))

    def detach(self):
        self.observers.remove(self._returned)

    def delivered(self, ranges):
        total = 0
        for address, length in self.bursts:
            for start, end in ranges:
                total += max(0, min(end, address + length) - max(start, address))
        return total


class PlaneTest(ReviewTest):
    watchdog_cycles = 3_000_000

    # SETUP
    async def begin(self, pairs=1, vendor=None):
        env = self.env
        suite_media(env)
        await env.start(pairs=pairs, vendor=vendor)
        env.host_axi.reorder = True
        self.watch_nand()
        self.marks = {(die.channel, die.lun): len(die.operations) for die in env.nand.all_dies()}
        self.submitted = []
        self.delivered = DeliveredReads(env)
        self.held = HeldReads(env)
        self.logged_dies = []

    async def io(self, opcode, lbas, datas=None, **options):
        assert len(lbas) <= MAX_ENTRIES, f"test setup: {len(lbas)} entries in one command"
        command = await self.env.io(opcode, lbas, datas, **options)
        self.submitted.append(command)
        return command

    async def write(self, lbas, **options):
        return await self.io(OPC_VECTOR_WRITE, lbas, self.env.payload(len(lbas)), **options)

    async def chunk_reset(self, lbas, **options):
        return await self.io(OPC_CHUNK_RESET, lbas, **options)

    async def wait_until(self, condition, limit, message):
        start = cycle_now()
        while not condition():
            if cycle_now() - start > limit:
                self.env.fail(message)
            await cycles(50)

    # DIE HOLD
    # A die is held busy by the program of one word line of another chunk,
    # so the ops queued behind it are all ready when it is released.
    async def hold_die(self, channel, lun, chunk=BLOCKER_CHUNK):
        env = self.env
        die = env.nand.die(channel, lun)
        start = env.model.chunk(env.index(channel, lun, chunk)).rp
        count = len(die.operations)
        command = await self.write(env.lbas(channel, lun, chunk, start, WL), wait=False)
        die.stuck_kinds.add("program")
        await self.wait_until(lambda: len(die.operations) > count, REACH_LIMIT,
                              f"the program that holds die {channel}.{lun} never reached it")
        die.stuck_kinds.discard("program")
        self.held_die = die
        return command

    def release_die(self):
        released = cycle_now()
        self.held_die.busy_until = released
        self.env.log.info("%s released at cycle %d", self.held_die.name, released)
        if self.held_die not in self.logged_dies:
            self.logged_dies.append(self.held_die)
            cocotb.start_soon(self.log_operations(self.held_die))
        return released

    async def log_operations(self, die):
        """Log the die's programs and erases as they start, for the reader of a failed run."""
        logged = self.marks[(die.channel, die.lun)]
        while True:
            for operation in die.operations[logged:]:
                self.env.log.info("%s: %s at cycle %d", die.name, self.describe(operation), operation.cycle)
            logged = len(die.operations)
            await cycles(500)

    async def wait_fills(self, command, settle=FILL_SETTLE):
        """Wait until the host has returned every byte of a write's data."""
        ranges = command.data.ranges()
        length = command.data.length
        await self.wait_until(lambda: self.delivered.delivered(ranges) >= length, REACH_LIMIT,
                              f"{command}: the controller did not read all of its data")
        if settle:
            await cycles(settle)

    def hold_sector(self, command, index):
        """Keep the last 256 bytes of one entry's data from arriving."""
        address, length = command.data.segments[index]
        self.held.hold(address + length - 256, address + length)

    # BUS OBSERVATIONS
    def operations(self, channel, lun):
        die = self.env.nand.die(channel, lun)
        return die.operations[self.marks[(channel, lun)]:]

    def chunk_operations(self, channel, lun, block):
        return [operation for operation in self.operations(channel, lun)
                if any(target[0] == block for target in operation.targets)]

    @staticmethod
    def describe(operation):
        return f"{operation.kind} of " + " and ".join(
            f"block {block} plane {plane}" + ("" if wordline is None else f" word line {wordline}")
            for block, plane, wordline, _ in operation.targets)

    def expect_operations(self, channel, lun, block, expected):
        """The ops of one block as (kind, planes, word line), in bus order."""
        seen = [(operation.kind, tuple(target[1] for target in operation.targets), operation.targets[0][2])
                for operation in self.chunk_operations(channel, lun, block)]
        if seen != expected:
            self.env.fail(f"die {channel}.{lun} block {block}: the bus carried {seen}, expected {expected}")

    def commands_to(self, channel, lun, byte, since):
        return [cycle for cycle, index, number, value in self.nand_commands
                if (index, number, value) == (channel, lun, byte) and cycle >= since]

    # PAIRING RULE
    def check_order(self):
        """Every die took its programs and erases in check order, and paired only neighbours.

        The offline record's own programs are left out, since no command checks them.
        """
        env = self.env
        build = env.build
        order = {}
        for command in self.submitted:
            expectation = command.expect
            if expectation is None or expectation.command_status is not None:
                continue
            seen = set()
            for entry in expectation.entries:
                if command.opcode == OPC_VECTOR_WRITE and entry.wordline is not None:
                    key = ("program", entry.chunk, entry.wordline)
                elif command.opcode == OPC_CHUNK_RESET and entry.chunk is not None and \
                        entry.allowed - {ST_ABORT_SQ_DELETED} not in ({ST_INVALID_RESET}, {ST_LBA_OUT_OF_RANGE}):
                    key = ("erase", entry.chunk, None)
                else:
                    continue
                if key not in seen:
                    seen.add(key)
                    order.setdefault(entry.chunk // build.chunks, []).append(key)
        pairs = 0
        for die in env.nand.all_dies():
            unit = die.channel * build.dies + die.lun
            checked = order.get(unit, [])
            last = -1
            for operation in self.operations(die.channel, die.lun):
                if all(target[0] == env.build.record_block for target in operation.targets):
                    continue
                keys = [(operation.kind, unit * build.chunks + 2 * block + plane, wordline)
                        for block, plane, wordline, _ in operation.targets]
                if any(key not in checked for key in keys):
                    env.fail(f"{die.name}: {self.describe(operation)} at cycle {operation.cycle} was never checked "
                             f"by a command of this test")
                # A chunk written again after its reset checks the same key
                # twice, so each op takes the first place after the last one.
                places = sorted(next((number for number in range(last + 1, len(checked)) if checked[number] == key),
                                     -1) for key in keys)
                if places[0] < 0:
                    env.fail(f"{die.name}: {self.describe(operation)} at cycle {operation.cycle} left after a "
                             f"younger op of the die")
                if operation.paired:
                    pairs += 1
                    if places[1] != places[0] + 1:
                        env.fail(f"{die.name}: {self.describe(operation)} paired ops {places[1] - places[0]} apart "
                                 f"in check order")
                last = places[-1]
        return pairs

    def expect_entries(self, command, failed, status):
        """Exactly the listed entries failed, the lowest with status."""
        bitmap = sum(1 << index for index in failed)
        self.expect_bitmap(command, bitmap)
        self.env.expect_status(command, status if failed else ST_SUCCESS)

    async def close(self, indices):
        self.held.detach()
        self.delivered.detach()
        await self.env.check_chunks(indices)
        pairs = self.check_order()
        self.env.log.info("%d two-plane operations in this test", pairs)
        await self.env.finish()


@pyuvm.test()
class PairsFormWhenBothReady(PlaneTest):
    async def body(self):
        env = self.env
        build = env.build
        channel, lun = 1 % build.channels, 1 % build.dies
        block = 4
        await self.begin()
        indices = [env.index(channel, lun, 2 * block + plane) for plane in (0, 1)]

        # BOTH WORD LINES FILLED WHILE THE DIE IS BUSY
        blocker = await self.hold_die(channel, lun)
        write = await self.write(pair_lbas(env, channel, lun, block, 1), wait=False)
        await self.wait_fills(write)
        self.release_die()
        await env.host.wait_all([blocker, write])
        self.expect_entries(write, [], None)
        self.expect_operations(channel, lun, block, [("program", (0, 1), 0)])

        # TWO WORD LINES OF EACH PLANE IN TURN
        blocker = await self.hold_die(channel, lun)
        write = await self.write(pair_lbas(env, channel, lun, block, 2, first=1), wait=False)
        await self.wait_fills(write)
        self.release_die()
        await env.host.wait_all([blocker, write])
        self.expect_entries(write, [], None)
        programs = [("program", (0, 1), wordline) for wordline in range(3)]
        self.expect_operations(channel, lun, block, programs)
        for first in (0, 2):
            command = await env.read(pair_lbas(env, channel, lun, block, 3 - first, first=first)[:2 * WL])
            self.expect_entries(command, [], None)

        # RESETS OF BOTH CHUNKS WHILE THE DIE IS BUSY
        blocker = await self.hold_die(channel, lun)
        reset = await self.chunk_reset([build.lba(channel, lun, 2 * block + plane, 0) for plane in (0, 1)],
                                       wait=False)
        await cycles(FILL_SETTLE)
        self.release_die()
        await env.host.wait_all([blocker, reset])
        self.expect_entries(reset, [], None)
        self.expect_operations(channel, lun, block, programs + [("erase", (0, 1), None)])
        for index in indices:
            await self.expect_chunk(index, CHUNK_FREE, 0)
        await self.close(indices + [env.index(channel, lun, BLOCKER_CHUNK)])


@pyuvm.test()
class AloneWhenPartnerNotReady(PlaneTest):
    async def body(self):
        env = self.env
        build = env.build
        channel, lun = 2 % build.channels, 0
        block = 6
        await self.begin()
        indices = [env.index(channel, lun, 2 * block + plane) for plane in (0, 1)]

        # THE PARTNER'S DATA IS HELD, SO THE HEAD GOES ALONE
        write = await self.write(pair_lbas(env, channel, lun, block, 1), ring=False, wait=False)
        self.hold_sector(write, 2 * WL - 1)
        await env.host.ring(1)
        await self.wait_until(lambda: self.chunk_operations(channel, lun, block), REACH_LIMIT,
                              "the plane 0 program waited for its partner")
        self.held.release()
        await write.done.wait()
        self.expect_entries(write, [], None)
        self.expect_operations(channel, lun, block, [("program", (0,), 0), ("program", (1,), 0)])

        # READY WORD LINES THAT ARE NOT NEIGHBOURS IN CHECK ORDER
        blocker = await self.hold_die(channel, lun)
        first = await self.write(env.lbas(channel, lun, 2 * block, WL, WL), wait=False)
        other = await self.write(env.lbas(channel, lun, 2 * (block + 1) + 1, 0, WL), wait=False)
        last = await self.write(env.lbas(channel, lun, 2 * block + 1, WL, WL), wait=False)
        for command in (first, other, last):
            await self.wait_fills(command, settle=0)
        await cycles(FILL_SETTLE)
        self.release_die()
        await env.host.wait_all([blocker, first, other, last])
        for command in (first, other, last):
            self.expect_entries(command, [], None)
        singles = [("program", (0,), 0), ("program", (1,), 0), ("program", (0,), 1), ("program", (1,), 1)]
        self.expect_operations(channel, lun, block, singles)
        self.expect_operations(channel, lun, block + 1, [("program", (1,), 0)])

        # A RESET OF ONE CHUNK
        reset = await self.chunk_reset([build.lba(channel, lun, 2 * block + 1, 0)])
        self.expect_entries(reset, [], None)
        self.expect_operations(channel, lun, block, singles + [("erase", (1,), None)])
        indices.append(env.index(channel, lun, 2 * (block + 1) + 1))
        await self.close(indices + [env.index(channel, lun, BLOCKER_CHUNK)])


@pyuvm.test()
class ReadsOvertakeQueuedPair(PlaneTest):
    guard = 2
    reads = 8

    async def body(self):
        env = self.env
        build = env.build
        channel, lun = 5 % build.channels, 2 % build.dies
        block = 8
        vendor = env.functional_vendor()
        vendor[REG_READ_GUARD] = self.guard
        await self.begin(vendor=vendor)
        indices = [env.index(channel, lun, 2 * block + plane) for plane in (0, 1)]

        # A READY PAIR AND READS QUEUED BEHIND A READ THAT HOLDS THE DIE
        # A read holds the die here, because a program would keep the pair
        # from being ready until its status is in, and reads could go first
        # in that gap.
        die = env.nand.die(channel, lun)
        count = len(env.scoreboard.page_reads.get((channel, lun, READ_CHUNK // 2, 0, 2), ()))
        die.stuck_kinds.add("read")
        blocker = await env.read([build.lba(channel, lun, READ_CHUNK, 8)], wait=False)
        await self.wait_until(lambda: len(env.scoreboard.page_reads.get((channel, lun, READ_CHUNK // 2, 0, 2), ()))
                              > count, REACH_LIMIT, "the read that holds the die never reached it")
        die.stuck_kinds.discard("read")
        self.held_die = die
        write = await self.write(pair_lbas(env, channel, lun, block, 1), wait=False)
        await self.wait_fills(write)
        sectors = [(number * 4 * 5) % (READ_WORDLINES * WL) for number in range(self.reads)]
        reads = [await env.read([build.lba(channel, lun, READ_CHUNK, sector)], wait=False) for sector in sectors]
        await cycles(FILL_SETTLE)
        released = self.release_die()
        await env.host.wait_all([blocker, write] + reads)
        self.expect_entries(blocker, [], None)
        self.expect_entries(write, [], None)
        for command in reads:
            self.expect_entries(command, [], None)
        self.expect_operations(channel, lun, block, [("program", (0, 1), 0)])

        # AT MOST READ_GUARD READS BEFORE THE PAIR, AT LEAST ONE
        start = self.commands_to(channel, lun, NAND_PROGRAM_1, released)[0]
        confirms = self.commands_to(channel, lun, NAND_READ_2, released)
        ahead = len([cycle for cycle in confirms if cycle < start])
        env.log.info("%d of %d queued reads went ahead of the pair (READ_GUARD %d)", ahead, len(confirms),
                     self.guard)
        if not 1 <= ahead <= self.guard:
            env.fail(f"{ahead} reads went to the die ahead of the ready pair, READ_GUARD is {self.guard}")
        if len(confirms) < self.reads:
            env.fail(f"{len(confirms)} page reads reached the die for {self.reads} queued reads")
        await self.close(indices)


@pyuvm.test()
class PartnerDataFailed(PlaneTest):
    async def body(self):
        env = self.env
        build = env.build
        await self.begin()
        indices = []

        for failing, channel, lun, block in ((1, 6 % build.channels, 3 % build.dies, 10),
                                             (0, 6 % build.channels, 2 % build.dies, 12)):
            # SLVERR ON ONE SECTOR OF ONE PLANE'S WORD LINE
            # A host error stops the rest of its command's data, so the
            # failing word line is the later one of a command or a command
            # of its own.
            blocker = await self.hold_die(channel, lun)
            lbas = [env.lbas(channel, lun, 2 * block + plane, 0, WL) for plane in (0, 1)]
            if failing:
                writes = [await self.write(lbas[0] + lbas[1], wait=False, ring=False, write_data_errors={WL + 5})]
                bad_write, bad_entry, good_ranges = writes[0], WL + 5, writes[0].data.ranges()[:WL]
            else:
                writes = [await self.write(lbas[0], wait=False, ring=False, write_data_errors={5}),
                          await self.write(lbas[1], wait=False, ring=False)]
                bad_write, bad_entry, good_ranges = writes[0], 5, writes[1].data.ranges()
            address, _ = bad_write.data.segments[bad_entry]
            error = env.host_axi.add_error(address + 1024, address + 2048, RESP_SLVERR)
            await env.host.ring(1)
            await self.wait_until(lambda: error.hits and self.delivered.delivered(good_ranges) >= WL * SECTOR_BYTES,
                                  REACH_LIMIT, "the failing sector or the other plane's data was never read")
            await cycles(FILL_SETTLE)
            self.release_die()
            await env.host.wait_all([blocker] + writes)
            env.host_axi.clear_errors()

            # THE OTHER PLANE GOES ALONE, THE FAILED WORD LINE NEVER REACHES THE DIE
            if failing:
                self.expect_entries(writes[0], list(range(WL, 2 * WL)), ST_DATA_XFER_ERROR)
            else:
                self.expect_entries(writes[0], list(range(WL)), ST_DATA_XFER_ERROR)
                self.expect_entries(writes[1], [], None)
            self.expect_operations(channel, lun, block, [("program", (1 - failing,), 0)])
            bad, good = (env.index(channel, lun, 2 * block + plane) for plane in (failing, 1 - failing))
            indices += [bad, good, env.index(channel, lun, BLOCKER_CHUNK)]
            await self.expect_chunk(bad, CHUNK_FREE, 0)
            await self.expect_chunk(good, CHUNK_OPEN, WL)

            # THE FAILED CHUNK TAKES ITS WORD LINE AGAIN
            write = await self.write(lbas[failing])
            self.expect_entries(write, [], None)
        await self.close(indices)


@pyuvm.test()
class ResetInsidePair(PlaneTest):
    async def body(self):
        env = self.env
        build = env.build
        channel, lun = 0, 1 % build.dies
        block = 14
        await self.begin()
        indices = [env.index(channel, lun, 2 * block + plane) for plane in (0, 1)]

        # rst_n AFTER PLANE 0's FIRST PAGE OF THE PAIR
        blocker = await self.hold_die(channel, lun)
        write = await self.write(pair_lbas(env, channel, lun, block, 1), wait=False)
        await self.wait_fills(write)
        released = self.release_die()
        await blocker.done.wait()
        self.expect_entries(blocker, [], None)
        await self.wait_until(lambda: self.commands_to(channel, lun, NAND_PROGRAM_PLANE_NEXT, released),
                              REACH_LIMIT, "the pair never reached its first 11h")
        await env.regs.master.wait()
        await env.reset(clear_port=False)
        await env.bring_up(pairs=1)

        # THE DIE DROPPED THE UNFINISHED PAIR, SO BOTH CHUNKS ARE FREE
        self.expect_operations(channel, lun, block, [])
        for index in indices:
            await self.expect_chunk(index, CHUNK_FREE, 0)
        await env.check_chunks(indices + [env.index(channel, lun, BLOCKER_CHUNK)])
        for plane in (0, 1):
            command = await self.write(env.lbas(channel, lun, 2 * block + plane, 0, WL))
            self.expect_entries(command, [], None)
        command = await env.read(pair_lbas(env, channel, lun, block, 1))
        self.expect_entries(command, [], None)
        await self.close(indices + [env.index(channel, lun, BLOCKER_CHUNK)])
