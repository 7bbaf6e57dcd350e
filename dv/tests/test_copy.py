import random

import pyuvm

from tb import bch
from tb.config import (CHUNK_FREE, CHUNK_OFFLINE, CHUNK_OPEN, CODEWORD_DATA_BYTES, HOST_PAGE, PAGES_PER_WORDLINE,
                       REG_POLL_INTERVAL, REG_READ_GUARD, REG_RETRY_LEVELS, REG_RETRY_OFFSET, SECTORS_PER_PAGE,
                       SECTORS_PER_WORDLINE, ST_COPY_SOURCE_FAILED, ST_DATA_XFER_ERROR, ST_INVALID_FIELD,
                       ST_INVALID_NS, ST_INVALID_RESET, ST_LBA_OUT_OF_RANGE, ST_SUCCESS, ST_UNRECOVERED_READ,
                       ST_UNWRITTEN, ST_WRITE_FAULT, ST_WRITE_NEXT_UNIT, status_name)
from tb.nand import DieTiming
from test_review import ReviewTest, drain_bound

WL = SECTORS_PER_WORDLINE
SOURCE_CHUNK = 40
SOURCE_WORDLINES = 8
BACKPRESSURE = {"ar": 0.6, "aw": 0.6, "w": 0.7, "r_gap": 0.3}


def suite_media(env):
    # Every unit holds one written chunk in the image, so one scan at the
    # first test serves the suite. Tests never write or reset it.
    build = env.build
    return env.preload([(channel, lun, SOURCE_CHUNK, SOURCE_WORDLINES) for lun in range(build.dies)
                        for channel in range(build.channels)])


def page_of(sector):
    wordline, index = divmod(sector, WL)
    return wordline * PAGES_PER_WORDLINE + index // SECTORS_PER_PAGE, sector % SECTORS_PER_PAGE


class ProgramPages:
    """Page addresses of every program that reached a die, passed or not."""

    def __init__(self):
        self.pages = []

    def program_page(self, die, block, plane, page):
        self.pages.append((die.channel, die.lun, block, plane, page))

    def wordlines(self, channel, lun, chunk):
        return sorted({page // PAGES_PER_WORDLINE for group, pu, block, plane, page in self.pages
                       if (group, pu, block, plane) == (channel, lun, chunk // 2, chunk % 2)})


class CopyTest(ReviewTest):
    watchdog_cycles = 1_500_000

    def units(self):
        build = self.env.build
        return [(channel, lun) for lun in range(build.dies) for channel in range(build.channels)]

    def nand_source(self, unit, sector):
        channel, lun = unit
        return (self.env.build.lba(channel, lun, SOURCE_CHUNK, sector),
                self.env.model.image.sector_data(channel, lun, SOURCE_CHUNK, sector))

    def watch_dram(self):
        """A copy of every DRAM write beat from now on, to search for data that must never land."""
        shadow = bytearray(len(self.env.dram.data))

        def observe(address, payload, strobes, cycle, burst):
            shadow[address:address + len(payload)] = payload

        self.env.dram_axi.write_observers.append(observe)
        return shadow, observe

    def watch_programs(self):
        pages = ProgramPages()
        self.env.events.listeners.append(pages)
        return pages

    def expect_entries(self, command, statuses):
        """Bitmap and command status from a map of failing entry to its status."""
        bitmap = 0
        for index in statuses:
            bitmap |= 1 << index
        self.expect_bitmap(command, bitmap)
        self.env.expect_status(command, statuses[min(statuses)] if statuses else ST_SUCCESS)

    def check_paths(self, command):
        """A source below the safe pointer is read from its die, one above it is not."""
        env = self.env
        for entry in command.expect.entries:
            if command.completion.bitmap >> entry.index & 1 or entry.source is None:
                continue
            die, block, plane = env.model.die_of(entry.source_chunk)
            page, _ = page_of(entry.source_sector)
            reads = [cycle for cycle in env.scoreboard.page_reads.get((die.channel, die.lun, block, plane, page), ())
                     if command.submit_cycle <= cycle <= command.complete_cycle]
            if entry.source == "nand" and not reads:
                env.fail(f"{command}: source {entry.index} lies on a safe word line but no page read reached "
                         f"{die.name}")
            if entry.source == "buffer" and reads:
                env.fail(f"{command}: source {entry.index} lies on an unsafe word line but was read from {die.name}")

    async def check_copied(self, command, expected):
        """Read back every destination whose entry succeeded and compare it with its source."""
        env = self.env
        bitmap = command.completion.bitmap
        indices = [index for index in range(command.entries) if not bitmap >> index & 1]
        if not indices:
            return
        read = await env.read([command.destinations[index] for index in indices])
        self.expect_bitmap(read, 0)
        for position, index in enumerate(indices):
            if read.data.sector(position) != expected[index]:
                env.fail(f"{command}: destination {index} (lba 0x{command.destinations[index]:x}) does not hold "
                         f"the data of source {index}")

    async def write_sources(self, chunks, wordlines, sqid=1):
        """Write word lines that stay unsafe, so copies of them come from the buffer."""
        env = self.env
        data = {}
        commands = []
        for chunk in chunks:
            payload = env.payload(wordlines * WL, "source", *chunk)
            commands.append(await env.write(env.lbas(*chunk, 0, wordlines * WL), payload, sqid=sqid, wait=False))
            for sector, sector_data in enumerate(payload):
                data[(*chunk, sector)] = sector_data
        await env.host.wait_all(commands)
        for command in commands:
            env.expect_status(command, ST_SUCCESS)
        return data


@pyuvm.test()
class CopySizes(CopyTest):
    """Copies of 1, 12, 24 and 64 entries from NAND, the buffer and both, with backpressure."""

    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        await env.start(pairs=2)
        units = self.units()
        count = len(units)
        env.host_axi.set_backpressure(**BACKPRESSURE)
        env.dram_axi.set_backpressure(**BACKPRESSURE)

        buffered_units = units[::4]
        written = await self.write_sources([(*unit, 41) for unit in buffered_units], 2)

        def buffer_source(number, sector):
            channel, lun = buffered_units[number % len(buffered_units)]
            return build.lba(channel, lun, 41, sector), written[(channel, lun, 41, sector)]

        # ONE ENTRY: NEVER WHOLE WORD LINES, SO THE SOURCE IS NOT READ
        source, _ = self.nand_source(units[0], 5)
        die = env.nand.die(*units[0])
        key = (die.channel, die.lun, SOURCE_CHUNK // 2, SOURCE_CHUNK % 2, page_of(5)[0])
        reads_before = len(env.scoreboard.page_reads.get(key, ()))
        single = await env.copy([source], [build.lba(*units[1], 42, 0)])
        self.expect_entries(single, {0: ST_WRITE_NEXT_UNIT})
        if len(env.scoreboard.page_reads.get(key, ())) != reads_before:
            env.fail("the source of a copy whose destination failed its check was read")

        plans = []

        # TWELVE FROM NAND ON TWELVE UNITS, FOUR OF THEM IN ONE PAGE
        sources = [self.nand_source(units[2], sector) for sector in range(8, 12)]
        sources += [self.nand_source(units[(3 + number) % count], (17 * number + 3) % (SOURCE_WORDLINES * WL))
                    for number in range(8)]
        plans.append((sources, env.lbas(*units[3 % count], 42, 0, WL), {}))

        # TWELVE FROM THE BUFFER
        sources = [buffer_source(number, (7 * number + 1) % (2 * WL)) for number in range(WL)]
        plans.append((sources, env.lbas(*units[5 % count], 42, 0, WL), {}))

        # TWENTY-FOUR MIXED, ONE RUN OF TWO WORD LINES AND TWO RUNS ON TWO UNITS
        sources = [self.nand_source(units[(number * 5) % count], number * 3 % 90) if number % 2 else
                   buffer_source(number, number) for number in range(2 * WL)]
        plans.append((sources, env.lbas(*units[6 % count], 42, 0, 2 * WL), {}))
        sources = [buffer_source(number + 1, 2 * WL - 1 - number) if number % 3 == 0 else
                   self.nand_source(units[(number * 7 + 1) % count], 95 - number) for number in range(2 * WL)]
        plans.append((sources, env.lbas(*units[13 % count], 42, 0, WL) + env.lbas(*units[14 % count], 42, 0, WL),
                      {}))

        # SIXTY-FOUR OVER ALL UNITS: FIVE WORD LINES, THEN FOUR SECTORS THAT FAIL THE RUN RULE
        sources = []
        for number in range(64):
            unit = units[number % count]
            if number >= count and unit in buffered_units:
                sources.append(buffer_source(buffered_units.index(unit), (number * 11) % (2 * WL)))
            else:
                sources.append(self.nand_source(unit, (number * 13 + number // count) % (SOURCE_WORDLINES * WL)))
        destinations = []
        for run in range(5):
            destinations += env.lbas(*units[(7 + run) % count], 43, 0, WL)
        destinations += env.lbas(*units[12 % count], 43, 0, 4)
        plans.append((sources, destinations, {index: ST_WRITE_NEXT_UNIT for index in range(60, 64)}))

        commands = []
        for number, (sources, destinations, _) in enumerate(plans):
            commands.append(await env.copy([lba for lba, _ in sources], destinations, sqid=1 + number % 2,
                                           wait=False))
        await env.host.wait_all(commands)
        env.host_axi.set_backpressure()
        env.dram_axi.set_backpressure()

        # STATUS, SOURCE PATH AND DATA OF EVERY DESTINATION
        for command, (sources, destinations, statuses) in zip(commands, plans):
            self.expect_entries(command, statuses)
            self.check_paths(command)
            await self.check_copied(command, [data for _, data in sources])
        indices = {env.model.decode(lba)[0] for command in commands for lba in command.destinations}
        await env.check_chunks(indices)
        await env.finish()


@pyuvm.test()
class CopyCommandErrors(CopyTest):
    """List errors, the check order of source and destination, and PRPs that are never used."""

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        suite_media(env)
        await env.start(pairs=1)
        units = self.units()
        sources = [self.nand_source(units[number % len(units)], 40 + number) for number in range(2 * WL)]
        lbas = [lba for lba, _ in sources]
        target = (*units[-1], 44)

        # WHOLE-COMMAND FAILURES ON EITHER LIST
        destinations = env.lbas(*target, 0, WL)
        for side in (0, 1):
            address = env.lba_list(lbas[:WL] if side == 0 else destinations)
            content = env.host_memory.read(address, 8 * WL)
            addresses = [None, None]
            for misplaced in (host.alloc(8 * WL + 8, align=8) + 4, host.alloc(HOST_PAGE) + HOST_PAGE - 8 * (WL // 2)):
                env.host_memory.write(misplaced, content)
                addresses[side] = misplaced
                command = await env.copy(lbas[:WL], destinations, list_addresses=tuple(addresses),
                                         whole=ST_INVALID_FIELD)
                self.expect_bitmap(command, (1 << WL) - 1)
                env.expect_status(command, ST_INVALID_FIELD)
            addresses[side] = address
            error = env.host_axi.add_error(address, address + 8 * WL, reads=True, writes=False)
            command = await env.copy(lbas[:WL], destinations, list_addresses=tuple(addresses), list_error=True)
            env.host_axi.errors.remove(error)
            self.expect_bitmap(command, (1 << WL) - 1)
            env.expect_status(command, ST_DATA_XFER_ERROR)
        await env.check_chunks([env.index(*target)])

        # PRPS POINT AT MEMORY THAT ANSWERS DECERR, AND ARE NEVER USED
        poison = host.alloc(2 * HOST_PAGE)
        env.host_axi.add_error(poison, poison + 2 * HOST_PAGE, reads=True, writes=True)
        touched = []

        def observe(burst, cycle):
            if poison <= burst.address < poison + 2 * HOST_PAGE:
                touched.append(burst.address)

        env.host_axi.ar_observers.append(observe)
        env.host_axi.aw_observers.append(observe)
        command = await env.copy(lbas[:WL], destinations, prps=(poison + 64, poison + HOST_PAGE))
        env.host_axi.ar_observers.remove(observe)
        env.host_axi.aw_observers.remove(observe)
        self.expect_entries(command, {})
        if touched:
            env.fail(f"a copy read host memory at its PRPs: {[hex(address) for address in touched]}")
        env.host_axi.clear_errors()
        await self.check_copied(command, [data for _, data in sources[:WL]])

        # A DESTINATION CHECK FAILURE WINS OVER ITS SOURCE CHECK FAILURE
        bad_sources = [build.lba(*units[0], SOURCE_CHUNK, SOURCE_WORDLINES * WL)] + lbas[1:WL]
        command = await env.copy(bad_sources, env.lbas(*target, 2 * WL, WL))
        self.expect_entries(command, {index: ST_WRITE_NEXT_UNIT for index in range(WL)})

        # SOURCE FAILURES AT THE CHECK DROP THEIR WORD LINE AND THE LATER ONES
        mixed = list(lbas)
        mixed[WL + 3] = build.lba(*units[0], SOURCE_CHUNK, 800)
        mixed[WL + 7] = build.lba(*units[1], SOURCE_CHUNK, SOURCE_WORDLINES * WL + 2)
        pages = self.watch_programs()
        command = await env.copy(mixed, env.lbas(*target, WL, 2 * WL))
        statuses = {index: ST_COPY_SOURCE_FAILED for index in range(WL, 2 * WL)}
        statuses.update({WL + 3: ST_LBA_OUT_OF_RANGE, WL + 7: ST_UNWRITTEN})
        self.expect_entries(command, statuses)
        if pages.wordlines(*target) != [1]:
            env.fail(f"word lines {pages.wordlines(*target)} of chunk {env.index(*target)} reached the die, "
                     f"expected word line 1 alone")
        await self.check_copied(command, [data for _, data in sources])
        await self.expect_chunk(env.index(*target), CHUNK_OPEN, 2 * WL)

        # RP IS BACK AT THE DROPPED WORD LINE
        command = await env.write(env.lbas(*target, 3 * WL, WL), env.payload(WL))
        env.expect_status(command, ST_WRITE_NEXT_UNIT)
        command = await env.copy(lbas[WL:], env.lbas(*target, 2 * WL, WL))
        self.expect_entries(command, {})
        await self.check_copied(command, [data for _, data in sources[WL:]])
        await env.check_chunks([env.index(*target)])

        # A WRONG NAMESPACE FAILS THE WHOLE COPY
        command = await env.copy(lbas[:WL], env.lbas(*target, 3 * WL, WL), nsid=2)
        self.expect_bitmap(command, (1 << WL) - 1)
        env.expect_status(command, ST_INVALID_NS)
        await env.finish()


@pyuvm.test()
class CopySourceUncorrectable(CopyTest):
    """A source that no retry corrects: its word line and the later ones never reach the die."""

    async def body(self):
        env = self.env
        suite_media(env)
        vendor = env.functional_vendor()
        vendor.update({REG_RETRY_LEVELS: 3, REG_RETRY_OFFSET: 0x08, REG_RETRY_OFFSET + 4: 0x18,
                       REG_RETRY_OFFSET + 8: 0x30})
        await env.start(pairs=1, vendor=vendor)
        units = self.units()
        source_unit = units[len(units) // 2]
        bad_sector = 29
        die = env.nand.die(*source_unit)
        page, slot = page_of(bad_sector)
        positions = random.Random("copy-uncorrectable").sample(range(bch.CODEWORD_BITS), 47)
        die.set_bit_errors(SOURCE_CHUNK // 2, SOURCE_CHUNK % 2, page, slot * 4 + 2, positions)

        sources = [self.nand_source(units[(number * 3) % len(units)], number + 50) for number in range(3 * WL)]
        sources[WL + 2] = self.nand_source(source_unit, bad_sector)
        target = (*units[-2], 45)
        index = env.index(*target)
        pages = self.watch_programs()
        shadow, observer = self.watch_dram()
        features = len(env.scoreboard.features)

        # THE COPY, THEN A WRITE BEHIND IT ON THE SAME CHUNK
        copy = await env.copy([lba for lba, _ in sources], env.lbas(*target, 0, 3 * WL), wait=False)
        later = await env.write(env.lbas(*target, 3 * WL, WL), env.payload(WL), predict=False, wait=False)
        await env.host.wait_all([copy, later])
        statuses = {number: ST_COPY_SOURCE_FAILED for number in range(WL, 3 * WL)}
        statuses[WL + 2] = ST_UNRECOVERED_READ
        self.expect_entries(copy, statuses)
        self.expect_bitmap(later, (1 << WL) - 1)

        # ONLY WORD LINE 0 WAS SENT, AND THE BAD CODEWORD NEVER REACHED DRAM
        if pages.wordlines(*target) != [0]:
            env.fail(f"word lines {pages.wordlines(*target)} of chunk {index} reached the die, expected 0 alone")
        retries = [offset for channel, lun, offset, _ in env.scoreboard.features[features:]
                   if (channel, lun) == source_unit and offset]
        if retries != [0x08, 0x18, 0x30]:
            env.fail(f"read offsets {retries} set on the source die, expected the three retry levels")
        clean = sources[WL + 2][1][2 * CODEWORD_DATA_BYTES:3 * CODEWORD_DATA_BYTES]
        raw = bytearray(bch.encode_codeword(clean))
        bch.flip_bits(raw, 0, positions)
        env.dram_axi.write_observers.remove(observer)
        for name, data in (("corrected", clean), ("raw", bytes(raw[:CODEWORD_DATA_BYTES]))):
            if shadow.find(data) >= 0:
                env.fail(f"the {name} data of the uncorrectable codeword was written to DRAM")

        # RP RETURNED TO WORD LINE 1 AND WP STAYED AT 12
        await self.expect_chunk(index, CHUNK_OPEN, WL)
        await self.check_copied(copy, [data for _, data in sources])
        command = await env.write(env.lbas(*target, 2 * WL, WL), env.payload(WL))
        env.expect_status(command, ST_WRITE_NEXT_UNIT)
        command = await env.copy([lba for lba, _ in sources[:WL]], env.lbas(*target, WL, WL))
        self.expect_entries(command, {})
        await self.check_copied(command, [data for _, data in sources[:WL]])
        if pages.wordlines(*target) != [0, 1]:
            env.fail(f"word lines {pages.wordlines(*target)} of chunk {index} reached the die, expected 0 and 1")
        await env.check_chunks([index])

        # Whether the write was checked before or after the drop was known is
        # free, and it is never programmed either way.
        if later.completion.status not in (ST_COPY_SOURCE_FAILED, ST_WRITE_NEXT_UNIT):
            env.fail(f"{later}: status {status_name(later.completion.status)}, expected Copy Source Failed "
                     f"or Write Next Unit")
        await env.finish()


@pyuvm.test()
class CopyFromOfflineChunk(CopyTest):
    """An offline source chunk is copied below its WP and fails above it."""

    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        await env.start(pairs=1)
        units = self.units()
        source = (*units[3], 46)
        source_index = env.index(*source)
        env.nand.die(*units[3]).program_failures.add((source[2] // 2, source[2] % 2, 2))
        payload = env.payload(3 * WL, "offline")
        command = await env.write(env.lbas(*source, 0, 3 * WL), payload)
        env.expect_status(command, ST_WRITE_FAULT)
        if env.model.chunk(source_index).state != CHUNK_OFFLINE:
            env.fail("the model did not take the source chunk offline")

        # BELOW WP THE SOURCES ARE COPIED
        first = (*units[4], 47)
        command = await env.copy(env.lbas(*source, 0, 2 * WL), env.lbas(*first, 0, 2 * WL))
        self.expect_entries(command, {})
        await self.check_copied(command, payload[:2 * WL])

        # AT WP AND ABOVE THEY FAIL AS READS DO
        second = (*units[5], 47)
        pages = self.watch_programs()
        command = await env.copy(env.lbas(*source, 2 * WL - 4, WL), env.lbas(*second, 0, WL))
        statuses = {number: ST_COPY_SOURCE_FAILED for number in range(4)}
        statuses.update({number: ST_UNWRITTEN for number in range(4, WL)})
        self.expect_entries(command, statuses)
        if pages.wordlines(*second):
            env.fail(f"chunk {env.index(*second)} was programmed from a failed source")
        await self.expect_chunk(env.index(*second), CHUNK_FREE, 0)

        # AFTER THE RESET RELEASED ITS WINDOW, THE SOURCES COME FROM NAND
        command = await env.chunk_reset([build.lba(*source, 0)])
        env.expect_status(command, ST_INVALID_RESET)
        command = await env.copy(env.lbas(*source, WL, WL), env.lbas(*first, 2 * WL, WL))
        self.expect_entries(command, {})
        self.check_paths(command)
        await self.check_copied(command, payload[WL:2 * WL])
        await env.check_chunks([source_index, env.index(*first), env.index(*second)])
        await env.finish()


@pyuvm.test()
class CopyAndResetOfSource(CopyTest):
    """A copy racing a reset of its source chunk, and copies while the reset is pending."""

    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        await env.start(pairs=1)
        units = self.units()
        source = (*units[6], 48)
        channel, lun, number = source
        written = await self.write_sources([source], 5)
        old = [written[(*source, sector)] for sector in range(5 * WL)]

        # COPY, RESET AND COPY AGAIN IN ONE QUEUE
        sectors = [3, 14, 15, 27, 40, 41, 42, 43, 50, 55, 59, 0] + list(range(2 * WL, 3 * WL))
        before = await env.copy([build.lba(*source, sector) for sector in sectors],
                                env.lbas(*units[7], 49, 0, 2 * WL), wait=False)
        reset = await env.chunk_reset([build.lba(*source, 0)], wait=False)
        pending = await env.copy(env.lbas(*source, 0, WL), env.lbas(*units[8], 49, 0, WL), wait=False)
        await env.host.wait_all([before, reset, pending])
        self.expect_entries(before, {})
        env.expect_status(reset, ST_SUCCESS)
        self.expect_entries(pending, {index: ST_UNWRITTEN for index in range(WL)})
        await self.check_copied(before, [old[sector] for sector in sectors])

        # THE ERASE CAME AFTER EVERY PAGE READ OF THE FIRST COPY
        erases = [cycle for group, pu, block, plane, _, cycle in env.scoreboard.erases
                  if (group, pu, block, plane) == (channel, lun, number // 2, number % 2)
                  and cycle >= before.submit_cycle]
        reads = [cycle for (group, pu, block, plane, _), cycles_seen in env.scoreboard.page_reads.items()
                 if (group, pu, block, plane) == (channel, lun, number // 2, number % 2)
                 for cycle in cycles_seen if cycle >= before.submit_cycle]
        if len(erases) != 1 or (reads and max(reads) > erases[0]):
            env.fail(f"erases at {erases} and page reads at {sorted(reads)[-3:]} of chunk {env.index(*source)}")

        # THE FREE CHUNK HAS NOTHING TO COPY
        command = await env.copy(env.lbas(*source, 0, WL), env.lbas(*units[8], 49, 0, WL))
        self.expect_entries(command, {index: ST_UNWRITTEN for index in range(WL)})
        await self.expect_chunk(env.index(*units[8], 49), CHUNK_FREE, 0)
        await env.check_chunks([env.index(*source), env.index(*units[7], 49), env.index(*units[8], 49)])
        await env.finish()


@pyuvm.test()
class CopySourceReleasedWhileCopied(CopyTest):
    """Buffer sources whose slots lose residency while the copy reads them, with new writes behind."""

    async def body(self):
        env = self.env
        suite_media(env)
        await env.start(pairs=1)
        units = self.units()
        released = (*units[10], 53)
        turning = (*units[11], 53)
        written = await self.write_sources([released], 2)
        written.update(await self.write_sources([turning], 3))
        env.dram_axi.set_backpressure(ar=0.3, aw=0.8, w=0.8, r_gap=0.6)

        # A RESET RELEASES ONE WINDOW, A WRITE MAKES THE OTHER SOURCE SAFE
        first = await env.copy(env.lbas(*released, 0, 2 * WL), env.lbas(*units[12], 54, 0, 2 * WL), wait=False)
        reset = await env.chunk_reset([env.build.lba(*released, 0)], wait=False)
        second = await env.copy(env.lbas(*turning, 0, WL), env.lbas(*units[13], 54, 0, WL), wait=False)
        safety = await env.write(env.lbas(*turning, 3 * WL, WL), env.payload(WL), wait=False)

        # NEW WRITES TAKE THE SLOTS THAT COME FREE
        others = []
        for number in range(6):
            target = (*units[(14 + number) % len(units)], 55)
            others.append(await env.write(env.lbas(*target, 0, 2 * WL), env.payload(2 * WL, "reuse", number),
                                          wait=False))
        await env.host.wait_all([first, reset, second, safety] + others)
        env.dram_axi.set_backpressure()
        self.expect_entries(first, {})
        env.expect_status(reset, ST_SUCCESS)
        self.expect_entries(second, {})
        env.expect_status(safety, ST_SUCCESS)
        for command in others:
            env.expect_status(command, ST_SUCCESS)
        await self.check_copied(first, [written[(*released, sector)] for sector in range(2 * WL)])
        await self.check_copied(second, [written[(*turning, sector)] for sector in range(WL)])
        await env.check_chunks([env.index(*released), env.index(*turning), env.index(*units[12], 54),
                                env.index(*units[13], 54)])
        await env.finish()


@pyuvm.test()
class CopyWithinOneDie(CopyTest):
    """Sources and destination on one die and in one chunk, with the read guard at its minimum."""

    slow_read = 600

    async def body(self):
        env = self.env
        build = env.build
        suite_media(env)
        vendor = env.functional_vendor()
        vendor[REG_READ_GUARD] = 1
        await env.start(pairs=2, vendor=vendor)
        unit = self.units()[9]
        target = (*unit, 50)
        written = await self.write_sources([target], 2)
        env.nand.set_timing(read=self.slow_read)

        # HOST READS OF THE DIE KEEP ITS READ QUEUE BUSY
        reads = [await env.read([build.lba(*unit, SOURCE_CHUNK, (number * 7 + offset) % 96) for number in range(8)],
                                sqid=2, wait=False) for offset in range(4)]
        inside = await env.copy(env.lbas(*target, 0, WL), env.lbas(*target, 2 * WL, WL), wait=False)
        nand = [self.nand_source(unit, 90 - 5 * number) for number in range(WL)]
        across = await env.copy([lba for lba, _ in nand], env.lbas(*target, 3 * WL, WL), wait=False)
        reads += [await env.read([build.lba(*unit, SOURCE_CHUNK, (number * 5 + 1) % 96) for number in range(8)],
                                 sqid=2, wait=False)]
        await env.host.wait_all(reads + [inside, across])
        env.nand.set_timing(read=self.timing.read)
        for command in reads:
            self.expect_bitmap(command, 0)
        self.expect_entries(inside, {})
        self.expect_entries(across, {})
        self.check_paths(inside)
        self.check_paths(across)
        await self.check_copied(inside, [written[(*target, sector)] for sector in range(WL)])
        await self.check_copied(across, [data for _, data in nand])
        await self.expect_chunk(env.index(*target), CHUNK_OPEN, 4 * WL)
        await env.check_chunks([env.index(*target)])
        await env.finish()


@pyuvm.test()
class CopyDisableUnderTraffic(CopyTest):
    """CC.EN cleared while copies from NAND and the buffer run on many units."""

    timing = DieTiming(read=80, program=3000, erase=500, feature=8)
    poll_interval = 16

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        suite_media(env)
        vendor = env.functional_vendor()
        vendor[REG_POLL_INTERVAL] = self.poll_interval
        await env.start(pairs=2, vendor=vendor)
        units = self.units()
        buffered = [(*unit, 51) for unit in units[:4]]
        written = await self.write_sources(buffered, 2)
        self.watch_nand()
        self.mark_fetches()

        # COPIES OF THREE WORD LINES TO EIGHT CHUNKS
        targets = [(*units[(4 + number * 3) % len(units)], 52) for number in range(8)]
        copies = []
        expected = {}
        for number, target in enumerate(targets):
            sources = []
            for position in range(3 * WL):
                if position % 4 == number % 4:
                    chunk = buffered[position % len(buffered)]
                    sector = (position * 5 + number) % (2 * WL)
                    sources.append((build.lba(*chunk, sector), written[(*chunk, sector)]))
                else:
                    sources.append(self.nand_source(units[(number + position) % len(units)],
                                                    (position * 7 + number) % 96))
            command = await env.copy([lba for lba, _ in sources], env.lbas(*target, 0, 3 * WL), sqid=1 + number % 2,
                                     wait=False)
            copies.append(command)
            expected[command] = [data for _, data in sources]
        while not any(self.confirms(*target[:2]) for target in targets):
            self.program_confirm.clear()
            await self.program_confirm.wait()

        # CLEAR CC.EN
        for command in copies:
            env.model.allow_abort(command.expect)
        await self.clear_enable(drain_bound(self.timing, 0, self.poll_interval))
        self.settle_fetched(copies)
        await self.enable_again()
        await host.create_pairs(1, 64)

        # EACH DESTINATION HOLDS EXACTLY THE WORD LINES THAT PASSED, WITH THE SOURCE DATA
        finished = [command for command in copies if command.completion is not None]
        for target, command in zip(targets, copies):
            index = env.index(*target)
            passed = self.programs_of(*target)
            if passed != list(range(len(passed))):
                env.fail(f"chunk {index}: word lines {passed} passed on the die, not a prefix")
            await self.expect_chunk(index, CHUNK_OPEN if passed else CHUNK_FREE, WL * len(passed))
            chunk = env.model.chunk(index)
            chunk.wp = chunk.rp = WL * len(passed)
            chunk.state = CHUNK_OPEN if passed else CHUNK_FREE
            if command in finished:
                bitmap = command.completion.bitmap
                for wordline in range(3):
                    failed = (bitmap >> (wordline * WL)) & ((1 << WL) - 1)
                    if failed not in (0, (1 << WL) - 1) or (failed == 0) != (wordline in passed):
                        env.fail(f"{command}: bitmap 0x{bitmap:016x} does not match word lines {passed} passed")
            if passed:
                read = await env.read(env.lbas(*target, 0, WL * len(passed)))
                self.expect_bitmap(read, 0)
                for sector in range(WL * len(passed)):
                    if read.data.sector(sector) != expected[command][sector]:
                        env.fail(f"chunk {index} sector {sector} does not hold its source's data after the disable")
        if not finished:
            env.fail("no copy was fetched before CC.EN was cleared")
        await env.check_chunks([env.index(*target) for target in targets])
        await env.finish()
