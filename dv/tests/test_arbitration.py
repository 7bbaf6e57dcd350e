import pyuvm

from tb.arbitration import (QPRIO_HIGH, QPRIO_LOW, QPRIO_MEDIUM, WeightedRounds, arbitration_dword,
                            fetch_behind_held_reads)
from tb.config import FID_ARBITRATION, ST_SUCCESS
from tb.env import SmTest


@pyuvm.test()
class WeightedRoundRobinBurstCredit(SmTest):
    # Room for the rebuild after rst_n when the test starts a suite alone
    watchdog_cycles = 600_000

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        await env.start(pairs=0, ams=1)
        weights = {QPRIO_HIGH: 7, QPRIO_MEDIUM: 0, QPRIO_LOW: 1}
        burst = 2
        command = await host.set_features(FID_ARBITRATION, arbitration_dword(burst, weights[QPRIO_LOW],
                                                                             weights[QPRIO_MEDIUM],
                                                                             weights[QPRIO_HIGH]))
        env.expect_status(command, ST_SUCCESS)
        priorities = {1: QPRIO_HIGH, 2: QPRIO_LOW}
        sizes = {1: 128, 2: 32}
        for qid, priority in priorities.items():
            await host.program_msix(qid)
            env.expect_status(await host.create_cq(qid, sizes[qid], vector=qid), ST_SUCCESS)
            env.expect_status(await host.create_sq(qid, sizes[qid], qid, priority=priority), ST_SUCCESS)

        # A LOW WEIGHT BELOW THE BURST
        counts = {1: 64, 2: 16}
        lbas = {}
        for qid, count in counts.items():
            numbers = [qid * 100 + index for index in range(count)]
            lbas[qid] = [build.lba(number % build.channels, (number // build.channels) % build.dies,
                                   10 + number % 20, 0) for number in numbers]
        commands, reads = await fetch_behind_held_reads(env, lbas)

        # WHOLE ROUNDS OF 8 AND 2 ENTRIES
        rounds = WeightedRounds(priorities, counts, weights, burst)
        rounds.split(reads)
        env.log.info("SQ of each fetched entry: %s", rounds.order())
        errors = rounds.check()
        if errors:
            env.fail("; ".join(errors[:4]))
        if rounds.checked < 4:
            env.fail(f"only {rounds.checked} whole rounds with work in every class, at least 4 are needed")
        await env.finish()
