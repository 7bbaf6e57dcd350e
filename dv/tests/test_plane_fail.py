import pyuvm

from tb.config import (CHUNK_FREE, CHUNK_OFFLINE, CHUNK_OPEN, NAND_PROGRAM_1, NAND_PROGRAM_2, NAND_PROGRAM_PLANE_NEXT,
                       REG_POLL_INTERVAL, SECTORS_PER_WORDLINE, ST_ABORT_SQ_DELETED, ST_INVALID_RESET, ST_SUCCESS,
                       ST_WRITE_FAULT)
from tb.nand import DieTiming
from test_plane import BLOCKER_CHUNK, FILL_SETTLE, READ_CHUNK, REACH_LIMIT, PlaneTest, pair_lbas
from test_review import cycles

WL = SECTORS_PER_WORDLINE


@pyuvm.test()
class ProgramFailureOnOnePlane(PlaneTest):
    async def body(self):
        env = self.env
        build = env.build
        await self.begin()
        indices = []

        # PLANE 1 FAILS WORD LINE 1, PLANE 0 GOES ON ALONE
        channel, lun, block = 3 % build.channels, build.dies - 1, 4
        die = env.nand.die(channel, lun)
        die.program_failures.add((block, 1, 1))
        blocker = await self.hold_die(channel, lun)
        pair = await self.write(pair_lbas(env, channel, lun, block, 2), wait=False)
        alone = await self.write(env.lbas(channel, lun, 2 * block, 2 * WL, WL), wait=False)
        await self.wait_fills(pair, settle=0)
        await self.wait_fills(alone)
        self.release_die()
        await env.host.wait_all([blocker, pair, alone])
        die.program_failures.clear()
        self.expect_entries(pair, list(range(3 * WL, 4 * WL)), ST_WRITE_FAULT)
        self.expect_entries(alone, [], None)
        self.expect_operations(channel, lun, block, [("program", (0, 1), 0), ("program", (0, 1), 1),
                                                     ("program", (0,), 2)])
        good, bad = (env.index(channel, lun, 2 * block + plane) for plane in (0, 1))
        indices += [good, bad, env.index(channel, lun, BLOCKER_CHUNK)]
        await self.expect_chunk(good, CHUNK_OPEN, 3 * WL)
        await self.expect_chunk(bad, CHUNK_OFFLINE, WL)
        command = await env.read(env.lbas(channel, lun, 2 * block, 0, 3 * WL) + env.lbas(channel, lun, 2 * block + 1,
                                                                                          0, WL))
        self.expect_entries(command, [], None)

        # PLANE 0 FAILS WORD LINE 0, ITS WORD LINE 1 IS DROPPED AND PLANE 1 GOES ALONE
        channel, lun, block = 0, build.dies - 1, 6
        die = env.nand.die(channel, lun)
        die.program_failures.add((block, 0, 0))
        blocker = await self.hold_die(channel, lun)
        pair = await self.write(pair_lbas(env, channel, lun, block, 2), wait=False)
        await self.wait_fills(pair)
        self.release_die()
        await env.host.wait_all([blocker, pair])
        die.program_failures.clear()
        self.expect_entries(pair, list(range(WL)) + list(range(2 * WL, 3 * WL)), ST_WRITE_FAULT)
        self.expect_operations(channel, lun, block, [("program", (0, 1), 0), ("program", (1,), 1)])
        bad, good = (env.index(channel, lun, 2 * block + plane) for plane in (0, 1))
        indices += [good, bad, env.index(channel, lun, BLOCKER_CHUNK)]
        await self.expect_chunk(good, CHUNK_OPEN, 2 * WL)
        await self.expect_chunk(bad, CHUNK_OFFLINE, 0)
        command = await env.read(env.lbas(channel, lun, 2 * block + 1, 0, 2 * WL))
        self.expect_entries(command, [], None)
        await self.close(indices)


@pyuvm.test()
class PairFailWithoutPlaneFlags(PlaneTest):
    async def body(self):
        env = self.env
        build = env.build
        channel, lun = 3 % build.channels, 0
        block = 14
        await self.begin()
        indices = [env.index(channel, lun, 2 * block + plane) for plane in (0, 1)]

        # STATUS BIT 0 WITHOUT A PLANE FLAG FAILS BOTH OPS OF THE PAIR
        die = env.nand.die(channel, lun)
        die.program_failures.add((block, 0, 0))
        die.hide_plane_flags = True
        blocker = await self.hold_die(channel, lun)
        write = await self.write(pair_lbas(env, channel, lun, block, 1), wait=False)
        for entry in write.expect.entries[WL:]:
            entry.allowed = frozenset({ST_WRITE_FAULT})
        await self.wait_fills(write)
        self.release_die()
        await env.host.wait_all([blocker, write])
        die.hide_plane_flags = False
        die.program_failures.clear()
        self.expect_entries(write, list(range(2 * WL)), ST_WRITE_FAULT)
        self.expect_operations(channel, lun, block, [("program", (0, 1), 0)])
        for index in indices:
            await self.expect_chunk(index, CHUNK_OFFLINE, 0)
        await self.close(indices + [env.index(channel, lun, BLOCKER_CHUNK)])


@pyuvm.test()
class EraseFailureOnOnePlane(PlaneTest):
    async def body(self):
        env = self.env
        build = env.build
        channel, lun = 4 % build.channels, 1 % build.dies
        block = 8
        await self.begin()
        indices = [env.index(channel, lun, 2 * block + plane) for plane in (0, 1)]
        for plane in (0, 1):
            write = await self.write(env.lbas(channel, lun, 2 * block + plane, 0, WL))
            self.expect_entries(write, [], None)

        # PLANE 1 FAILS ITS ERASE
        env.nand.die(channel, lun).erase_failures.add((block, 1))
        blocker = await self.hold_die(channel, lun)
        reset = await self.chunk_reset([build.lba(channel, lun, 2 * block + plane, 0) for plane in (0, 1)],
                                       wait=False)
        await cycles(FILL_SETTLE)
        self.release_die()
        await env.host.wait_all([blocker, reset])
        self.expect_entries(reset, [1], ST_WRITE_FAULT)
        self.expect_operations(channel, lun, block, [("program", (0,), 0), ("program", (1,), 0),
                                                     ("erase", (0, 1), None)])
        await self.expect_chunk(indices[0], CHUNK_FREE, 0)
        await self.expect_chunk(indices[1], CHUNK_OFFLINE, WL)

        # THE FREE CHUNK TAKES WRITES, THE OFFLINE ONE STILL READS
        write = await self.write(env.lbas(channel, lun, 2 * block, 0, WL))
        self.expect_entries(write, [], None)
        command = await env.read(env.lbas(channel, lun, 2 * block + 1, 0, WL) + env.lbas(channel, lun, 2 * block, 0,
                                                                                          WL))
        self.expect_entries(command, [], None)
        await self.close(indices + [env.index(channel, lun, BLOCKER_CHUNK)])


@pyuvm.test()
class DisableDuringPairProgram(PlaneTest):
    timing = DieTiming(read=80, program=6000, erase=500, feature=8)
    poll_interval = 16

    async def body(self):
        env = self.env
        build = env.build
        channel, lun = 7 % build.channels, 0
        block = 10
        vendor = env.functional_vendor()
        vendor[REG_POLL_INTERVAL] = self.poll_interval
        await self.begin(vendor=vendor)
        indices = [env.index(channel, lun, 2 * block + plane) for plane in (0, 1)]

        # TWO PAIRS READY, READS AND A WRITE OF ANOTHER DIE QUEUED
        blocker = await self.hold_die(channel, lun)
        write = await self.write(pair_lbas(env, channel, lun, block, 2), wait=False)
        await self.wait_fills(write)
        reads = [await env.read(env.lbas(channel, lun, READ_CHUNK, 4 * number, 4), wait=False)
                 for number in range(4)]
        other = (channel, 1 % build.dies, 12 * 2)
        elsewhere = await self.write(env.lbas(*other, 0, 4 * WL), wait=False)
        released = self.release_die()
        await blocker.done.wait()
        self.expect_entries(blocker, [], None)

        # READS OF THE DIE FETCHED DURING THE PAIR, THEN CC.EN CLEARED INSIDE ITS TRANSFER
        await self.wait_until(lambda: self.commands_to(channel, lun, NAND_PROGRAM_1, released), REACH_LIMIT,
                              "the pair never started on the die")
        late = [await env.read(env.lbas(channel, lun, READ_CHUNK, 4 * number + 2, 2), wait=False)
                for number in range(3)]
        await self.wait_until(lambda: {(1, command.slot) for command in late} <= self.fetched(), REACH_LIMIT,
                              "the reads sent during the pair were never fetched")
        await self.wait_until(lambda: self.commands_to(channel, lun, NAND_PROGRAM_PLANE_NEXT, released),
                              REACH_LIMIT, "the pair never reached its first 11h")
        if self.commands_to(channel, lun, NAND_PROGRAM_2, released):
            env.fail("test setup: the pair ended before CC.EN could be cleared")
        for command in [write, elsewhere] + reads + late:
            env.model.allow_abort(command.expect)
        bound = self.timing.program + 6 * 8753 + 4 * self.timing.program + 40_000
        await self.clear_enable(bound)
        self.settle_fetched([write, elsewhere] + reads + late)

        # THE FIRST PAIR FINISHED, THE SECOND NEVER STARTED, THE LATE READS ABORTED
        self.expect_operations(channel, lun, block, [("program", (0, 1), 0)])
        self.expect_entries(write, list(range(2 * WL, 4 * WL)), ST_ABORT_SQ_DELETED)
        for command in reads:
            if command.completion.status not in (ST_SUCCESS, ST_ABORT_SQ_DELETED):
                env.fail(f"{command}: status 0x{command.completion.status:03x} after CC.EN was cleared")
        for command in late:
            self.expect_entries(command, [0, 1], ST_ABORT_SQ_DELETED)

        # BOTH WRITE POINTERS COVER WORD LINE 0 AFTER THE NEXT ENABLE
        await self.enable_again()
        await env.host.create_pairs(1, 64)
        for index in indices:
            await self.expect_chunk(index, CHUNK_OPEN, WL)
        for plane in (0, 1):
            command = await self.write(env.lbas(channel, lun, 2 * block + plane, WL, WL))
            self.expect_entries(command, [], None)
        command = await env.read(pair_lbas(env, channel, lun, block, 2))
        self.expect_entries(command, [], None)
        indices += [env.index(*other), env.index(channel, lun, BLOCKER_CHUNK)]
        await self.close(indices)


@pyuvm.test()
class ResetsBehindFailedPair(PlaneTest):
    async def body(self):
        env = self.env
        build = env.build
        channel, lun = 1 % build.channels, 2 % build.dies
        block = 16
        await self.begin()
        indices = [env.index(channel, lun, 2 * block + plane) for plane in (0, 1)]

        # PLANE 0 FAILS ITS PROGRAM WHILE RESETS OF BOTH CHUNKS WAIT BEHIND THE PAIR
        die = env.nand.die(channel, lun)
        die.program_failures.add((block, 0, 0))
        blocker = await self.hold_die(channel, lun)
        pair = await self.write(pair_lbas(env, channel, lun, block, 1), wait=False)
        reset = await self.chunk_reset([build.lba(channel, lun, index % build.chunks, 0) for index in indices], wait=False)
        reset.expect.entries[0].allowed = frozenset({ST_INVALID_RESET})
        await self.wait_fills(pair)
        self.release_die()
        await env.host.wait_all([blocker, pair, reset])
        die.program_failures.clear()

        # THE FAILED CHUNK'S ERASE NEVER REACHES THE DIE, THE OTHER GOES ALONE
        self.expect_entries(pair, list(range(WL)), ST_WRITE_FAULT)
        self.expect_entries(reset, [0], ST_INVALID_RESET)
        self.expect_operations(channel, lun, block, [("program", (0, 1), 0), ("erase", (1,), None)])
        await self.expect_chunk(indices[0], CHUNK_OFFLINE, 0)
        await self.expect_chunk(indices[1], CHUNK_FREE, 0)

        # A LATER RESET OF THE OFFLINE CHUNK FAILS AND RELEASES ITS WINDOW
        command = await self.chunk_reset([build.lba(channel, lun, indices[0] % build.chunks, 0)])
        self.expect_entries(command, [0], ST_INVALID_RESET)
        await self.close(indices + [env.index(channel, lun, BLOCKER_CHUNK)])


@pyuvm.test()
class RandomPairTraffic(PlaneTest):
    steps = 32
    depth = 6

    async def body(self):
        env = self.env
        build = env.build
        rng = env.rng
        await self.begin()
        units = [(channel % build.channels, 3 % build.dies) for channel in range(4)]
        blocks = (18, 19)
        targets = [(channel, lun, block) for channel, lun in units for block in blocks]

        # WRITES OF ONE OR BOTH PLANES, READS AND RESETS OF BOTH CHUNKS, ONE QUEUE
        # The host resets only chunks with no write in flight and waits for
        # the reset before it writes them again.
        pending = []
        for _ in range(self.steps):
            channel, lun, block = rng.choice(targets)
            chunks = [env.model.chunk(env.index(channel, lun, 2 * block + plane)) for plane in (0, 1)]
            action = rng.random()
            if any(chunk.reset_pending for chunk in chunks):
                action = 0.6
            if action < 0.5:
                if chunks[0].rp == chunks[1].rp and rng.random() < 0.7:
                    planes = (0, 1)
                else:
                    planes = (rng.randrange(2),)
                lbas = []
                for plane in planes:
                    lbas += env.lbas(channel, lun, 2 * block + plane, chunks[plane].rp, WL)
                pending.append(await self.write(lbas, wait=False))
            elif action < 0.85:
                plane = rng.randrange(2)
                limit = max(1, chunks[plane].rp)
                lbas = [build.lba(channel, lun, 2 * block + plane, rng.randrange(limit)) for _ in range(4)]
                pending.append(await env.read(lbas, wait=False))
            elif not any(chunk.busy_commands for chunk in chunks):
                lbas = [build.lba(channel, lun, 2 * block + plane, 0) for plane in (0, 1)]
                pending.append(await self.chunk_reset(lbas, wait=False))
            if len(pending) > self.depth:
                await pending.pop(0).done.wait()
        await env.host.wait_all(pending)
        await self.close([env.index(channel, lun, 2 * block + plane) for channel, lun, block in targets
                          for plane in (0, 1)])
