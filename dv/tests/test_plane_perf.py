import pyuvm

from tb.config import CLOCK_PERIOD_PS, SECTOR_BYTES, SECTORS_PER_WORDLINE
from tb.nand import DieTiming
from tb.ticker import cycle_now
from test_plane import PlaneTest, pair_lbas

WL = SECTORS_PER_WORDLINE
CLOCK_MHZ = 1e6 / CLOCK_PERIOD_PS
BLOCK = 28
LEAD_CHUNK = 2 * BLOCK + 2


@pyuvm.test()
class WriteThroughputPairs(PlaneTest):
    watchdog_cycles = 4_000_000
    # A program time long against the word-line transfer, as on TLC parts,
    # lets a pair's data land while the lead word line is on the die.
    timing = DieTiming(read=80, program=40_000, erase=500, feature=8)

    async def body(self):
        env = self.env
        build = env.build
        units = [(channel, lun) for lun in range(build.dies) for channel in range(build.channels)]
        queues = min(8, build.io_queues)
        await self.begin(pairs=queues)
        host = env.host

        # EVERY UNIT: ONE WORD LINE OF ANOTHER CHUNK, THEN ws_opt OVER BOTH PLANES
        # Each unit stays on one queue, so its ops reach its die in
        # submission order.
        commands = []
        start = cycle_now()
        for number, (channel, lun) in enumerate(units):
            qid = 1 + number % queues
            commands.append(await self.write(env.lbas(channel, lun, LEAD_CHUNK, 0, WL), sqid=qid, ring=False,
                                             wait=False))
            commands.append(await self.write(pair_lbas(env, channel, lun, BLOCK, 1), sqid=qid, ring=False,
                                             wait=False))
        for qid in range(1, queues + 1):
            await host.ring(qid)
        await host.wait_all(commands)
        taken = max(command.complete_cycle for command in commands) - start
        for command in commands:
            self.expect_entries(command, [], None)

        # FIGURES
        programs = [operation for channel, lun in units for operation in self.operations(channel, lun)
                    if operation.kind == "program"]
        wordlines = sum(len(operation.targets) for operation in programs)
        paired = sum(len(operation.targets) for operation in programs if operation.paired)
        sectors = 3 * WL * len(units)
        rate = sectors * SECTOR_BYTES / taken
        env.log.info("%d sectors to %d units in %d cycles, %.2f bytes a cycle (%.0f MB/s at %.0f MHz)", sectors,
                     len(units), taken, rate, rate * CLOCK_MHZ, CLOCK_MHZ)
        env.log.info("%d of %d word-line programs went as two-plane pairs", paired, wordlines)
        if wordlines != 3 * len(units):
            env.fail(f"{wordlines} word-line programs reached the dies, expected {3 * len(units)}")

        # ONE SECTOR OF EVERY CHUNK READS BACK
        lbas = [build.lba(channel, lun, chunk, WL - 1 - chunk % 3) for channel, lun in units
                for chunk in (2 * BLOCK, 2 * BLOCK + 1, LEAD_CHUNK)]
        for position in range(0, len(lbas), 64):
            command = await env.read(lbas[position:position + 64])
            self.expect_entries(command, [], None)
        await self.close([env.index(channel, lun, chunk) for channel, lun in units
                          for chunk in (2 * BLOCK, 2 * BLOCK + 1, LEAD_CHUNK)])
