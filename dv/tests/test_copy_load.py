import pyuvm

from tb.config import (SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE, ST_COPY_SOURCE_FAILED, ST_LBA_OUT_OF_RANGE,
                       ST_WRITE_NEXT_UNIT)
from test_copy import CopyTest

WL = SECTORS_PER_WORDLINE
SHARED_CHUNK = 40
SHARED_WORDLINES = 8
OP_CREDITS = 1024


def suite_media(env):
    build = env.build
    return env.preload([(channel, lun, SHARED_CHUNK, SHARED_WORDLINES) for lun in range(build.dies)
                        for channel in range(build.channels)])


@pyuvm.test()
class RandomCopyTraffic(CopyTest):
    """Writes, reads, resets and copies from four queues on a fixed seed."""

    watchdog_cycles = 4_000_000

    async def body(self):
        env = self.env
        build = env.build
        rng = env.rng
        suite_media(env)
        await env.start(pairs=4)
        # Each queue owns its chunks and copies only from them or from the
        # shared image, so the fetch order between queues never decides an
        # outcome.
        owned = {qid: [(rng.randrange(build.channels), rng.randrange(build.dies), 20 + 4 * qid + number)
                       for number in range(3)] for qid in range(1, 5)}
        pending = []
        copies = 0
        for step in range(64):
            qid = 1 + step % 4
            channel, lun, chunk = rng.choice(owned[qid])
            model_chunk = env.model.chunk(env.index(channel, lun, chunk))
            action = rng.random()
            if model_chunk.reset_pending or action >= 0.92 and model_chunk.busy_commands:
                action = 0.3
            room = model_chunk.rp + WL <= SECTORS_PER_CHUNK
            if action < 0.3 and room:
                start, count = self.random_run(model_chunk)
                pending.append(await env.write(env.lbas(channel, lun, chunk, start, count), env.payload(count),
                                               sqid=qid, wait=False))
            elif action < 0.5:
                count = rng.randint(1, 20)
                lbas = [build.lba(channel, lun, chunk, rng.randrange(max(1, model_chunk.rp + 4)))
                        for _ in range(count)]
                pending.append(await env.read(lbas, sqid=qid, wait=False))
            elif action < 0.92 and room:
                start, count = self.random_run(model_chunk)
                sources = [self.random_source(owned[qid]) for _ in range(count)]
                command = await env.copy(sources, env.lbas(channel, lun, chunk, start, count), sqid=qid,
                                         wait=False)
                copies += 1
                # A copy that may drop word lines moves RP back at a time the
                # model cannot know, so the host waits for it.
                if any(ST_COPY_SOURCE_FAILED in entry.allowed for entry in command.expect.entries):
                    await command.done.wait()
                pending.append(command)
            else:
                pending.append(await env.chunk_reset([build.lba(channel, lun, chunk, 0)], sqid=qid, wait=False))
            if len(pending) > 12:
                await pending.pop(0).done.wait()
        await env.host.wait_all(pending)
        env.log.info("%d copies in the mix", copies)
        if copies < 16:
            env.fail(f"only {copies} copies in the mix")
        await env.check_chunks([env.index(*target) for targets in owned.values() for target in targets])
        await env.finish()

    def random_run(self, model_chunk):
        rng = self.env.rng
        runs = rng.choice([1, 1, 2])
        start = model_chunk.rp if rng.random() < 0.85 else model_chunk.rp + WL
        count = runs * WL if rng.random() < 0.9 else runs * WL - 3
        return start, max(1, min(count, SECTORS_PER_CHUNK - start))

    def random_source(self, owned):
        env = self.env
        build = env.build
        rng = env.rng
        choice = rng.random()
        written = [chunk for chunk in owned if env.model.chunk(env.index(*chunk)).wp]
        if choice >= 0.97:
            return build.lba(0, 0, SHARED_CHUNK, SECTORS_PER_CHUNK + rng.randrange(8))
        if choice < 0.5 or not written:
            return build.lba(rng.randrange(build.channels), rng.randrange(build.dies), SHARED_CHUNK,
                             rng.randrange(SHARED_WORDLINES * WL))
        channel, lun, chunk = rng.choice(written)
        return build.lba(channel, lun, chunk, rng.randrange(env.model.chunk(env.index(channel, lun, chunk)).wp))


@pyuvm.test()
class CopyCreditsReturn(CopyTest):
    """Credits of sources that need no die op come back, many times over the op table's size."""

    watchdog_cycles = 3_000_000

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        rng = env.rng
        suite_media(env)
        await env.start(pairs=1, queue_size=128)
        units = self.units()

        # DESTINATIONS THAT FAIL THEIR CHECK: NO SOURCE IS READ
        refused = []
        for number in range(96):
            channel, lun = units[number % len(units)]
            sources = [build.lba(*units[(number + position) % len(units)], SHARED_CHUNK, position * 7 % 96)
                       for position in range(WL)]
            refused.append(await env.copy(sources, env.lbas(channel, lun, 50, WL, WL), ring=False, wait=False))
        await host.ring(1)
        await host.wait_all(refused)
        for command in refused:
            self.expect_entries(command, {index: ST_WRITE_NEXT_UNIT for index in range(WL)})
        if refused[0].entries * len(refused) + len(refused) <= OP_CREDITS:
            env.fail("the refused copies ask for fewer credits than the op table holds")

        # BUFFER SOURCES WITH ONE BAD SOURCE PER WORD LINE: NOTHING IS PROGRAMMED
        buffered = [(*unit, 51) for unit in units[::4]]
        written = await self.write_sources(buffered, 2)
        pages = self.watch_programs()
        returned = 0
        for round_number in range(2):
            dropped = []
            for number, (channel, lun) in enumerate(units * 2):
                bad = rng.randrange(WL)
                sources = []
                for position in range(WL):
                    chunk = buffered[(number + position) % len(buffered)]
                    sources.append(build.lba(*chunk, (position * 5 + number) % (2 * WL)))
                sources[bad] = build.lba(channel, lun, SHARED_CHUNK, SECTORS_PER_CHUNK + bad)
                target = (channel, lun, 52 + 2 * round_number + number // len(units))
                command = await env.copy(sources, env.lbas(*target, 0, WL), ring=False, wait=False)
                command.bad = bad
                dropped.append(command)
            await host.ring(1)
            await host.wait_all(dropped)
            for command in dropped:
                statuses = {index: ST_COPY_SOURCE_FAILED for index in range(WL)}
                statuses[command.bad] = ST_LBA_OUT_OF_RANGE
                self.expect_entries(command, statuses)
            returned += len(dropped) * (WL - 1)
        programmed = [page for page in pages.pages if 52 <= 2 * page[2] + page[3] < 56]
        if programmed:
            env.fail(f"{len(programmed)} pages of dropped copy destinations reached the dies")
        if returned <= OP_CREDITS:
            env.fail("the buffer sources hold fewer credits than the op table")

        # A COPY OF EVERY KIND STILL GETS ITS CREDITS AND SLOTS
        sources = [build.lba(*units[position], SHARED_CHUNK, 40 + position) for position in range(WL // 2)]
        sources += [build.lba(*buffered[position % len(buffered)], position) for position in range(WL // 2)]
        expected = [env.model.image.sector_data(*units[position], SHARED_CHUNK, 40 + position)
                    for position in range(WL // 2)]
        expected += [written[(*buffered[position % len(buffered)], position)] for position in range(WL // 2)]
        command = await env.copy(sources, env.lbas(*units[-1], 53, 0, WL))
        self.expect_entries(command, {})
        await self.check_copied(command, expected)
        await env.finish()
