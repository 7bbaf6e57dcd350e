import pyuvm

from tb.config import ST_SUCCESS, ST_UNWRITTEN
from tb.irq import COALESCING_TICK, MESSAGE_LATENCY, IrqTest, cycles
from tb.ticker import cycle_now

SETTLE = 8 * MESSAGE_LATENCY        # long enough for every owed message of a burst
TIMER_WAIT = COALESCING_TICK + 2000


class ExactTest(IrqTest):
    """Bursts behind one doorbell per queue, so that completions are acknowledged back to back."""

    async def bursts(self, counts):
        env = self.env
        commands = []
        for sqid, count in counts.items():
            for _ in range(count):
                self.serial += 1
                commands.append(await env.read([self.unwritten_lba(self.serial)], sqid=sqid, ring=False,
                                               wait=False))
        for sqid in counts:
            await env.host.ring(sqid)
        await env.host.wait_all(commands)
        for command in commands:
            self.expect(command, ST_UNWRITTEN)
        for sqid in counts:
            await self.acknowledged(sqid)

    async def coalesce(self, threshold, time):
        command = await self.monitor.set_coalescing(threshold, time)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")

    def expect_counts(self, counts, since, what=""):
        self.monitor.check()
        for vector, count in counts.items():
            self.monitor.expect_count(vector, count, since=since, what=what)


@pyuvm.test()
class BackToBackNotCoalesced(ExactTest):
    async def body(self):
        await self.open({1: 1, 2: 2})

        # EVERY COMPLETION OWES ITS OWN MESSAGE
        start = cycle_now()
        await self.bursts({1: 24, 2: 24})
        await cycles(SETTLE)
        self.expect_counts({1: 24, 2: 24}, start)
        await self.close()


@pyuvm.test()
class BackToBackThresholdOne(ExactTest):
    async def body(self):
        await self.open({1: 1})
        await self.coalesce(0, 1)

        # THR = 0: A MESSAGE FOR EVERY COMPLETION, NOTHING LEFT FOR THE TIMER
        await self.after_tick(1000)
        start = cycle_now()
        await self.bursts({1: 20})
        await cycles(SETTLE)
        self.expect_counts({1: 20}, start)
        await cycles(TIMER_WAIT)
        self.expect_counts({1: 20}, start, "after a tick")
        await self.close()


@pyuvm.test()
class BackToBackThresholdEight(ExactTest):
    async def body(self):
        await self.open({1: 1, 2: 2})
        await self.coalesce(7, 1)

        # THR = 7: 2 AT THE THRESHOLD AND ONE AT THE TIMER FOR 20, 3 FOR 24
        await self.after_tick(1000)
        start = cycle_now()
        await self.bursts({1: 20, 2: 24})
        await cycles(SETTLE)
        self.expect_counts({1: 2, 2: 3}, start, "before the timer")
        await cycles(TIMER_WAIT)
        self.expect_counts({1: 3, 2: 3}, start, "after the timer")
        await self.close()


@pyuvm.test()
class CoalescingDisabledBackToBack(ExactTest):
    async def body(self):
        await self.open({1: 1, 2: 2})
        await self.coalesce(7, 1)
        command = await self.monitor.set_vector(2, True)
        self.expect(command, ST_SUCCESS, "Set Features 0x09")

        # CD ON VECTOR 2: ONE MESSAGE A COMPLETION BESIDE A COALESCED VECTOR
        await self.after_tick(1000)
        start = cycle_now()
        await self.bursts({1: 18, 2: 18})
        await cycles(SETTLE)
        self.expect_counts({1: 2, 2: 18}, start)

        # CD CLEARED: VECTOR 2 COALESCES FROM ITS NEXT COMPLETION
        command = await self.monitor.set_vector(2, False)
        self.expect(command, ST_SUCCESS, "Set Features 0x09")
        await self.after_tick(1000)
        middle = cycle_now()
        await self.bursts({2: 12})
        await cycles(SETTLE)
        self.expect_counts({2: 1}, middle, "before the timer")
        await cycles(TIMER_WAIT)
        self.expect_counts({2: 2}, middle, "after the timer")
        await self.close()


@pyuvm.test()
class MaskMidTraffic(ExactTest):
    async def body(self):
        monitor = await self.open({1: 1, 2: 2})
        await self.coalesce(3, 255)

        # TWO MESSAGES BEFORE THE MASK, ONE A COMPLETION ON THE CD VECTOR
        command = await monitor.set_vector(2, True)
        self.expect(command, ST_SUCCESS, "Set Features 0x09")
        start = cycle_now()
        await self.bursts({1: 9, 2: 6})
        await cycles(SETTLE)
        self.expect_counts({1: 2, 2: 6}, start, "before the mask")

        # MASKED WITH ONE COUNTED: THE THRESHOLD SETS THE PENDING BIT ONLY
        await monitor.mask(1)
        masked = cycle_now()
        await self.bursts({1: 10, 2: 6})
        await cycles(SETTLE)
        self.expect_counts({1: 0, 2: 6}, masked, "while masked")
        await monitor.check_pending()
        if monitor.counted(1) != 3:
            self.env.fail(f"model holds {monitor.counted(1)} completions under the mask, expected 3")

        # UNMASK: ONE MESSAGE FOR BOTH THRESHOLDS, THEN THE COUNT CARRIES ON
        await monitor.mask(1, False)
        unmasked = cycle_now()
        await cycles(SETTLE)
        self.expect_counts({1: 1}, unmasked, "at the unmask")
        await monitor.check_pending()
        await self.bursts({1: 5, 2: 3})
        await cycles(SETTLE)
        self.expect_counts({1: 3, 2: 3}, unmasked)
        self.expect_counts({1: 5, 2: 15}, start)
        await self.close()


@pyuvm.test()
class FunctionMask(ExactTest):
    async def body(self):
        monitor = await self.open({1: 1, 2: 2})

        # EVERY VECTOR HELD BY THE FUNCTION MASK
        await monitor.function_mask(True)
        start = cycle_now()
        await self.bursts({1: 5, 2: 3})
        await cycles(SETTLE)
        self.expect_counts({1: 0, 2: 0}, start, "under the function mask")
        await monitor.check_pending()

        # A VECTOR MASK OF ITS OWN KEEPS VECTOR 2 HELD AFTER THE FUNCTION MASK
        await monitor.mask(2)
        await monitor.function_mask(False)
        cleared = cycle_now()
        await cycles(SETTLE)
        self.expect_counts({1: 1, 2: 0}, cleared, "after the function mask")
        await monitor.check_pending()
        await monitor.mask(2, False)
        await cycles(SETTLE)
        self.expect_counts({1: 1, 2: 1}, cleared)
        await monitor.check_pending()
        await self.close()
