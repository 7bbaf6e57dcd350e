import pyuvm

from tb.config import SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE, ST_COPY_SOURCE_FAILED, WORDLINES_PER_BLOCK
from test_copy import CopyTest

WL = SECTORS_PER_WORDLINE
SHARED_CHUNK = 520
SHARED_WORDLINES = 8
CREDIT_CHUNKS = (500, 501, 502, 503)
OP_CREDITS = 1024


def suite_media(env):
    # Chunk 520 of every unit serves random copies. The full chunks of one
    # die serve the credit test, whose sources all lie on that die.
    build = env.build
    chunks = [(channel, lun, SHARED_CHUNK, SHARED_WORDLINES) for lun in range(build.dies)
              for channel in range(build.channels)]
    chunks += [(*credit_die(build), chunk, WORDLINES_PER_BLOCK) for chunk in CREDIT_CHUNKS]
    return env.preload(chunks)


def credit_die(build):
    return 1 % build.channels, 0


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
        owned = {qid: [(rng.randrange(build.channels), rng.randrange(build.dies), 600 + 4 * qid + number)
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
class CopyOpCredits(CopyTest):
    """85 copies of 12 scattered sources on one die in flight together."""

    copies = 85
    watchdog_cycles = 5_000_000

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        rng = env.rng
        suite_media(env)
        await env.start(pairs=1, queue_size=128)
        demand = self.copies * (WL + 1)
        if demand <= OP_CREDITS or self.copies * WL > OP_CREDITS:
            env.fail(f"{self.copies} copies of {WL} need {demand} credits, which does not test the word-line credit")
        source_die = credit_die(build)
        units = [unit for unit in self.units() if unit != source_die]
        sectors = rng.sample([(chunk, sector) for chunk in CREDIT_CHUNKS for sector in range(SECTORS_PER_CHUNK)],
                             self.copies * WL)

        # ONE SQ, RUNG ONCE
        self.mark_fetches()
        commands = []
        expected = {}
        for number in range(self.copies):
            picks = sectors[number * WL:(number + 1) * WL]
            sources = [build.lba(*source_die, chunk, sector) for chunk, sector in picks]
            channel, lun = units[number % len(units)]
            start = WL * (number // len(units))
            command = await env.copy(sources, env.lbas(channel, lun, 530, start, WL), ring=False, wait=False)
            commands.append(command)
            expected[command] = [env.model.image.sector_data(*source_die, chunk, sector) for chunk, sector in picks]
        await host.ring(1)
        await host.wait_all(commands)

        # ALL WERE FETCHED BEFORE THE FIRST COMPLETED, AND ALL SUCCEEDED
        slots = {command.slot for command in commands}
        fetched = [cycle for cycle, sqid, first, count, _ in host.fetch_log[self.fetch_mark:] if sqid == 1
                   and slots & set(range(first, first + count))]
        first_done = min(command.complete_cycle for command in commands)
        if len(self.fetched_slots(1) & slots) != len(slots) or max(fetched) > first_done:
            env.fail(f"the copies were not all in flight together: the last was fetched at {max(fetched)}, the "
                     f"first completed at {first_done}")
        for command in commands:
            self.expect_entries(command, {})
        for command in commands[:2] + commands[-2:]:
            await self.check_copied(command, expected[command])
        targets = {env.index(*unit, 530) for unit in units[:min(len(units), self.copies)]}
        await env.check_chunks(targets)
        await env.finish()

