import pyuvm

from tb.config import SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE, WORDLINES_PER_BLOCK
from test_copy import CopyTest

WL = SECTORS_PER_WORDLINE
CREDIT_CHUNKS = (40, 41, 42, 43)
OP_CREDITS = 1024


def credit_dies(build):
    return [(channel, 0) for channel in range(build.channels)]


def suite_media(env):
    # The sources lie in full chunks on the first die of every channel. Each
    # source is read alone, so spreading them over the channels shortens the
    # run, while the credits still run out long before the reads end.
    return env.preload([(*die, chunk, WORDLINES_PER_BLOCK) for die in credit_dies(env.build)
                        for chunk in CREDIT_CHUNKS])


@pyuvm.test()
class CopyOpCredits(CopyTest):
    """85 copies of 12 sources scattered over one die of each channel, in flight together."""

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
        source_dies = credit_dies(build)
        units = [unit for unit in self.units() if unit not in source_dies]
        sectors = rng.sample([(die, chunk, sector) for die in source_dies for chunk in CREDIT_CHUNKS
                              for sector in range(SECTORS_PER_CHUNK)], self.copies * WL)

        # ONE SQ, RUNG ONCE
        self.mark_fetches()
        commands = []
        expected = {}
        for number in range(self.copies):
            picks = sectors[number * WL:(number + 1) * WL]
            sources = [build.lba(*die, chunk, sector) for die, chunk, sector in picks]
            channel, lun = units[number % len(units)]
            start = WL * (number // len(units))
            command = await env.copy(sources, env.lbas(channel, lun, 45, start, WL), ring=False, wait=False)
            commands.append(command)
            expected[command] = [env.model.image.sector_data(*die, chunk, sector) for die, chunk, sector in picks]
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
        targets = {env.index(*unit, 45) for unit in units[:min(len(units), self.copies)]}
        await env.check_chunks(targets)
        await env.finish()

