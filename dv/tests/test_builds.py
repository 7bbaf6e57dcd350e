import pyuvm

from tb.config import SECTORS_PER_WORDLINE, ST_SUCCESS, ST_UNWRITTEN
from tb.env import SmTest

WL = SECTORS_PER_WORDLINE


@pyuvm.test()
class BuildSmoke(SmTest):
    watchdog_cycles = 3_000_000

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        # Chunks that fit 64 a unit
        bad_block = min(100, build.blocks // 4)
        env.nand.die(build.channels - 1, build.dies - 1).bad_blocks.add((bad_block, 1))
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
