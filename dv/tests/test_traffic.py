import pyuvm

from tb.config import (CHUNK_FREE, SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE, ST_INVALID_RESET, ST_LBA_OUT_OF_RANGE,
                       ST_SUCCESS, ST_UNWRITTEN)
from tb.env import SmTest

WL = SECTORS_PER_WORDLINE


class TrafficTest(SmTest):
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
class ChunkResetWithReads(TrafficTest):
    async def body(self):
        env = self.env
        await env.start(pairs=2)
        target = (1 % env.build.channels, env.build.dies - 1, 57)
        index = env.index(*target)
        command = await env.write(env.lbas(*target, 0, 2 * WL), env.payload(2 * WL, "old"))
        env.expect_status(command, ST_SUCCESS)

        # READ, RESET AND READ AGAIN IN ONE QUEUE
        before = await env.read(env.lbas(*target, 0, 2 * WL), wait=False)
        reset = await env.chunk_reset([env.build.lba(*target, 0)], wait=False)
        after = await env.read(env.lbas(*target, 0, 4), wait=False)
        await env.host.wait_all([before, reset, after])
        self.expect_bitmap(before, 0)
        env.expect_status(reset, ST_SUCCESS)
        env.expect_status(after, ST_UNWRITTEN)
        self.expect_bitmap(after, 0b1111)
        self.expect_state(index, CHUNK_FREE)
        await env.check_chunks([index])

        # WRITE AGAIN FROM SECTOR 0
        command = await env.write(env.lbas(*target, 0, WL), env.payload(WL, "new"))
        env.expect_status(command, ST_SUCCESS)
        command = await env.read(env.lbas(*target, 0, WL))
        self.expect_bitmap(command, 0)

        # RESET RULES
        free = (0, 0, 58)
        command = await env.chunk_reset([env.build.lba(*free, 0)])
        env.expect_status(command, ST_SUCCESS)
        command = await env.chunk_reset([env.build.lba(*free, 3)])
        env.expect_status(command, ST_LBA_OUT_OF_RANGE)
        command = await env.chunk_reset([env.build.lba(*target, 0), env.build.lba(*free, 0),
                                         env.build.lba(*target, 0)])
        env.expect_status(command, ST_INVALID_RESET)
        self.expect_bitmap(command, 0b100)
        await env.check_chunks([index, env.index(*free)])
        await env.finish()


@pyuvm.test()
class RandomTraffic(TrafficTest):
    watchdog_cycles = 4_000_000

    async def body(self):
        env = self.env
        build = env.build
        rng = env.rng
        await env.start(pairs=4)
        # Each queue owns its own chunks, so the fetch order between queues
        # never decides an outcome.
        owned = {qid: [(rng.randrange(build.channels), rng.randrange(build.dies), 20 + 4 * qid + number)
                       for number in range(3)] for qid in range(1, 5)}
        pending = []
        for step in range(48):
            qid = 1 + step % 4
            channel, lun, chunk = rng.choice(owned[qid])
            model_chunk = env.model.chunk(env.index(channel, lun, chunk))
            action = rng.random()
            # The host waits for a reset before it writes the chunk again,
            # and resets only a chunk with no write in flight.
            if model_chunk.reset_pending or action >= 0.9 and model_chunk.busy_commands:
                action = 0.5
            if action < 0.45 and model_chunk.rp + WL <= SECTORS_PER_CHUNK:
                runs = rng.choice([1, 1, 2])
                start = model_chunk.rp if rng.random() < 0.85 else model_chunk.rp + WL
                count = runs * WL if rng.random() < 0.9 else runs * WL - 3
                count = min(count, SECTORS_PER_CHUNK - start)
                if count <= 0:
                    continue
                pending.append(await env.write(env.lbas(channel, lun, chunk, start, count), env.payload(count),
                                               sqid=qid, wait=False))
            elif action < 0.9:
                count = rng.randint(1, 20)
                lbas = [build.lba(channel, lun, chunk, rng.randrange(max(1, model_chunk.rp + 4)))
                        for _ in range(count)]
                pending.append(await env.read(lbas, sqid=qid, wait=False))
            else:
                pending.append(await env.chunk_reset([build.lba(channel, lun, chunk, 0)], sqid=qid, wait=False))
            if len(pending) > 12:
                await pending.pop(0).done.wait()
        await env.host.wait_all(pending)
        await env.check_chunks([env.index(*target) for targets in owned.values() for target in targets])
        await env.finish()
