import pyuvm

from tb.config import ST_SUCCESS
from tb.irq import (COALESCING_TICK, FID_INTERRUPT_COALESCING, FID_INTERRUPT_VECTOR_CONFIG, MESSAGE_LATENCY,
                    InterruptMonitor, IrqTest, cycles)
from tb.ticker import cycle_now


class TimeTest(IrqTest):
    watchdog_cycles = 4_000_000

    async def timed_round(self, vector, sqid, count, time):
        """Completions below the threshold, then the message the aggregation time sends."""
        monitor = self.monitor
        start = cycle_now()
        await self.complete(sqid, count)
        first = monitor.acks(vector, start)[0]
        limit = time * COALESCING_TICK + MESSAGE_LATENCY
        messages = await self.wait_messages(vector, 1, limit + 1000, since=start)
        monitor.check()
        if len(messages) != 1:
            self.env.fail(f"vector {vector}: {len(messages)} messages for {count} completions under an aggregation "
                          f"time of {time}, expected 1")
        delay = messages[0] - first
        low = (time - 1) * COALESCING_TICK
        if not low < delay <= limit:
            self.env.fail(f"vector {vector}: message {delay} cycles after the first completion, expected more than "
                          f"{low} and at most {limit}")
        self.env.log.info("aggregation time %d: message %d cycles after the first of %d completions", time, delay,
                          count)
        return delay


@pyuvm.test()
class TimeLimitOne(TimeTest):
    async def body(self):
        monitor = await self.open({1: 1})
        command = await monitor.set_coalescing(7, 1)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        await self.expect_feature(FID_INTERRUPT_COALESCING, 7 | (1 << 8))

        # THREE ROUNDS AT DIFFERENT TICK PHASES
        delays = []
        for offset in (1000, 21_000, 43_000):
            await self.after_tick(offset)
            delays.append(await self.timed_round(1, 1, 3, 1))
        if len(set(delays)) == 1:
            self.env.fail(f"every round waited {delays[0]} cycles, so the time is not taken from a free tick")

        # A RUNNING TIMER KEEPS ITS TICKS WHEN TIME GROWS
        await self.after_tick(2000)
        start = cycle_now()
        await self.complete(1, 1)
        command = await monitor.set_coalescing(7, 3)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        await self.wait_messages(1, 1, COALESCING_TICK + 2000, since=start)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 1, since=start, what="one tick after the completion that started the timer")
        await self.close()


@pyuvm.test()
class TimeLimitTwo(TimeTest):
    async def body(self):
        monitor = await self.open({1: 1, 2: 2})
        command = await monitor.set_coalescing(3, 2)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        await self.expect_feature(FID_INTERRUPT_COALESCING, 3 | (2 << 8))

        # THE TIME SENDS TWO COMPLETIONS
        await self.after_tick(5000)
        await self.timed_round(1, 1, 2, 2)

        # THE THRESHOLD COMES FIRST AND STOPS THE TIMER
        await self.after_tick(5000)
        start = cycle_now()
        await self.complete(1, 4)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 1, since=start, what="at the threshold")
        await cycles(2 * COALESCING_TICK + 1000)
        monitor.check()
        monitor.expect_count(1, 1, since=start, what="two ticks after the threshold message")

        # ONE COMPLETION ON EACH VECTOR, ONE TIMER EACH
        await self.after_tick(17_000)
        start = cycle_now()
        await self.complete(1, 1)
        await cycles(9_000)
        await self.complete(2, 1)
        await self.wait_messages(2, 1, 2 * COALESCING_TICK + 2000, since=start)
        await cycles(1000)
        monitor.check()
        monitor.expect_count(1, 1, since=start)
        monitor.expect_count(2, 1, since=start)
        await self.close()


@pyuvm.test()
class ResetClearsCounts(TimeTest):
    async def body(self):
        env = self.env
        monitor = await self.open({1: 1, 2: 2})
        command = await monitor.set_coalescing(7, 1)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        command = await monitor.set_vector(2, True)
        self.expect(command, ST_SUCCESS, "Set Features 0x09")

        # A COUNT WITH ITS TIMER RUNNING, AND A PENDING BIT
        await monitor.mask(2)
        await self.after_tick(2000)
        await self.complete(1, 3)
        await self.complete(2, 1)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        await monitor.check_pending()
        if monitor.counted(1) != 3:
            env.fail(f"model holds {monitor.counted(1)} completions on vector 1, expected 3")

        # RST_N, THEN A FULL BRING-UP WELL PAST THE OLD TIMER
        await env.reset()
        await env.bring_up(pairs=0)
        self.monitor = monitor = InterruptMonitor(env)
        await monitor.check_pending()
        for qid in (1, 2):
            await env.host.program_msix(qid)
            command = await env.host.create_cq(qid, 64, vector=qid)
            self.expect(command, ST_SUCCESS, f"create CQ {qid}")
            command = await env.host.create_sq(qid, 64, qid)
            self.expect(command, ST_SUCCESS, f"create SQ {qid}")
        await self.expect_feature(FID_INTERRUPT_COALESCING, 0)
        await self.expect_feature(FID_INTERRUPT_VECTOR_CONFIG, 2, vector=2)
        await cycles(COALESCING_TICK)
        monitor.check()
        monitor.expect_count(1, 0, what="after rst_n")

        # DEFAULTS: EVERY COMPLETION SIGNALLED
        start = cycle_now()
        await self.complete(1, 2)
        await self.complete(2, 2)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 2, since=start)
        monitor.expect_count(2, 2, since=start)
        await self.close()
