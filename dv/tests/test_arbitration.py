import collections

import cocotb
import pyuvm
from cocotb.triggers import Timer

from tb.arbitration import (QPRIO_HIGH, QPRIO_LOW, QPRIO_MEDIUM, WeightedRounds, arbitration_dword,
                            fetch_behind_held_reads)
from tb.config import CLOCK_PERIOD_PS, FID_ARBITRATION, REG_CC, ST_ABORT_SQ_DELETED, ST_SUCCESS, ST_UNWRITTEN
from tb.env import SmTest
from tb.ticker import cycle_now

SLOW_FETCH = 1_500       # host read latency in cycles while the disable lands
CLEAR_HOLD = 200         # cycles ARREADY stays low after the CC.EN write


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


@pyuvm.test()
class WeightedRoundRobinDisableUnderFetch(SmTest):
    """CC.EN cleared with SQE reads of a long high round still unanswered: the next round starts afresh."""

    watchdog_cycles = 800_000

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        axi = env.host_axi
        priorities = {1: QPRIO_HIGH, 2: QPRIO_LOW}

        async def create_queues():
            for qid, priority in priorities.items():
                await host.program_msix(qid)
                env.expect_status(await host.create_cq(qid, 64, vector=qid), ST_SUCCESS)
                env.expect_status(await host.create_sq(qid, 64, qid, priority=priority), ST_SUCCESS)

        def unwritten_lbas(counts):
            lbas = {}
            for qid, count in counts.items():
                numbers = [qid * 100 + index for index in range(count)]
                lbas[qid] = [build.lba(number % build.channels, (number // build.channels) % build.dies,
                                       10 + number % 20, 0) for number in numbers]
            return lbas

        # A LONG HIGH ROUND IN BURSTS OF 4
        await env.start(pairs=0, ams=1)
        await create_queues()
        command = await host.set_features(FID_ARBITRATION, arbitration_dword(2, 0, 0, 200))
        env.expect_status(command, ST_SUCCESS)

        # SLOW SQE READS IN BOTH QUEUES
        axi.set_latency(read=SLOW_FETCH)
        start = len(host.fetch_log)
        commands = []
        for qid, addresses in unwritten_lbas({1: 48, 2: 48}).items():
            for lba in addresses:
                commands.append(await env.read([lba], sqid=qid, ring=False, wait=False))
        for command in commands:
            env.model.allow_abort(command.expect)
        for qid in priorities:
            await host.ring(qid)

        # CLEAR CC.EN WITH SQE READS OUTSTANDING
        # Wait for a few answered reads so that the round has fetched entries
        # as well as grants in the pipeline when the clear arrives.
        while True:
            reads = [burst for _, sqid, _, _, burst in host.fetch_log[start:] if sqid]
            answered = [burst for burst in reads if burst.last_cycle]
            if len(answered) >= 3 and len(answered) < len(reads):
                break
            if cycle_now() > commands[-1].submit_cycle + 20 * SLOW_FETCH:
                env.fail(f"test setup: {len(answered)} of {len(reads)} SQE reads answered, no point with "
                         f"reads both answered and outstanding")
            await Timer(10 * CLOCK_PERIOD_PS, unit="ps")
        # ARREADY is also held across the clear, so that a grant waits between
        # the arbiter and the read address channel when CC.EN falls.
        async def release_after_clear(writes):
            while not any(address == REG_CC and not value & 1 for _, address, value in env.regs.log[writes:]):
                await Timer(10 * CLOCK_PERIOD_PS, unit="ps")
            await Timer(CLEAR_HOLD * CLOCK_PERIOD_PS, unit="ps")
            axi.set_backpressure()

        axi.set_backpressure(ar=0.0)
        release = cocotb.start_soon(release_after_clear(len(env.regs.log)))
        before = cycle_now()
        await host.disable()
        await release
        cleared = max(cycle for cycle, address, value in env.regs.log if address == REG_CC and not value & 1)
        axi.set_latency(read=(4, 4))
        pending = [burst for _, sqid, _, _, burst in host.fetch_log[start:]
                   if sqid and burst.accept_cycle < before and (not burst.last_cycle or burst.last_cycle > cleared)]
        if not pending:
            env.fail("test setup: no SQE read was outstanding when CC.EN was cleared")
        late = [(sqid, burst.accept_cycle - cleared) for _, sqid, _, _, burst in host.fetch_log[start:]
                if sqid and burst.accept_cycle > cleared]
        env.log.info("%d SQE reads outstanding at the clear of CC.EN, %d accepted after it (SQ and cycles after: %s)",
                     len(pending), len(late), late)

        # ONE COMPLETION FOR EVERY FETCHED COMMAND, NONE FOR THE OTHERS
        covering = {}
        for _, sqid, first, count, burst in host.fetch_log[start:]:
            for slot in range(first, first + count):
                covering.setdefault((sqid, slot), burst)
        completions = collections.Counter(id(entry) for entry in host.completed)
        for command in commands:
            burst = covering.get((command.sqid, command.slot))
            fetched = burst is not None and burst.last_cycle and burst.last_cycle < before
            if completions[id(command)] > 1:
                env.fail(f"{command}: {completions[id(command)]} completions")
            if command.completion is None:
                if fetched:
                    env.fail(f"{command} was fetched before CC.EN was cleared but had no completion when "
                             f"CSTS.RDY fell")
                host.outstanding.pop((command.sqid, command.cid), None)
                continue
            if burst is None:
                env.fail(f"{command} completed without an SQE read of its entry")
            if command.completion.status not in (ST_UNWRITTEN, ST_ABORT_SQ_DELETED):
                env.fail(f"{command}: status 0x{command.completion.status:03x}, expected Unwritten or Command "
                         f"Aborted due to SQ Deletion")
        statuses = collections.Counter(command.completion.status for command in commands if command.completion)
        env.log.info("completions of the cut traffic by status %s, %d commands without one",
                     {f"0x{status:03x}": count for status, count in sorted(statuses.items())},
                     len(commands) - sum(statuses.values()))

        # ENABLE AGAIN WITH DEFAULT WEIGHTS
        await env.bring_up(pairs=0, ams=1, scan=False)
        command = await host.get_features(FID_ARBITRATION)
        env.expect_status(command, ST_SUCCESS)
        if command.completion.dw0 != 0:
            env.fail(f"Arbitration reads 0x{command.completion.dw0:x} after the disable, expected the default 0")
        await create_queues()

        # ONE HIGH AND ONE LOW ENTRY A ROUND
        counts = {1: 12, 2: 12}
        commands, reads = await fetch_behind_held_reads(env, unwritten_lbas(counts))
        weights = {QPRIO_HIGH: 0, QPRIO_MEDIUM: 0, QPRIO_LOW: 0}
        rounds = WeightedRounds(priorities, counts, weights, 0)
        rounds.split(reads)
        env.log.info("SQ of each fetched entry: %s", rounds.order())
        entries = [sqid for sqid, count in reads for _ in range(count)]
        if entries[:3] != [1, 2, 1]:
            env.fail(f"SQ of each fetched entry {' '.join(map(str, entries))}, expected a first round of one entry "
                     f"of SQ 1 and then one of SQ 2, then the next round (HPW and LPW 0)")
        errors = rounds.check()
        if errors:
            env.fail("; ".join(errors[:4]))
        if rounds.checked < 4:
            env.fail(f"only {rounds.checked} whole rounds with work in every class, at least 4 are needed")
        await env.finish()
