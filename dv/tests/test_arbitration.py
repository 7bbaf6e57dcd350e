import pyuvm

from tb.arbitration import (QPRIO_HIGH, QPRIO_LOW, QPRIO_MEDIUM, WeightedRounds, arbitration_dword,
                            fetch_behind_held_reads)
from tb.config import FID_ARBITRATION, ST_SUCCESS, ST_UNWRITTEN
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


@pyuvm.test()
class WeightedRoundRobinAfterDisable(SmTest):
    watchdog_cycles = 600_000

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        priorities = {1: QPRIO_HIGH, 2: QPRIO_LOW}

        async def create_queues():
            for qid, priority in priorities.items():
                await host.program_msix(qid)
                env.expect_status(await host.create_cq(qid, 64, vector=qid), ST_SUCCESS)
                env.expect_status(await host.create_sq(qid, 64, qid, priority=priority), ST_SUCCESS)

        # A LONG HIGH ROUND BEFORE THE DISABLE
        await env.start(pairs=0, ams=1)
        await create_queues()
        command = await host.set_features(FID_ARBITRATION, arbitration_dword(0, 0, 0, 200))
        env.expect_status(command, ST_SUCCESS)
        commands = [await env.read([build.lba(0, 0, 40, sector)], sqid=1, wait=False) for sector in range(2)]
        await host.wait_all(commands)
        for command in commands:
            env.expect_status(command, ST_UNWRITTEN)

        # DISABLE AND ENABLE AGAIN
        await host.disable()
        await env.bring_up(pairs=0, ams=1, scan=False)
        command = await host.get_features(FID_ARBITRATION)
        env.expect_status(command, ST_SUCCESS)
        if command.completion.dw0 != 0:
            env.fail(f"Arbitration reads 0x{command.completion.dw0:x} after the disable, expected the default 0")
        await create_queues()

        # ONE HIGH AND ONE LOW ENTRY A ROUND
        counts = {1: 12, 2: 12}
        lbas = {}
        for qid, count in counts.items():
            numbers = [qid * 100 + index for index in range(count)]
            lbas[qid] = [build.lba(number % build.channels, (number // build.channels) % build.dies,
                                   10 + number % 20, 0) for number in numbers]
        commands, reads = await fetch_behind_held_reads(env, lbas)
        weights = {QPRIO_HIGH: 0, QPRIO_MEDIUM: 0, QPRIO_LOW: 0}
        rounds = WeightedRounds(priorities, counts, weights, 0)
        rounds.split(reads)
        env.log.info("SQ of each fetched entry: %s", rounds.order())
        entries = [sqid for sqid, count in reads for _ in range(count)]
        if entries[:2] != [1, 2]:
            env.fail(f"SQ of each fetched entry {' '.join(map(str, entries))}, expected a first round of one entry "
                     f"of SQ 1 and then one of SQ 2 (HPW and LPW 0)")
        errors = rounds.check()
        if errors:
            env.fail("; ".join(errors[:4]))
        if rounds.checked < 4:
            env.fail(f"only {rounds.checked} whole rounds with work in every class, at least 4 are needed")
        await env.finish()
