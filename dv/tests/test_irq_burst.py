import pyuvm

from tb.config import ST_SUCCESS, ST_UNWRITTEN
from tb.irq import MESSAGE_LATENCY, IrqTest, cycles
from tb.ticker import cycle_now

SETTLE = 8 * MESSAGE_LATENCY
BURST = 40
MASK_AFTER = 12          # completions acknowledged before the mask is written
REACH_LIMIT = 50_000


class BurstTest(IrqTest):
    """Masks written while a burst of completions of the vector is being acknowledged."""

    async def start_burst(self, sqid, count):
        env = self.env
        commands = []
        for _ in range(count):
            self.serial += 1
            commands.append(await env.read([self.unwritten_lba(self.serial)], sqid=sqid, ring=False, wait=False))
        await env.host.ring(sqid)
        return commands

    async def after_acks(self, sqid, count):
        cq = self.env.host.cqs[self.env.host.sqs[sqid].cqid]
        mark = len(cq.ack_cycles)
        start = cycle_now()
        while len(cq.ack_cycles) < mark + count:
            if cycle_now() - start > REACH_LIMIT:
                self.env.fail(f"CQ {cq.qid}: {len(cq.ack_cycles) - mark} of {count} completions acknowledged")
            await cycles(2)

    async def end_burst(self, sqid, commands):
        await self.env.host.wait_all(commands)
        for command in commands:
            self.expect(command, ST_UNWRITTEN)
        await self.acknowledged(sqid)

    async def masked_mid_burst(self, mask, unmask):
        """Vector 1 masked inside its burst, unmasked inside a burst of vector 2, then the other way round."""
        monitor = self.monitor
        start = cycle_now()
        for masked_vector, other in ((1, 2), (2, 1)):
            # MASKED WHILE ITS OWN COMPLETIONS ARE ACKNOWLEDGED
            commands = await self.start_burst(masked_vector, BURST)
            await self.after_acks(masked_vector, MASK_AFTER)
            if all(command.done.is_set() for command in commands):
                self.env.fail(f"test setup: the burst on vector {masked_vector} ended before the mask")
            await mask(masked_vector)
            await self.end_burst(masked_vector, commands)
            await cycles(SETTLE)
            masked = cycle_now()
            monitor.check()
            await monitor.check_pending()
            if not monitor.settled(masked_vector, "pending"):
                self.env.fail(f"test setup: no message of vector {masked_vector} was turned into its pending bit")
            monitor.expect_count(masked_vector, 0, since=masked, what="after its burst under the mask")

            # UNMASKED WHILE THE OTHER VECTOR'S COMPLETIONS ARE ACKNOWLEDGED
            commands = await self.start_burst(other, BURST)
            await self.after_acks(other, MASK_AFTER)
            unmasked = cycle_now()
            await unmask(masked_vector)
            await self.end_burst(other, commands)
            await cycles(SETTLE)
            monitor.check()
            await monitor.check_pending()
            monitor.expect_count(masked_vector, 1, since=unmasked, what="at the unmask")
        return start


@pyuvm.test()
class VectorMaskedMidBurst(BurstTest):
    """Not coalesced: every completion owes a message, and the mask turns them into one pending bit."""

    async def body(self):
        monitor = await self.open({1: 1, 2: 2})
        await self.masked_mid_burst(monitor.mask, lambda vector: monitor.mask(vector, False))
        await self.close()


@pyuvm.test()
class VectorMaskedMidBurstCoalesced(BurstTest):
    """THR = 3 with a timer that never expires: the count carries on under the mask."""

    async def body(self):
        monitor = await self.open({1: 1, 2: 2})
        command = await monitor.set_coalescing(3, 255)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        await self.masked_mid_burst(monitor.mask, lambda vector: monitor.mask(vector, False))
        await self.close()


@pyuvm.test()
class FunctionMaskedMidBurst(BurstTest):
    """The function mask set inside a burst on both vectors and cleared with none in flight."""

    async def body(self):
        monitor = await self.open({1: 1, 2: 2})
        first = await self.start_burst(1, BURST)
        second = await self.start_burst(2, BURST)
        await self.after_acks(1, MASK_AFTER)
        await monitor.function_mask(True)
        await self.end_burst(1, first)
        await self.end_burst(2, second)
        await cycles(SETTLE)
        masked = cycle_now()
        monitor.check()
        await monitor.check_pending()
        # Vector 2 may have ended its burst before the mask, so the model decides its pending bit.
        pending = {vector: monitor.settled(vector, "pending") for vector in (1, 2)}
        if not pending[1]:
            self.env.fail("test setup: no completion of vector 1 came under the function mask")
        for vector in (1, 2):
            monitor.expect_count(vector, 0, since=masked, what="after the bursts under the function mask")
        await monitor.function_mask(False)
        cleared = cycle_now()
        await cycles(SETTLE)
        monitor.check()
        await monitor.check_pending()
        for vector in (1, 2):
            monitor.expect_count(vector, int(pending[vector]), since=cleared, what="after the function mask")
        await self.close()
