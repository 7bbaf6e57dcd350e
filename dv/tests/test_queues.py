import pyuvm
from cocotb.triggers import Timer

from tb.arbitration import (QPRIO_HIGH, QPRIO_LOW, QPRIO_MEDIUM, WeightedRounds, arbitration_dword,
                             fetch_behind_held_reads)
from tb.config import (CLOCK_PERIOD_PS, FID_ARBITRATION, REG_CC, REG_CSTS, REG_DOORBELL, REG_DRAIN_LIMIT, REG_MSIX_PBA,
                       SECTORS_PER_WORDLINE, ST_SUCCESS, ST_UNWRITTEN)
from tb.env import SmTest
from tb.ticker import cycle_now

WL = SECTORS_PER_WORDLINE


async def cycles(count):
    await Timer(count * CLOCK_PERIOD_PS, unit="ps")


class QueueTest(SmTest):
    watchdog_cycles = 3_000_000

    def expect_bitmap(self, command, bitmap):
        seen = command.completion.bitmap
        if seen != bitmap:
            self.env.fail(f"{command}: bitmap 0x{seen:016x}, expected 0x{bitmap:016x}")

    def unwritten_lba(self, number):
        build = self.env.build
        return build.lba(number % build.channels, (number // build.channels) % build.dies, 10 + number % 20, 0)

    def fetched_slots(self, qid, since=0):
        slots = set()
        for cycle, sqid, first, count, burst in self.env.host.fetch_log[since:]:
            if sqid == qid:
                slots.update(range(first, first + count))
        return slots


@pyuvm.test()
class SubmissionQueueFull(QueueTest):
    async def body(self):
        env = self.env
        host = env.host
        await env.start(pairs=0)
        await host.program_msix(1)
        await host.create_cq(1, 16, vector=1)
        await host.create_sq(1, 8, 1)

        # SEVEN ENTRIES, TAIL ONE BEHIND THE HEAD
        for round_number in range(3):
            commands = [await env.read([self.unwritten_lba(index)], ring=False, wait=False) for index in range(7)]
            sq = host.sqs[1]
            if (sq.tail + 1) % sq.size != sq.head:
                env.fail(f"test setup: tail {sq.tail} head {sq.head} is not a full queue")
            await host.ring(1)
            await host.wait_all(commands)
            for command in commands:
                env.expect_status(command, ST_UNWRITTEN)

        # DOORBELLS OUT OF RANGE OR FOR MISSING QUEUES ARE IGNORED
        before = len(host.fetch_log)
        await env.regs.write(REG_DOORBELL + 8, 8)
        await env.regs.write(REG_DOORBELL + 8 * 3, 1)
        await env.regs.write(REG_DOORBELL + 8 * 3 + 4, 1)
        await cycles(3000)
        if len(host.fetch_log) != before:
            env.fail("an out-of-range or missing-queue doorbell started an SQE fetch")
        command = await env.read([self.unwritten_lba(3)])
        env.expect_status(command, ST_UNWRITTEN)
        await env.finish()


@pyuvm.test()
class CompletionQueueFullSlowHost(QueueTest):
    async def body(self):
        env = self.env
        host = env.host
        await env.start(pairs=0)
        for qid in (1, 2):
            await host.program_msix(qid)
        await host.create_cq(1, 4, vector=1)
        await host.create_sq(1, 16, 1)
        await host.create_cq(2, 16, vector=2)
        await host.create_sq(2, 16, 2)

        # THE HOST STOPS READING CQ 1
        host.hold(1)
        slow = [await env.read([self.unwritten_lba(index)], sqid=1, wait=False) for index in range(10)]
        await cycles(4000)
        fetched = self.fetched_slots(1)
        if len(fetched) > 3:
            env.fail(f"{len(fetched)} SQEs of SQ 1 fetched while its CQ had room for 3")

        # ANOTHER QUEUE PAIR KEEPS MOVING
        fast = [await env.read([self.unwritten_lba(20 + index)], sqid=2, wait=False) for index in range(8)]
        await host.wait_all(fast)
        if host.cqs[1].unconsumed != 3:
            env.fail(f"CQ 1 holds {host.cqs[1].unconsumed} unread CQEs, expected it full with 3")

        # THE HOST CATCHES UP
        for _ in range(4):
            await cycles(2000)
            host.consume(host.cqs[1])
            await host.write_cq_doorbell(1)
        host.hold(1, False)
        await host.wait_all(slow)
        for command in slow + fast:
            env.expect_status(command, ST_UNWRITTEN)
        await env.finish()


@pyuvm.test()
class PhaseWrap(QueueTest):
    # About 13,000 cycles alone, rebuild included
    watchdog_cycles = 300_000

    async def body(self):
        env = self.env
        host = env.host
        await env.start(pairs=0)
        await host.program_msix(1)
        await host.create_cq(1, 4, vector=1)
        await host.create_sq(1, 4, 1)
        commands = []
        for index in range(22):
            commands.append(await env.read([self.unwritten_lba(index)], wait=False))
        await host.wait_all(commands)
        if host.cqs[1].phase != (1 if (22 // 4) % 2 == 0 else 0):
            env.fail(f"host phase {host.cqs[1].phase} after 22 completions on a 4-entry queue")
        await env.finish()


@pyuvm.test()
class WeightedRoundRobin(QueueTest):
    watchdog_cycles = 300_000

    async def body(self):
        env = self.env
        host = env.host
        await env.start(pairs=0, ams=1)
        burst, low, medium, high = 2, 3, 7, 15
        command = await host.set_features(FID_ARBITRATION, burst | (low << 8) | (medium << 16) | (high << 24))
        env.expect_status(command, ST_SUCCESS)
        priorities = {1: 0, 2: 1, 3: 2, 4: 3}
        for qid, priority in priorities.items():
            await host.program_msix(qid)
            await host.create_cq(qid, 128, vector=qid)
            await host.create_sq(qid, 128, qid, priority=priority)

        # FILL EVERY QUEUE, THEN RING URGENT FIRST
        counts = {1: 8, 2: 60, 3: 60, 4: 60}
        commands = []
        for qid, count in counts.items():
            for index in range(count):
                commands.append(await env.read([self.unwritten_lba(qid * 100 + index)], sqid=qid, ring=False,
                                                wait=False))
        start = len(host.fetch_log)
        for qid in counts:
            await host.ring(qid)
        await host.wait_all(commands)

        order = []
        for cycle, sqid, first, count, burst_record in host.fetch_log[start:]:
            order += [sqid] * count
        urgent_last = max(position for position, qid in enumerate(order) if qid == 1)
        others_before = sum(1 for qid in order[:urgent_last] if qid != 1)
        if others_before > 4:
            env.fail(f"{others_before} SQEs of weighted queues were fetched before the urgent queue emptied")
        weighted = [qid for qid in order if qid != 1]
        prefix = []
        remaining = {2: counts[2], 3: counts[3], 4: counts[4]}
        for qid in weighted:
            if min(remaining.values()) == 0:
                break
            prefix.append(qid)
            remaining[qid] -= 1
        shares = {qid: prefix.count(qid) for qid in (2, 3, 4)}
        env.log.info("fetches while every weighted queue had work: %s", shares)
        ratio_high = shares[2] / max(1, shares[4])
        ratio_medium = shares[3] / max(1, shares[4])
        expected_high = (high + 1) / (low + 1)
        expected_medium = (medium + 1) / (low + 1)
        if not (0.7 * expected_high <= ratio_high <= 1.3 * expected_high) \
                or not (0.7 * expected_medium <= ratio_medium <= 1.3 * expected_medium):
            env.fail(f"fetch shares {shares} do not follow the weights {high + 1}:{medium + 1}:{low + 1}")
        await env.finish()


@pyuvm.test()
class WeightedRoundRobinClassCredit(QueueTest):
    watchdog_cycles = 300_000

    async def body(self):
        env = self.env
        host = env.host
        await env.start(pairs=0, ams=1)
        weights = {QPRIO_HIGH: 5, QPRIO_MEDIUM: 2, QPRIO_LOW: 0}
        burst = 0
        command = await host.set_features(FID_ARBITRATION, arbitration_dword(burst, weights[QPRIO_LOW],
                                                                             weights[QPRIO_MEDIUM],
                                                                             weights[QPRIO_HIGH]))
        env.expect_status(command, ST_SUCCESS)
        priorities = {1: QPRIO_HIGH, 2: QPRIO_MEDIUM, 3: QPRIO_LOW, 4: QPRIO_HIGH}
        for qid, priority in priorities.items():
            await host.program_msix(qid)
            env.expect_status(await host.create_cq(qid, 64, vector=qid), ST_SUCCESS)
            env.expect_status(await host.create_sq(qid, 64, qid, priority=priority), ST_SUCCESS)

        # THREE CLASSES WAITING BEHIND A HELD READ CHANNEL
        counts = {1: 30, 2: 30, 3: 10, 4: 30}
        lbas = {qid: [self.unwritten_lba(qid * 100 + index) for index in range(count)]
                for qid, count in counts.items()}
        commands, reads = await fetch_behind_held_reads(env, lbas)

        # WHOLE ROUNDS OF 6, 3 AND 1
        rounds = WeightedRounds(priorities, counts, weights, burst)
        rounds.split(reads)
        env.log.info("SQ of each fetched entry: %s", rounds.order())
        errors = rounds.check()
        if errors:
            env.fail("; ".join(errors[:4]))
        if rounds.checked < 5:
            env.fail(f"only {rounds.checked} whole rounds with work in every class, at least 5 are needed")
        await env.finish()


@pyuvm.test()
class MsixMasking(QueueTest):
    async def body(self):
        env = self.env
        host = env.host
        await env.start(pairs=2)
        await host.create_cq(3, 16, vector=3, interrupts=False)
        await host.create_sq(3, 16, 3)
        await host.program_msix(3)

        # MASKED: PENDING BIT, NO MESSAGE
        await host.mask(1)
        messages = len(host.msi_messages)
        command = await env.read([self.unwritten_lba(1)], sqid=1)
        await cycles(3000)
        if any(vector == 1 for vector, _, _ in host.msi_messages[messages:]):
            env.fail("MSI-X message sent on a masked vector")
        pending = await env.regs.read(REG_MSIX_PBA)
        if not pending >> 1 & 1:
            env.fail(f"PBA reads 0x{pending:x}, vector 1 should be pending")

        # THE OTHER VECTOR STILL FIRES
        command = await env.read([self.unwritten_lba(2)], sqid=2)
        await cycles(2000)
        if not any(vector == 2 for vector, _, _ in host.msi_messages[messages:]):
            env.fail("no MSI-X message on vector 2")

        # UNMASK SENDS THE PENDING MESSAGE
        unmask_cycle = cycle_now()
        await host.mask(1, False)
        await cycles(2000)
        if not any(vector == 1 and accept >= unmask_cycle for vector, accept, _ in host.msi_messages):
            env.fail("no MSI-X message on vector 1 after the unmask")
        pending = await env.regs.read(REG_MSIX_PBA)
        if pending >> 1 & 1:
            env.fail(f"PBA reads 0x{pending:x} after the pending message was sent")

        # A CQ WITHOUT INTERRUPTS
        messages = len(host.msi_messages)
        command = await env.read([self.unwritten_lba(3)], sqid=3)
        env.expect_status(command, ST_UNWRITTEN)
        await cycles(2000)
        if any(vector == 3 for vector, _, _ in host.msi_messages[messages:]):
            env.fail("MSI-X message for a CQ created without interrupts")
        await env.finish()


@pyuvm.test()
class EnableClearUnderTraffic(QueueTest):
    async def body(self):
        env = self.env
        host = env.host
        build = env.build
        await env.start(pairs=4)
        targets = [(number % build.channels, (number // build.channels) % build.dies, 30 + number)
                   for number in range(8)]
        for target in targets[:4]:
            command = await env.write(env.lbas(*target, 0, WL), env.payload(WL), sqid=2)
            env.expect_status(command, ST_SUCCESS)

        # WRITES, READS AND RESETS IN FLIGHT
        submitted = []
        for number, target in enumerate(targets):
            qid = 1 + number % 4
            start = env.model.chunk(env.index(*target)).rp
            submitted.append(await env.write(env.lbas(*target, start, 2 * WL), env.payload(2 * WL), sqid=qid,
                                             wait=False))
            submitted.append(await env.read(env.lbas(*target, 0, 6), sqid=qid, wait=False))
        for target in targets[4:6]:
            submitted.append(await env.chunk_reset([env.build.lba(target[0], target[1], 40 + target[2] % 4, 0)],
                                                   sqid=3, wait=False))
        programs = len(env.scoreboard.programs)
        while len(env.scoreboard.programs) < programs + 1:
            await cycles(300)

        # CLEAR CC.EN, KEEP TAKING COMPLETIONS
        for command in submitted:
            if command.expect is not None:
                env.model.allow_abort(command.expect)
        cleared = cycle_now()
        await host.disable(limit=3_000_000)
        env.log.info("CSTS.RDY fell %d cycles after CC.EN cleared", cycle_now() - cleared)
        fetched = {(sqid, slot) for _, sqid, first, count, _ in host.fetch_log for slot in range(first, first + count)}
        for command in submitted:
            was_fetched = (command.sqid, command.slot) in fetched
            if was_fetched and command.completion is None:
                env.fail(f"{command} was fetched but got no CQE before CSTS.RDY fell")
            if not was_fetched:
                host.outstanding.pop((command.sqid, command.cid), None)
        env.model.controller_reset()

        # ENABLE AGAIN: THE TABLE MATCHES THE WORK THAT FINISHED
        await host.setup_admin()
        await host.enable(limit=5000)
        await host.create_pairs(2, 64)
        await env.check_chunks([env.index(*target) for target in targets])
        for target in targets:
            chunk = env.model.chunk(env.index(*target))
            if chunk.wp:
                command = await env.read(env.lbas(*target, 0, min(chunk.wp, 36)))
        await env.finish()


@pyuvm.test()
class EnableClearWithFullQueue(QueueTest):
    async def body(self):
        env = self.env
        host = env.host
        vendor = env.functional_vendor()
        vendor[REG_DRAIN_LIMIT] = 20000
        await env.start(pairs=0, vendor=vendor)
        await host.program_msix(1)
        await host.create_cq(1, 4, vector=1)
        await host.create_sq(1, 16, 1)
        host.hold(1)
        commands = [await env.read([self.unwritten_lba(index)], wait=False) for index in range(8)]
        await cycles(3000)
        for command in commands:
            env.model.allow_abort(command.expect)

        # THE HOST NEVER READS THE FULL QUEUE AGAIN
        cleared = cycle_now()
        await env.regs.write(REG_CC, (await env.regs.read(REG_CC)) & ~1)
        while (await env.regs.read(REG_CSTS)) & 1:
            if cycle_now() - cleared > 20000 + 100_000:
                env.fail("CSTS.RDY still set long after the drain limit with a full CQ")
            await cycles(500)
        env.log.info("CSTS.RDY fell %d cycles after CC.EN cleared with a full CQ", cycle_now() - cleared)
        fetched = self.fetched_slots(1)
        for command in commands:
            if command.slot not in fetched:
                host.outstanding.pop((command.sqid, command.cid), None)
        if host.cqs[1].unconsumed > 3:
            env.fail(f"{host.cqs[1].unconsumed} CQEs in a 4-entry CQ")
        host.outstanding.clear()
        env.model.controller_reset()
        await host.setup_admin()
        await host.enable(limit=5000)
        await host.create_pairs(1, 16)
        command = await env.read([self.unwritten_lba(1)])
        env.expect_status(command, ST_UNWRITTEN)
        await env.finish()


@pyuvm.test()
class ShutdownNormalAndAbrupt(QueueTest):
    async def body(self):
        env = self.env
        host = env.host
        build = env.build

        async def traffic(chunk):
            commands = []
            for number in range(4):
                target = (number % build.channels, 0, chunk + number)
                start = env.model.chunk(env.index(*target)).rp
                commands.append(await env.write(env.lbas(*target, start, WL), env.payload(WL),
                                                sqid=1 + number % 2, wait=False))
                commands.append(await env.read([self.unwritten_lba(number)], sqid=1 + number % 2, wait=False))
            programs = len(env.scoreboard.programs)
            while len(env.scoreboard.programs) == programs:
                await cycles(200)
            return commands

        async def shut_down(mode, commands, abort):
            if abort:
                for command in commands:
                    env.model.allow_abort(command.expect)
            control = await env.regs.read(REG_CC)
            await env.regs.write(REG_CC, (control & ~(3 << 14)) | (mode << 14))
            start = cycle_now()
            states = set()
            # A normal shutdown pads the open chunks once every fetched command has completed.
            padded = mode != 1
            while True:
                if not padded:
                    fetched = self.fetched_slots(1) | {(2, slot) for slot in self.fetched_slots(2)}
                    if all(command.completion is not None for command in commands
                           if (command.slot if command.sqid == 1 else (2, command.slot)) in fetched):
                        env.model.shutdown_padding()
                        padded = True
                status = await env.regs.read(REG_CSTS)
                states.add((status >> 2) & 3)
                if (status >> 2) & 3 == 2:
                    break
                if cycle_now() - start > 400_000:
                    env.fail(f"CSTS.SHST stayed {(status >> 2) & 3} after CC.SHN = {mode}")
                await cycles(100)
            env.log.info("shutdown %d done after %d cycles, SHST values seen %s", mode, cycle_now() - start,
                         sorted(states))
            fetched = self.fetched_slots(1) | {(2, slot) for slot in self.fetched_slots(2)}
            for command in commands:
                key = command.slot if command.sqid == 1 else (2, command.slot)
                if key in fetched and command.completion is None:
                    env.fail(f"{command} was fetched but had no CQE when CSTS.SHST reported the shutdown done")
                if key not in fetched:
                    host.outstanding.pop((command.sqid, command.cid), None)
            if not abort:
                for command in commands:
                    if command.completion is not None and command.completion.status == 0x008:
                        env.fail(f"{command} aborted by a normal shutdown")
            await host.disable()
            env.model.controller_reset()
            await host.setup_admin()
            await host.enable(limit=5000)
            for vector in range(3):
                await host.program_msix(vector)
            await host.create_pairs(2, 64)

        # NORMAL SHUTDOWN FINISHES EVERY FETCHED COMMAND
        await env.start(pairs=2)
        await shut_down(1, await traffic(44), abort=False)

        # ABRUPT SHUTDOWN DRAINS AS A CONTROLLER RESET
        await shut_down(2, await traffic(50), abort=True)
        await env.check_chunks([env.index(number % build.channels, 0, chunk + number)
                                for chunk in (44, 50) for number in range(4)])
        await env.finish()
