import pyuvm

from tb.config import (CHUNK_FREE, CHUNK_OPEN, SECTORS_PER_WORDLINE, ST_COPY_SOURCE_FAILED, ST_SUCCESS,
                       ST_UNWRITTEN)
from tb.env import SmTest
from tb.logs import LID_ERROR, LID_NOTE, LID_SMART, LogAgent

WL = SECTORS_PER_WORDLINE


def suite_media(env):
    # One bad block on the last unit, so the scan of the first test serves
    # the module. Its block number fits 64 chunks a unit.
    build = env.build
    bad_block = min(100, build.blocks // 4)
    env.add_bad_blocks([(build.channels - 1, build.dies - 1, 2 * bad_block + 1)])
    return bad_block


# Keep this test first in the module. In four states the registers without a
# reset stay unknown only until the first test's traffic sets them, so only
# here does the copy meet a datapath that no buffer lookup has used.
@pyuvm.test()
class CopyFirstFromUnwrittenSource(SmTest):
    """The first I/O after rst_n is a copy whose sources fail their check and whose destinations pass."""

    watchdog_cycles = 3_000_000

    def expect(self, command, status, bitmap):
        completion = command.completion
        if completion.status != status or completion.bitmap != bitmap:
            self.env.fail(f"{command}: status 0x{completion.status:03x} bitmap 0x{completion.bitmap:016x}, "
                          f"expected 0x{status:03x} and 0x{bitmap:016x}")

    def expect_chunk(self, target, state, wp):
        chunk = self.env.model.chunk(self.env.index(*target))
        if (chunk.state, chunk.wp) != (state, wp):
            self.env.fail(f"model of chunk {chunk.index}: {chunk.describe()}, expected state 0x{state:02x} WP {wp}")

    def programs_of(self, target, since):
        channel, lun, chunk = target
        return [entry for entry in self.env.scoreboard.programs[since:]
                if entry[:4] == (channel, lun, chunk // 2, chunk % 2)]

    async def body(self):
        env = self.env
        agent = LogAgent(env)
        suite_media(env)
        await env.start()
        source = (0, 0, 44)
        first = (1, 0, 45)
        second = (0, 0, 46)
        programs = len(env.scoreboard.programs)

        # EVERY SOURCE UNWRITTEN
        command = await env.copy(env.lbas(*source, 0, WL), env.lbas(*first, 0, WL), note="first copy")
        self.expect(command, ST_UNWRITTEN, (1 << WL) - 1)
        if self.programs_of(first, programs):
            env.fail(f"chunk {env.index(*first)} was programmed from failed sources")
        for target in (source, first):
            self.expect_chunk(target, CHUNK_FREE, 0)
        await env.check_chunks([env.index(*source), env.index(*first)])

        # THE DRAINED DESTINATION TAKES A WRITE AT WP 0
        payload = env.payload(WL, "first copy")
        command = await env.write(env.lbas(*first, 0, WL), payload)
        env.expect_status(command, ST_SUCCESS)

        # SOURCES 0 TO 5 UNWRITTEN, 6 TO 11 IN THE BUFFER
        # Entries 6 to 11 report Copy Source Failed, which the completion
        # does not show beside the status of entry 0.
        programs = len(env.scoreboard.programs)
        sources = env.lbas(*source, WL, WL // 2) + env.lbas(*first, 0, WL // 2)
        command = await env.copy(sources, env.lbas(*second, 0, WL), note="partly failed copy")
        self.expect(command, ST_UNWRITTEN, (1 << WL) - 1)
        for entry in command.expect.entries:
            status = ST_UNWRITTEN if entry.index < WL // 2 else ST_COPY_SOURCE_FAILED
            if entry.allowed != {status}:
                env.fail(f"the model gives entry {entry.index} {sorted(entry.allowed)}, expected 0x{status:03x}")
        if self.programs_of(second, programs) or self.programs_of(first, programs):
            env.fail("a copy from failed sources reached a die")
        self.expect_chunk(second, CHUNK_FREE, 0)
        self.expect_chunk(first, CHUNK_OPEN, WL)

        # DATA, CHUNK STATES AND LOG PAGES
        command = await env.read(env.lbas(*first, 0, WL))
        env.expect_status(command, ST_SUCCESS)
        await env.check_chunks([env.index(*target) for target in (source, first, second)])
        for lid in (LID_ERROR, LID_SMART, LID_NOTE):
            await agent.check_log(lid)
        if [record.status for record in agent.logs.errors] != [ST_UNWRITTEN, ST_UNWRITTEN]:
            env.fail(f"error log model holds {[record.describe() for record in agent.logs.errors]}, "
                     f"expected the two copies")
        if agent.logs.notes:
            env.fail(f"notification log model holds {agent.logs.notes}, expected no entry")
        await env.finish()


@pyuvm.test()
class BuildSmoke(SmTest):
    watchdog_cycles = 3_000_000

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        bad_block = suite_media(env)
        scan_cycles = await env.start()
        env.log.info("%d channels of %d dies, %d queue pairs: ready after %d cycles", build.channels, build.dies,
                     build.io_queues, scan_cycles)

        # GEOMETRY OF THIS BUILD
        command, page = await host.geometry()
        env.expect_status(command, ST_SUCCESS)
        fields = {0x08: (2, build.channels), 0x0A: (2, build.dies), 0x20: (1, build.group_bits),
                  0x21: (1, build.pu_bits), 0x24: (1, build.group_offset), 0x25: (1, build.pu_offset)}
        for offset, (size, value) in fields.items():
            seen = int.from_bytes(page[offset:offset + size], "little")
            if seen != value:
                env.fail(f"geometry byte 0x{offset:02x}: {seen}, expected {value}")

        # EVERY QUEUE PAIR
        commands = []
        for qid in range(1, build.io_queues + 1):
            chunk = build.chunks // 2 - 12 + qid % (build.chunks // 4)
            lba = build.lba(qid % build.channels, qid % build.dies, chunk, 0)
            commands.append(await env.read([lba], sqid=qid, wait=False))
        await host.wait_all(commands)
        for command in commands:
            env.expect_status(command, ST_UNWRITTEN)

        # WRITE AND READ ON THE FIRST AND LAST UNITS
        targets = [(0, 0, 12), (build.channels - 1, build.dies - 1, 13)]
        if build.channels > 2:
            targets.append((build.channels // 2, build.dies // 2, 14))
        for number, target in enumerate(targets):
            command = await env.write(env.lbas(*target, 0, WL), env.payload(WL), sqid=1 + number % build.io_queues)
            env.expect_status(command, ST_SUCCESS)
        lbas = []
        for target in targets:
            lbas += env.lbas(*target, 0, WL)
        command = await env.read(lbas[:64], sqid=build.io_queues)
        env.expect_status(command, ST_SUCCESS)
        await env.check_chunks([env.index(*target) for target in targets]
                               + [env.index(build.channels - 1, build.dies - 1, 2 * bad_block + 1)])
        await env.finish()
