import struct

import cocotb
import pyuvm

from tb.config import (CHUNK_CLOSED, CHUNK_FREE, CHUNK_OFFLINE, CHUNK_OPEN, CHUNK_STATE_NAMES, LID_CHUNK_INFO,
                       SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE, ST_SUCCESS, ST_WRITE_FAULT, status_name)
from tb.ticker import cycle_now
from test_fail_paths import cycles
from test_record import RecordTest

WL = SECTORS_PER_WORDLINE
RACE_WINDOW = 1_000      # cycles either side of a record program that count as meeting it
DESCRIPTOR = 32
LOG_SPAN = 128           # descriptors in one 4 KiB read of the chunk log
LOAD_UNITS = 32

# CHUNK ROLES
# Each role has a block of its own, so no two of them pair in a two-plane op.
# Odd units take them in the upper half of the die, so the records set bits
# in high bitmap words on builds with more chunks.
CLOSED = 2
OPEN_SHORT = 4           # open in the image with 1 to 5 word lines
OPEN_LONG = 6            # open in the image with 10 to 16 word lines, one more written on some dies
RESET_CLOSED = 8
RESET_OPEN = 10
ERASE_FAILS = 12
PROGRAM_FAILS = 14
LATE_ERASE_FAILS = 16
NEW_OPEN = 22
UNTOUCHED = 24


def after_reset(state, wp):
    """A chunk's state and WP after rst_n once its record writes have ended, from the state before."""
    if state == CHUNK_OFFLINE:
        return CHUNK_OFFLINE, 0
    return state, wp


class RecordWatch:
    """Record programs of each die: the cycle each one starts its data input, and hooks on the first."""

    def __init__(self, env, start_hook, end_hook):
        self.env = env
        self.start_hook = start_hook
        self.end_hook = end_hook
        self.starts = {}
        self.ends = {}
        self.active = True
        env.events.listeners.append(self)

    def unit(self, die):
        return die.channel * self.env.build.dies + die.lun

    def program_page(self, die, block, plane, page):
        if block != self.env.build.record_block or page % 3:
            return
        unit = self.unit(die)
        self.starts.setdefault(unit, []).append(cycle_now())
        if self.active and len(self.starts[unit]) == 1:
            self.start_hook(unit)

    def program(self, die, block, plane, wordline, datas, passed, cycle):
        if block != self.env.build.record_block:
            return
        unit = self.unit(die)
        self.ends.setdefault(unit, []).append(cycle)
        if self.active and len(self.ends[unit]) == 1:
            self.end_hook(unit)

    def windows(self, unit):
        """(start, end) of every record program of the unit, end being its confirm."""
        return list(zip(self.starts.get(unit, []), self.ends.get(unit, [])))


@pyuvm.test()
class RecordsUnderLoad(RecordTest):
    """Record writes on every die meet writes, resets and more failures of the same dies, then rst_n.

    Every die of the load takes an erase failure at once, so record writes
    queue on the whole device. Half the dies get their resets with the
    failure, the other half when their first record program starts, and some
    dies take a program failure, a second erase failure or host writes in the
    same window. After the records end, CC.EN is cleared, rst_n is asserted,
    and the rebuild must give every chunk the state and WP it had, offline
    ones at WP 0.
    """

    fresh = True
    watchdog_cycles = 6_000_000

    def load_units(self):
        """Every unit of a build of up to 32, else two dies of every channel that cover every die position."""
        build = self.env.build
        if build.units <= LOAD_UNITS:
            return list(range(build.units))
        return sorted(channel * build.dies + lun for channel in range(build.channels)
                      for lun in {channel % build.dies, (channel + build.dies // 2) % build.dies})

    def number(self, unit, role):
        return role + (self.env.build.chunks // 2 if unit % 2 else 0)

    def role_plan(self, units):
        build = self.env.build
        image = []
        for unit in units:
            channel, lun = divmod(unit, build.dies)
            for role, wordlines in ((CLOSED, 64), (OPEN_SHORT, 1 + unit % 5), (OPEN_LONG, 10 + unit % 7),
                                    (RESET_CLOSED, 64), (RESET_OPEN, 3), (ERASE_FAILS, 2)):
                image.append((channel, lun, self.number(unit, role), wordlines))
        return image

    async def body(self):
        env = self.env
        build = env.build
        model = env.model
        units = self.load_units()
        env.preload(self.role_plan(units))
        await env.start(pairs=4, queue_size=64)
        for unit in units:
            channel, lun = divmod(unit, build.dies)
            for role, state in ((CLOSED, CHUNK_CLOSED), (OPEN_SHORT, CHUNK_OPEN), (OPEN_LONG, CHUNK_OPEN)):
                number = self.number(unit, role)
                if model.chunk(env.index(channel, lun, number)).state != state:
                    env.fail(f"test setup: the model does not rebuild chunk {number} of unit {unit} as "
                             f"{CHUNK_STATE_NAMES[state]}")
        commands = []
        queue = [0]

        def sqid():
            queue[0] += 1
            return 1 + queue[0] % 4

        async def submit(unit, role, kind):
            number = self.number(unit, role)
            channel, lun = divmod(unit, build.dies)
            target = (channel, lun, number)
            die = env.nand.die(channel, lun)
            if kind == "erase_fail":
                die.erase_failures.add((number // 2, number % 2))
                command = await env.chunk_reset([build.lba(*target, 0)], sqid=sqid(), wait=False)
            elif kind == "reset":
                command = await env.chunk_reset([build.lba(*target, 0)], sqid=sqid(), wait=False)
            elif kind == "program_fail":
                die.program_failures.add((number // 2, number % 2, 0))
                command = await env.write(env.lbas(*target, 0, WL), env.payload(WL, "fail", unit), sqid=sqid(),
                                          wait=False)
            else:
                start = model.chunk(env.index(*target)).rp
                command = await env.write(env.lbas(*target, start, WL), env.payload(WL, "load", unit),
                                          sqid=sqid(), wait=False)
            command.load = (unit, role, kind)
            commands.append(command)

        # Odd dies reset one chunk as their first record program starts and
        # one as it ends, so both erases meet the record op on the die queue.
        late = {unit: ([], []) for unit in units}
        for unit in units:
            kind = unit % 4
            if unit % 2:
                late[unit][0].append((RESET_CLOSED, "reset"))
                late[unit][1].append((RESET_OPEN, "reset"))
            if kind == 1:
                late[unit][0].append((OPEN_LONG, "write"))
            elif kind == 2:
                late[unit][0].append((LATE_ERASE_FAILS, "erase_fail"))
        hooked = []

        async def late_commands(unit, phase):
            for role, kind in late[unit][phase]:
                await submit(unit, role, kind)
            hooked.append((unit, phase))

        def record_started(unit):
            if unit in late:
                cocotb.start_soon(late_commands(unit, 0))

        def record_ended(unit):
            if unit in late:
                cocotb.start_soon(late_commands(unit, 1))

        watch = RecordWatch(env, record_started, record_ended)

        # EVERY DIE FAILS AN ERASE, SOME WITH RESETS, WRITES AND A PROGRAM FAILURE BESIDE IT
        for unit in units:
            await submit(unit, ERASE_FAILS, "erase_fail")
            if unit % 2 == 0:
                await submit(unit, RESET_CLOSED, "reset")
                await submit(unit, RESET_OPEN, "reset")
            if unit % 4 == 0:
                await submit(unit, PROGRAM_FAILS, "program_fail")
            elif unit % 4 == 3:
                await submit(unit, NEW_OPEN, "write")
        start = cycle_now()
        while len(hooked) < 2 * len(units) or any(not command.done.is_set() for command in commands):
            if cycle_now() - start > 2_000_000:
                missing = sorted(set(units) - {unit for unit, phase in hooked if phase})
                env.fail(f"load did not end in 2,000,000 cycles: units {missing[:8]} had no record program, "
                         f"{sum(not command.done.is_set() for command in commands)} commands open")
            await cycles(500)
        watch.active = False
        await env.quiesce()
        await self.wait_records()
        env.log.info("load of %d commands ended after %d cycles", len(commands), cycle_now() - start)

        # EVERY COMMAND ENDED AS ITS ROLE SAYS
        outcomes = {"erase_fail": (ST_WRITE_FAULT, 1), "reset": (ST_SUCCESS, 0),
                    "program_fail": (ST_WRITE_FAULT, (1 << WL) - 1), "write": (ST_SUCCESS, 0)}
        for command in commands:
            status, bitmap = outcomes[command.load[2]]
            self.expect(command, status, bitmap)

        # RACES THAT THE LOAD REACHED
        met = []
        for command in commands:
            unit = command.load[0]
            if any(begin - RACE_WINDOW <= command.complete_cycle <= end + RACE_WINDOW
                   for begin, end in watch.windows(unit)):
                met.append(command.load)
        env.log.info("%d commands completed within %d cycles of a record program of their die: %s", len(met),
                     RACE_WINDOW, met)
        racing = [load for load in met if load[2] != "erase_fail"]
        if len(racing) < len(units) // 8:
            env.fail(f"test setup: only {len(racing)} of the resets and writes completed within {RACE_WINDOW} "
                     f"cycles of a record program of their die, expected at least {len(units) // 8}")

        # THE RECORDS HOLD EVERY CHUNK TAKEN OFFLINE
        offline = {}
        for unit in units:
            roles = {ERASE_FAILS} | ({PROGRAM_FAILS} if unit % 4 == 0 else set()) | (
                {LATE_ERASE_FAILS} if unit % 4 == 2 else set())
            offline[unit] = {self.number(unit, role) for role in roles}
            self.expect_record(unit, offline[unit])
            if len(watch.windows(unit)) < 1 + (unit % 4 == 2):
                env.fail(f"unit {unit}: {len(watch.windows(unit))} record programs, expected one for each "
                         f"failure that came after the last record started")

        # THE TABLE BEFORE RST_N
        indices = range(build.total_chunks)
        before = {}
        for index in indices:
            descriptor = model.descriptor(index)
            before[index] = (descriptor["state"], descriptor["wp"] - descriptor["slba"])
        for unit in units:
            channel, lun = divmod(unit, build.dies)
            roles = {RESET_CLOSED: (CHUNK_FREE, 0), RESET_OPEN: (CHUNK_FREE, 0), ERASE_FAILS: (CHUNK_OFFLINE, None),
                     CLOSED: (CHUNK_CLOSED, SECTORS_PER_CHUNK), UNTOUCHED: (CHUNK_FREE, 0)}
            if unit % 4 == 0:
                roles[PROGRAM_FAILS] = (CHUNK_OFFLINE, None)
            elif unit % 4 == 1:
                roles[OPEN_LONG] = (CHUNK_OPEN, (11 + unit % 7) * WL)
            elif unit % 4 == 2:
                roles[LATE_ERASE_FAILS] = (CHUNK_OFFLINE, None)
            else:
                roles[NEW_OPEN] = (CHUNK_OPEN, WL)
            for role, (state, wp) in roles.items():
                number = self.number(unit, role)
                seen = before[env.index(channel, lun, number)]
                if seen[0] != state or wp is not None and seen[1] != wp:
                    env.fail(f"unit {unit} chunk {number}: the model holds {CHUNK_STATE_NAMES[seen[0]]} at WP "
                             f"{seen[1]} after the load, expected {CHUNK_STATE_NAMES[state]}"
                             + (f" at WP {wp}" if wp is not None else ""))
        await self.check_table(indices)

        # CC.EN CLEARED, RST_N, THE REBUILD
        await env.host.disable()
        await env.reset()
        await env.bring_up(pairs=2)
        for index in indices:
            expected = after_reset(*before[index])
            descriptor = model.descriptor(index)
            if (descriptor["state"], descriptor["wp"] - descriptor["slba"]) != expected:
                env.fail(f"chunk {index}: the model rebuilds {CHUNK_STATE_NAMES[descriptor['state']]} at WP "
                         f"{descriptor['wp'] - descriptor['slba']}, expected {CHUNK_STATE_NAMES[expected[0]]} at "
                         f"WP {expected[1]} from the state before rst_n")
        await self.check_table(indices, before)

        # DATA OF OPEN CHUNKS, FROM THE HOST AND FROM THE IMAGE
        lbas = []
        for unit in units:
            channel, lun = divmod(unit, build.dies)
            roles = {0: [OPEN_SHORT], 1: [OPEN_LONG], 3: [NEW_OPEN]}.get(unit % 8, [])
            for number in [self.number(unit, role) for role in roles]:
                wp = before[env.index(channel, lun, number)][1]
                sectors = sorted({0, wp // 2} | set(range(wp - 3, wp)))
                lbas += [build.lba(channel, lun, number, sector) for sector in sectors]
        for position in range(0, len(lbas), 64):
            command = await env.read(lbas[position:position + 64])
            self.expect(command, ST_SUCCESS, 0)
        env.log.info("read back %d sectors of open chunks after rst_n", len(lbas))
        await env.finish(reusable=False)

    async def check_table(self, indices, before=None):
        """Every descriptor of the chunk log against the model, and against the state before rst_n when given."""
        env = self.env
        indices = list(indices)
        for first in range(indices[0], indices[-1] + 1, LOG_SPAN):
            count = min(LOG_SPAN, indices[-1] + 1 - first)
            command, data = await env.host.get_log(LID_CHUNK_INFO, first * DESCRIPTOR, count * DESCRIPTOR)
            if command.status:
                env.fail(f"chunk log read at chunk {first} failed with {status_name(command.status)}")
            for index in range(first, first + count):
                raw = data[(index - first) * DESCRIPTOR:(index - first + 1) * DESCRIPTOR]
                env.scoreboard.check_descriptor(index, raw)
                if before is None:
                    continue
                start, _, pointer = struct.unpack_from("<QQQ", raw, 8)
                expected = after_reset(*before[index])
                if (raw[0], pointer - start) != expected:
                    env.fail(f"chunk {index}: after rst_n the log reports "
                             f"{CHUNK_STATE_NAMES.get(raw[0], hex(raw[0]))} at WP {pointer - start}, expected "
                             f"{CHUNK_STATE_NAMES[expected[0]]} at WP {expected[1]} as before rst_n")
