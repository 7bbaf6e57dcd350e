import pyuvm
from cocotb.triggers import Timer

from tb.config import CLOCK_PERIOD_PS, REG_MSIX_PBA, ST_SUCCESS, ST_UNWRITTEN, status_name
from tb.env import SmTest
from tb.ticker import cycle_now

FID_COALESCING = 0x08
FID_VECTOR_CONFIG = 0x09
TICK = 57_500        # cycles of one 100 us tick
REQUEST_SLACK = 40   # cycles from a message request to its write, host port idle
FAR = 200            # aggregation time that never ends within a test step


async def cycles(count):
    await Timer(count * CLOCK_PERIOD_PS, unit="ps")


class IrqTest(SmTest):
    watchdog_cycles = 1_500_000

    async def set_feature(self, fid, value):
        command = await self.env.host.set_features(fid, value)
        if command.status != ST_SUCCESS:
            self.env.fail(f"Set Features 0x{fid:02x} = 0x{value:x}: {status_name(command.status)}")

    async def coalesce(self, threshold, time):
        await self.set_feature(FID_COALESCING, (time & 0xFF) << 8 | (threshold & 0xFF))

    async def vector_config(self, vector, disable):
        await self.set_feature(FID_VECTOR_CONFIG, (int(disable) << 16) | vector)

    def unwritten_lba(self, number):
        build = self.env.build
        return build.lba(number % build.channels, (number // build.channels) % build.dies, 10 + number % 50, 0)

    def messages(self, vector, since=0):
        return [message for message in self.env.host.msi_messages[since:] if message[0] == vector]

    def acks(self, vector):
        host = self.env.host
        return sorted(cycle for cq in host.cqs.values() if cq.interrupts and cq.vector == vector
                      for cycle in cq.ack_cycles)

    async def one_read(self, sqid, number):
        command = await self.env.read([self.unwritten_lba(number)], sqid=sqid)
        self.env.expect_status(command, ST_UNWRITTEN)
        return command

    async def reads_one_by_one(self, sqid, count, first=0):
        # Each read completes before the next is sent, so no request of the
        # vector is still waiting when the next completion is counted.
        for number in range(first, first + count):
            await self.one_read(sqid, number)
            await cycles(100)

    def settle_accounting(self):
        """Coalesced vectors owe no message per CQE, so the final check starts from here."""
        host = self.env.host
        for vector in host.msi_table:
            owed = len(self.acks(vector)) + host.msi_credit.get(vector, 0) - len(self.messages(vector))
            host.msi_credit[vector] = host.msi_credit.get(vector, 0) - owed

    async def finish(self):
        env = self.env
        await env.quiesce()
        await self.coalesce(0, 0)
        for vector in range(1, 3):
            await self.vector_config(vector, False)
        self.settle_accounting()
        await env.finish()


@pyuvm.test()
class CoalescingThreshold(IrqTest):
    async def body(self):
        env = self.env
        await env.start(pairs=2)

        # EIGHT COMPLETIONS A MESSAGE
        await self.coalesce(7, FAR)
        since = len(env.host.msi_messages)
        acked_before = len(self.acks(1))
        await self.reads_one_by_one(1, 16)
        await cycles(500)
        sent = self.messages(1, since)
        acks = self.acks(1)[acked_before:]
        if len(sent) != 2:
            env.fail(f"THR 7: {len(sent)} messages on vector 1 for 16 completions, expected 2")
        for index, message in enumerate(sent[:2]):
            closing = acks[8 * index + 7]
            if not closing < message[1] <= closing + REQUEST_SLACK:
                env.fail(f"THR 7: message {index} accepted at {message[1]}, the eighth completion was "
                         f"acknowledged at {closing}")

        # ONE COMPLETION A MESSAGE
        await self.coalesce(0, FAR)
        since = len(env.host.msi_messages)
        await self.reads_one_by_one(1, 4, 16)
        await cycles(500)
        if len(self.messages(1, since)) != 4:
            env.fail(f"THR 0: {len(self.messages(1, since))} messages for 4 completions, expected 4")

        # TIME 0 SIGNALS EVERY COMPLETION WHATEVER THR IS
        await self.coalesce(7, 0)
        since = len(env.host.msi_messages)
        await self.reads_one_by_one(1, 3, 20)
        await cycles(500)
        if len(self.messages(1, since)) != 3:
            env.fail(f"TIME 0: {len(self.messages(1, since))} messages for 3 completions, expected 3")
        await self.finish()


@pyuvm.test()
class CoalescingTime(IrqTest):
    watchdog_cycles = 2_000_000

    async def body(self):
        env = self.env
        await env.start(pairs=2)

        for time in (1, 2):
            await self.coalesce(255, time)
            since = len(env.host.msi_messages)
            acked_before = len(self.acks(2))
            await self.one_read(2, time)
            await cycles(100)
            start = self.acks(2)[acked_before]
            await cycles(time * TICK + 500)
            sent = self.messages(2, since)
            if len(sent) != 1:
                env.fail(f"TIME {time}: {len(sent)} messages for one completion, expected 1")
            delay = sent[0][1] - start
            if not (time - 1) * TICK < delay <= time * TICK + REQUEST_SLACK:
                env.fail(f"TIME {time}: message {delay} cycles after the completion")
            env.log.info("TIME %d: message %d cycles after the completion", time, delay)

        # THRESHOLD BEFORE TIME
        await self.coalesce(2, 2)
        since = len(env.host.msi_messages)
        await self.reads_one_by_one(2, 3, 10)
        await cycles(500)
        if len(self.messages(2, since)) != 1:
            env.fail(f"THR 2: {len(self.messages(2, since))} messages for 3 completions, expected 1")
        await self.finish()


@pyuvm.test()
class CoalescingDisabledVector(IrqTest):
    async def body(self):
        env = self.env
        await env.start(pairs=2)
        await self.coalesce(3, FAR)
        await self.vector_config(1, True)

        # VECTOR 1 SIGNALS EVERY COMPLETION, VECTOR 2 EVERY FOURTH
        since = len(env.host.msi_messages)
        await self.reads_one_by_one(1, 4)
        await self.reads_one_by_one(2, 8, 4)
        await cycles(500)
        if len(self.messages(1, since)) != 4:
            env.fail(f"CD 1: {len(self.messages(1, since))} messages on vector 1 for 4 completions")
        if len(self.messages(2, since)) != 2:
            env.fail(f"THR 3: {len(self.messages(2, since))} messages on vector 2 for 8 completions")

        # THE ADMIN VECTOR IS NEVER COALESCED
        await self.vector_config(0, False)
        await cycles(200)
        since = len(env.host.msi_messages)
        for _ in range(3):
            await env.host.get_features(FID_COALESCING)
            await cycles(100)
        await cycles(500)
        if len(self.messages(0, since)) != 3:
            env.fail(f"vector 0: {len(self.messages(0, since))} messages for 3 admin completions")
        await self.finish()


@pyuvm.test()
class CoalescingMasked(IrqTest):
    async def body(self):
        env = self.env
        host = env.host
        await env.start(pairs=2)
        await self.coalesce(3, FAR)

        # A MASKED VECTOR SETS ITS PENDING BIT AT THE THRESHOLD
        await host.mask(1)
        since = len(host.msi_messages)
        await self.reads_one_by_one(1, 3)
        await cycles(500)
        pending = await env.regs.read(REG_MSIX_PBA)
        if pending >> 1 & 1:
            env.fail(f"PBA 0x{pending:x} below the threshold")
        await self.reads_one_by_one(1, 1, 3)
        await cycles(500)
        pending = await env.regs.read(REG_MSIX_PBA)
        if not pending >> 1 & 1:
            env.fail(f"PBA 0x{pending:x} after the fourth completion on a masked vector")
        if self.messages(1, since):
            env.fail("message on a masked vector")

        # TWO MORE COMPLETIONS STAY COUNTED, THE UNMASK SENDS ONE MESSAGE
        await self.reads_one_by_one(1, 2, 4)
        unmask = cycle_now()
        await host.mask(1, False)
        await cycles(500)
        sent = self.messages(1, since)
        if len(sent) != 1 or sent[0][1] < unmask:
            env.fail(f"{len(sent)} messages on vector 1 after the unmask, expected 1")
        pending = await env.regs.read(REG_MSIX_PBA)
        if pending >> 1 & 1:
            env.fail(f"PBA 0x{pending:x} after the unmask")

        # THE COUNT WENT ON: TWO MORE COMPLETIONS REACH THE THRESHOLD
        since = len(host.msi_messages)
        await self.reads_one_by_one(1, 1, 6)
        await cycles(300)
        if self.messages(1, since):
            env.fail("message below the threshold after the unmask")
        await self.reads_one_by_one(1, 1, 7)
        await cycles(300)
        if len(self.messages(1, since)) != 1:
            env.fail(f"{len(self.messages(1, since))} messages at the threshold after the unmask")
        await self.finish()
