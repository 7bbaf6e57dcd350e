import pyuvm

from tb.config import ST_SUCCESS
from tb.irq import (COALESCING_TICK, FID_INTERRUPT_COALESCING, FID_INTERRUPT_VECTOR_CONFIG, MESSAGE_LATENCY,
                    IrqTest, cycles)
from tb.ticker import cycle_now

LONG_TIME = 255
CD = 1 << 16
HELD_LATENCY = 400


@pyuvm.test()
class MaskedWithoutCoalescing(IrqTest):
    async def body(self):
        monitor = await self.open({1: 1, 2: 2})

        # MASKED: PENDING BIT, NO MESSAGE
        await monitor.mask(1)
        start = cycle_now()
        await self.complete(1, 3)
        await self.complete(2, 1)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 0, since=start, what="while masked")
        monitor.expect_count(2, 1, since=start)
        await monitor.check_pending()

        # ONE MESSAGE ON UNMASK FOR ALL THREE
        unmask = cycle_now()
        await monitor.mask(1, False)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 1, since=unmask, what="after the unmask")
        await monitor.check_pending()
        await self.complete(1, 2)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.expect_count(1, 3, since=unmask)
        await self.close()


@pyuvm.test()
class MaskedCoalescing(IrqTest):
    async def body(self):
        monitor = await self.open({1: 1, 2: 2})
        command = await monitor.set_coalescing(3, LONG_TIME)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")

        # THE THRESHOLD REACHED WHILE MASKED SETS THE PENDING BIT
        await monitor.mask(1)
        start = cycle_now()
        await self.complete(1, 4)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 0, since=start, what="while masked")
        await monitor.check_pending()

        # COUNTING GOES ON UNDER THE MASK, THE BIT STAYS
        await self.complete(1, 6)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 0, since=start, what="while masked")
        await monitor.check_pending()
        if monitor.counted(1) != 2:
            self.env.fail(f"model holds {monitor.counted(1)} completions under the mask, expected 2")

        # UNMASK: ONE MESSAGE, THEN THE COUNT CARRIES ON
        unmask = cycle_now()
        await monitor.mask(1, False)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 1, since=unmask, what="after the unmask")
        await monitor.check_pending()
        await self.complete(1, 4 - monitor.counted(1))
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 2, since=unmask)

        # THE OTHER VECTOR WAS NEVER HELD
        await self.complete(2, 4)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.expect_count(2, 1, since=start)
        await self.close()


@pyuvm.test()
class MaskedTimerExpiry(IrqTest):
    watchdog_cycles = 3_000_000

    async def body(self):
        monitor = await self.open({1: 1})
        command = await monitor.set_coalescing(7, 1)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")

        # THE AGGREGATION TIME ENDS UNDER THE MASK
        await monitor.mask(1)
        await self.after_tick(1000)
        start = cycle_now()
        await self.complete(1, 2)
        await cycles(4 * MESSAGE_LATENCY)
        await monitor.check_pending()
        await cycles(COALESCING_TICK + 2000)
        monitor.check()
        monitor.expect_count(1, 0, since=start, what="while masked")
        await monitor.check_pending()

        # UNMASK SENDS IT
        unmask = cycle_now()
        await monitor.mask(1, False)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 1, since=unmask, what="after the unmask")
        await monitor.check_pending()
        await self.close()


@pyuvm.test()
class DefaultsAfterDisable(IrqTest):
    async def body(self):
        env = self.env
        host = env.host
        monitor = await self.open({1: 1, 2: 2})
        command = await monitor.set_coalescing(7, LONG_TIME)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        command = await monitor.set_vector(2, True)
        self.expect(command, ST_SUCCESS, "Set Features 0x09")
        start = cycle_now()
        await self.complete(1, 11)
        await self.complete(2, 2)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 1, since=start)
        monitor.expect_count(2, 2, since=start)

        # CC.EN CLEARED WITH THREE COUNTED: THEIR MESSAGE GOES AT ONCE
        cleared = cycle_now()
        await monitor.disable()
        monitor.check()
        monitor.expect_count(1, 1, since=cleared, what="after CC.EN was cleared with completions counted")
        env.model.controller_reset()
        await host.setup_admin()
        await host.enable(limit=5000)
        for qid in (1, 2):
            await host.program_msix(qid)
        for qid in (1, 2):
            await host.create_cq(qid, 64, vector=qid)
            await host.create_sq(qid, 64, qid)
        await self.expect_feature(FID_INTERRUPT_COALESCING, 0)
        await self.expect_feature(FID_INTERRUPT_VECTOR_CONFIG, 2, vector=2)
        await self.expect_feature(FID_INTERRUPT_VECTOR_CONFIG, CD, vector=0)

        # EVERY COMPLETION SIGNALLED AGAIN
        again = cycle_now()
        await self.complete(1, 3)
        await self.complete(2, 3)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 3, since=again)
        monitor.expect_count(2, 3, since=again)
        await self.close()


@pyuvm.test()
class TagsNotHeldByCoalescing(IrqTest):
    watchdog_cycles = 3_000_000

    async def body(self):
        monitor = await self.open({1: 1, 2: 2}, size=512)
        command = await monitor.set_coalescing(255, LONG_TIME)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")

        # TWICE AS MANY COMMANDS AS TAGS, ONE MESSAGE AT THE 256TH
        start = cycle_now()
        await self.burst(1, 255)
        await cycles(2000)
        monitor.check()
        monitor.expect_count(1, 0, since=start, what="below the threshold of 256")
        await self.burst(1, 1)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 1, since=start)
        last = monitor.acks(1, start)[-1]
        message = monitor.messages(1, start)[0]
        if not last < message <= last + MESSAGE_LATENCY:
            self.env.fail(f"message at cycle {message}, the 256th completion was acknowledged at cycle {last}")

        # A QUEUE SHALLOWER THAN THE THRESHOLD KEEPS MOVING
        host = self.env.host
        command = await host.create_cq(3, 16, vector=2)
        self.expect(command, ST_SUCCESS, "create CQ 3")
        command = await host.create_sq(3, 16, 3)
        self.expect(command, ST_SUCCESS, "create SQ 3")
        start = cycle_now()
        commands = []
        for _ in range(256):
            self.serial += 1
            commands.append(await self.env.read([self.unwritten_lba(self.serial)], sqid=3, wait=False))
        await host.wait_all(commands)
        await self.acknowledged(3)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(2, 1, since=start)
        await self.close()


@pyuvm.test()
class CoalescingUnderBackpressure(IrqTest):
    async def body(self):
        env = self.env
        host = env.host
        # A held write address lets the wait of a message grow by the time it
        # is held.
        monitor = await self.open({1: 1, 2: 2, 3: 1}, latency=HELD_LATENCY)
        command = await monitor.set_coalescing(3, 1)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        env.host_axi.set_backpressure(aw=0.3, w=0.5)
        env.host_axi.set_latency(read=(4, 12), write=(2, 30))

        # BURSTS ON THREE QUEUES AT ONCE
        for _ in range(3):
            commands = []
            for sqid in (1, 2, 3):
                for _ in range(9):
                    self.serial += 1
                    commands.append(await env.read([self.unwritten_lba(self.serial)], sqid=sqid, ring=False,
                                                   wait=False))
            for sqid in (1, 2, 3):
                await host.ring(sqid)
            await host.wait_all(commands)
            for sqid in (1, 2, 3):
                await self.acknowledged(sqid)
            monitor.check()
        await cycles(COALESCING_TICK + 2000)
        monitor.check()
        env.host_axi.set_backpressure()
        env.host_axi.set_latency(read=(4, 4), write=(2, 2))
        env.log.info("messages by vector under back-pressure: %s",
                     {vector: len(monitor.messages(vector)) for vector in (1, 2)})
        await self.close()
