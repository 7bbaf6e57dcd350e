import struct

import pyuvm

from tb.config import (CHUNK_CLOSED, CHUNK_OFFLINE, CHUNK_STATE_NAMES, LID_CHUNK_INFO, REG_CC, REG_CSTS,
                       REG_TIMEOUT_PROG, SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE, ST_INVALID_RESET, WORDLINES_PER_BLOCK,
                       ST_OFFLINE_CHUNK, ST_SUCCESS, ST_UNWRITTEN, ST_WRITE_FAULT, ST_WRITE_NEXT_UNIT, status_name)
from tb.logs import LID_SMART, LogAgent
from tb.record import last_programmed, media_record
from tb.ticker import cycle_now
from test_fail_paths import FailPathTest, cycles

WL = SECTORS_PER_WORDLINE
TIMEOUT = 20_000
RECORD_QUIET = 5_000
SHUTDOWN_LIMIT = 1_500_000
LONG_CHUNK = 40          # 61 word lines in the image
FULL_CHUNK = 41          # 64 word lines in the image


def suite_media(env):
    build = env.build
    env.preload([(build.channels - 1, 0, LONG_CHUNK, 61), (build.channels - 1, 0, FULL_CHUNK, 64)])


class RecordTest(FailPathTest):
    watchdog_cycles = 4_000_000

    async def state_of(self, index):
        command, data = await self.env.host.get_log(LID_CHUNK_INFO, 32 * index, 32)
        if command.status:
            self.env.fail(f"chunk log read of chunk {index} failed with {status_name(command.status)}")
        start, _, pointer = struct.unpack_from("<QQQ", data, 8)
        return data[0], pointer - start

    async def expect_state(self, index, state):
        seen, _ = await self.state_of(index)
        if seen != state:
            self.env.fail(f"chunk {index}: the log reports {CHUNK_STATE_NAMES.get(seen, hex(seen))}, expected "
                          f"{CHUNK_STATE_NAMES[state]}")

    async def wait_records(self):
        """Record writes follow their events without a command, so wait for the buses to rest."""
        await self.env.wait_nand_idle(quiet=RECORD_QUIET)

    def expect_record(self, unit, chunks):
        seen = self.env.scoreboard.media_programs.last_record(unit)
        if seen != set(chunks):
            self.env.fail(f"unit {unit}: the last record written holds chunks {sorted(seen or ())}, expected "
                          f"{sorted(chunks)}")

    def expect_no_record_op(self, unit, since):
        """The unit timed out at cycle since: no record op reaches it, every other unit records the new mask."""
        env = self.env
        build = env.build
        scoreboard = env.scoreboard
        address = (unit // build.dies, unit % build.dies)
        late = [f"program of plane {plane} word line {wordline}"
                for channel, lun, block, plane, wordline, _, cycle in scoreboard.programs
                if (channel, lun, block) == (*address, build.record_block) and cycle > since]
        late += [f"erase of plane {plane}" for channel, lun, block, plane, _, cycle in scoreboard.erases
                 if (channel, lun, block) == (*address, build.record_block) and cycle > since]
        if late:
            env.fail(f"die {address[0]}.{address[1]} timed out, yet record ops reached it later: {late}")
        masks = scoreboard.media_programs.masks
        marked = {other for other, mask, cycle in masks if cycle > since and unit in mask}
        missing = sorted(set(range(build.units)) - {unit} - marked)
        if missing:
            env.fail(f"units {missing} took no record write with unit {unit} in its retired die mask after the "
                     f"timeout")

    async def expect_retired(self, unit):
        """After rst_n the model and the log hold every chunk of the unit but its record chunks offline at WP 768."""
        env = self.env
        build = env.build
        model = env.model
        if unit not in model.scan_retired:
            env.fail(f"no valid record copy after rst_n holds unit {unit} in its retired die mask")
        indices = [unit * build.chunks + number for number in range(build.chunks)]
        wrong = [index for index in indices if index % build.chunks not in build.record_chunks
                 and (model.chunk(index).state, model.chunk(index).wp) != (CHUNK_OFFLINE, SECTORS_PER_CHUNK)]
        if wrong:
            env.fail(f"unit {unit}: the model rebuilds chunks {wrong[:8]} of the retired die other than offline "
                     f"with WP {SECTORS_PER_CHUNK}")
        await env.check_chunks(indices)

    def rebuilt_chunks(self):
        """Chunks that the rebuild takes offline with a cause 4 entry, from the media and the model."""
        env = self.env
        build = env.build
        chunks = set(env.model.retired_chunks)
        for die in env.nand.all_dies():
            unit = die.channel * build.dies + die.lun
            if unit not in env.model.retired:
                chunks.update(unit * build.chunks + number for number in media_record(die)
                              if number not in build.record_chunks)
        return sorted(chunks)


@pyuvm.test()
class OfflineRecordAcrossReset(RecordTest):
    fresh = True

    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        vendor = env.functional_vendor()
        vendor[REG_TIMEOUT_PROG] = TIMEOUT
        await env.start(pairs=2, vendor=vendor)
        failing = (0, 0, 10)
        erasing = (1 % build.channels, 0, 11)
        stuck = (2 % build.channels, build.dies - 1, 12)
        neighbour = (*stuck[:2], 13)
        units = {name: target[0] * build.dies + target[1]
                 for name, target in (("failing", failing), ("erasing", erasing), ("stuck", stuck))}

        # PROGRAM FAILURE, ERASE FAILURE
        env.nand.die(*failing[:2]).program_failures.add((failing[2] // 2, failing[2] % 2, 1))
        command = await env.write(env.lbas(*failing, 0, 2 * WL), env.payload(2 * WL))
        self.expect(command, ST_WRITE_FAULT, ((1 << WL) - 1) << WL)
        command = await env.write(env.lbas(*erasing, 0, WL), env.payload(WL))
        self.expect(command, ST_SUCCESS, 0)
        env.nand.die(*erasing[:2]).erase_failures.add((erasing[2] // 2, erasing[2] % 2))
        command = await env.chunk_reset([build.lba(*erasing, 0)])
        self.expect(command, ST_WRITE_FAULT, 1)

        # CC.EN CLEARED WHILE THE RECORD WRITES ARE STILL TO COME
        await env.host.disable()
        await env.bring_up(vendor, pairs=2, scan=False)

        # A PROGRAM THAT STAYS BUSY PAST ITS TIMEOUT, THEN THE DIE ANSWERS AGAIN
        for target in (stuck, neighbour):
            command = await env.write(env.lbas(*target, 0, WL), env.payload(WL))
            self.expect(command, ST_SUCCESS, 0)
        die = env.nand.die(*stuck[:2])
        env.model.die_stuck(units["stuck"])
        # The die is ready again soon after the timeout, yet it is retired and
        # takes no record op.
        trigger = die.stick("program", match=lambda detail: detail == (stuck[2] // 2, stuck[2] % 2, 1),
                            cycles=TIMEOUT + 1000)
        command = await env.write(env.lbas(*stuck, WL, WL), env.payload(WL))
        self.expect(command, ST_WRITE_FAULT, (1 << WL) - 1)
        env.model.die_timeout(units["stuck"])
        await self.wait_records()
        self.expect_record(units["failing"], {failing[2]})
        self.expect_record(units["erasing"], {erasing[2]})
        self.expect_no_record_op(units["stuck"], trigger.fired_cycle)

        # RST_N, THE REBUILD READS THE RECORD
        die.unstick(cycle_now())
        await env.reset()
        await env.bring_up(pairs=2)
        env.model.power_on_scan()
        for target in (failing, erasing):
            await self.expect_state(env.index(*target), CHUNK_OFFLINE)
        command = await env.write(env.lbas(*failing, WL, WL), env.payload(WL))
        self.expect(command, ST_OFFLINE_CHUNK, (1 << WL) - 1)

        # THE RECORD BLOCK IS OFFLINE ON EVERY UNIT
        for unit in range(build.units):
            for number in build.record_chunks:
                await self.expect_state(unit * build.chunks + number, CHUNK_OFFLINE)
        first = build.chunk_address(0)[:2]
        command = await env.write(env.lbas(*first, build.record_chunks[0], 0, WL), env.payload(WL))
        self.expect(command, ST_OFFLINE_CHUNK, (1 << WL) - 1)
        command = await env.chunk_reset([build.lba(*first, number, 0) for number in build.record_chunks])
        self.expect(command, ST_INVALID_RESET, 0b11)

        # OTHER CHUNKS OF THE SAME DIES ARE UNTOUCHED
        for target in (failing, erasing):
            command = await env.write(env.lbas(*target[:2], 15, 0, WL), env.payload(WL))
            self.expect(command, ST_SUCCESS, 0)
        await env.check_chunks([env.index(*target[:2], 15) for target in (failing, erasing)])

        # EVERY CHUNK OF THE DIE THAT TIMED OUT
        if env.scoreboard.media_programs.last_record(units["stuck"]) is not None:
            env.fail(f"unit {units['stuck']} took a record write, though it timed out before any of its chunks "
                     f"went offline")
        for target in (stuck, neighbour):
            await self.expect_chunk(env.index(*target), CHUNK_OFFLINE, SECTORS_PER_CHUNK)
        await self.expect_retired(units["stuck"])
        await env.finish()


@pyuvm.test()
class ShutdownPaddingAcrossReset(RecordTest):
    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        suite_media(env)
        await env.start(pairs=2)
        long_target = (build.channels - 1, 0, LONG_CHUNK)
        full_target = (build.channels - 1, 0, FULL_CHUNK)
        written = {(0, 0, 20): 1, (1 % build.channels, 1 % build.dies, 21): 2, (2 % build.channels, 0, 22): 5}
        failing = (3 % build.channels, 0, 23)
        late = (4 % build.channels, 0, 24)

        # OPEN CHUNKS WITH UNSAFE WORD LINES, ONE OFFLINE, ONE NEARLY FULL
        commands = [await env.write(env.lbas(*target, 0, count * WL), env.payload(count * WL), wait=False)
                    for target, count in written.items()]
        commands.append(await env.write(env.lbas(*long_target, 61 * WL, WL), env.payload(WL), wait=False))
        env.nand.die(*failing[:2]).program_failures.add((failing[2] // 2, failing[2] % 2, 1))
        failed = await env.write(env.lbas(*failing, 0, 2 * WL), env.payload(2 * WL), wait=False)
        await host.wait_all(commands + [failed])
        for command in commands:
            self.expect(command, ST_SUCCESS, 0)
        self.expect(failed, ST_WRITE_FAULT, ((1 << WL) - 1) << WL)
        written[long_target] = 62
        written[failing] = 1

        # A WRITE STILL IN FLIGHT WHEN CC.SHN IS WRITTEN
        fetches = len(host.fetch_log)
        pending = await env.write(env.lbas(*late, 0, WL), env.payload(WL), wait=False)
        while not any(sqid == 1 for _, sqid, _, _, _ in host.fetch_log[fetches:]):
            await cycles(20)
        written[late] = 1
        control = await env.regs.read(REG_CC)
        await env.regs.write(REG_CC, (control & ~(3 << 14)) | (1 << 14))
        await pending.done.wait()
        self.expect(pending, ST_SUCCESS, 0)
        env.model.shutdown_padding()
        expected_padding = set(env.model.padding_expected)
        start = cycle_now()
        while (await env.regs.read(REG_CSTS)) >> 2 & 3 != 2:
            if cycle_now() - start > SHUTDOWN_LIMIT:
                env.fail(f"CSTS.SHST not complete {SHUTDOWN_LIMIT} cycles after CC.SHN")
            await cycles(500)
        env.log.info("normal shutdown with padding took %d cycles", cycle_now() - start)
        if env.model.padding_expected:
            env.fail(f"SHST reads complete, but these word lines were never padded (chunk, word line): "
                     f"{sorted(env.model.padding_expected)}")
        padded = {index for index, _ in expected_padding}
        wanted = {env.index(*target) for target in written if target != failing}
        if padded != wanted:
            env.fail(f"the model padded chunks {sorted(padded)}, the test wrote open chunks {sorted(wanted)}")

        # EVERY DATA WORD LINE IS SAFE ON THE MEDIA
        for target, count in written.items():
            if target == failing:
                continue
            die = env.nand.die(*target[:2])
            last = last_programmed(die, target[2] // 2, target[2] % 2)
            if last < min(count + 2, WORDLINES_PER_BLOCK - 1):
                env.fail(f"chunk {env.index(*target)}: data ends at word line {count - 1} and the last programmed "
                         f"word line is {last} when SHST reads complete, so its data is not safe")

        # POWER LOSS, THE BUFFER IS GONE
        await env.reset(power_cut=True)
        env.dram.data[:] = bytes([0x5A]) * len(env.dram.data)
        await env.bring_up(pairs=2)
        env.model.power_on_scan()

        # EVERY ACKNOWLEDGED SECTOR READS BACK FROM A CLOSED CHUNK
        # The chunks lie on different channels, so their reads go out together.
        reads = []
        for target, count in written.items():
            index = env.index(*target)
            if target == failing:
                await self.expect_state(index, CHUNK_OFFLINE)
                continue
            await self.expect_chunk(index, CHUNK_CLOSED, count * WL)
            sectors = list(range(count * WL))
            if target == long_target:
                sectors = list(range(0, 58 * WL, 37)) + list(range(58 * WL, 62 * WL))
            for position in range(0, len(sectors), 64):
                reads.append(await env.read([build.lba(*target, sector) for sector in sectors[position:position + 64]],
                                            wait=False))
        await host.wait_all(reads)
        for command in reads:
            self.expect(command, ST_SUCCESS, 0)

        # NOTHING PAST THE DATA
        for target, count in written.items():
            if target == failing:
                continue
            if count * WL < SECTORS_PER_CHUNK:
                command = await env.read([build.lba(*target, count * WL)])
                self.expect(command, ST_UNWRITTEN, 1)
            command = await env.write(env.lbas(*target, count * WL, WL), env.payload(WL))
            self.expect(command, ST_WRITE_NEXT_UNIT, (1 << WL) - 1)
        await self.expect_chunk(env.index(*full_target), CHUNK_CLOSED, SECTORS_PER_CHUNK)

        # A PADDED CHUNK IS RESET AND WRITTEN AGAIN
        target = (0, 0, 20)
        command = await env.chunk_reset([build.lba(*target, 0)])
        self.expect(command, ST_SUCCESS, 0)
        command = await env.write(env.lbas(*target, 0, WL), env.payload(WL))
        self.expect(command, ST_SUCCESS, 0)
        await env.check_chunks([env.index(*target) for target in written] + [env.index(*full_target)])
        await env.finish(reusable=False)


@pyuvm.test()
class UnsafeShutdownDuringPadding(RecordTest):
    """CC.EN cleared while a normal shutdown pads: queued padding still ends, and the chunk table stays exact."""

    # The SMART log it reads starts from zero, so the controller of an
    # earlier test is not taken over.
    fresh = True

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        agent = LogAgent(env)
        await env.start(pairs=2)
        written = {(0, 0, 30): 1, (1 % build.channels, 1 % build.dies, 31): 2, (2 % build.channels, 0, 32): 4,
                   (3 % build.channels, 2 % build.dies, 33): 1, (3 % build.channels, 2 % build.dies, 34): 3}
        late = [(4 % build.channels, 0, 35), (5 % build.channels, 3 % build.dies, 36)]

        # OPEN CHUNKS, THEN WRITES AND READS STILL IN FLIGHT AT CC.SHN
        commands = [await env.write(env.lbas(*target, 0, count * WL), env.payload(count * WL), wait=False)
                    for target, count in written.items()]
        await host.wait_all(commands)
        for command in commands:
            self.expect(command, ST_SUCCESS, 0)
        fetches = len(host.fetch_log)
        pending = [await env.write(env.lbas(*target, 0, WL), env.payload(WL), wait=False, sqid=2)
                   for target in late]
        pending += [await env.read(env.lbas(*target, 0, WL), wait=False) for target in written]
        while sum(count for _, sqid, _, count, _ in host.fetch_log[fetches:] if sqid) < len(pending):
            await cycles(20)
        control = await env.regs.read(REG_CC)
        await env.regs.write(REG_CC, (control & ~(3 << 14)) | (1 << 14))

        # CC.EN CLEARED ONCE THE FIRST PADDING PROGRAM IS ON A DIE
        paddings = env.scoreboard.media_programs.paddings
        started = cycle_now()
        while not paddings:
            if (await env.regs.read(REG_CSTS)) >> 2 & 3 == 2:
                env.fail("SHST read complete before any padding program was seen")
            if cycle_now() - started > SHUTDOWN_LIMIT:
                env.fail(f"no padding program {SHUTDOWN_LIMIT} cycles after CC.SHN")
            await cycles(100)
        for command in pending:
            if not command.done.is_set():
                env.fail(f"{command} had not completed when padding began")
            self.expect(command, ST_SUCCESS, 0)
        status = await env.regs.read(REG_CSTS)
        if status >> 2 & 3 != 1:
            env.fail(f"CSTS 0x{status:x} while the padding runs, expected SHST 01")
        await host.disable()
        await env.wait_nand_idle(quiet=5_000)

        # PADDING ALREADY QUEUED ENDED, EACH CHUNK IS PADDED WHOLE OR NOT AT ALL
        padded = {}
        for index, wordline, passed, _ in paddings:
            padded.setdefault(index, []).append(wordline)
            if not passed:
                env.fail(f"padding of word line {wordline} of chunk {index} failed")
        for target, count in list(written.items()) + [(target, 1) for target in late]:
            index = env.index(*target)
            if index in padded and padded[index] != [count, count + 1, count + 2]:
                env.fail(f"chunk {index} with data up to word line {count - 1} was padded at word lines "
                         f"{padded[index]}")
        env.log.info("chunks padded before the disable ended: %s", sorted(padded))

        # THE CHUNK TABLE AFTER THE NEXT ENABLE
        await env.bring_up(pairs=2, scan=False)
        indices = [env.index(*target) for target in list(written) + late]
        await env.check_chunks(indices)
        for target, count in list(written.items()) + [(target, 1) for target in late]:
            command = await env.read(env.lbas(*target, 0, count * WL))
            self.expect(command, ST_SUCCESS, 0)
        await agent.check_log(LID_SMART, 0, 192)
        await env.finish()
