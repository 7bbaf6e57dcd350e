import pyuvm

from tb.config import ST_SUCCESS, ST_UNWRITTEN
from tb.irq import MESSAGE_LATENCY, IrqTest, cycles
from tb.ticker import cycle_now

SETTLE = 8 * MESSAGE_LATENCY
BURST = 40
MASK_AFTER = 12          # completions acknowledged before the mask is written
REACH_LIMIT = 50_000
RESPONSE_HOLD = 400      # host write response latency while the unmask is written
RESPONSE_DRAIN = 16      # cycles for the responses already due to go out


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

    async def masked_mid_burst(self):
        """Vector 1 masked inside its burst, unmasked inside a burst of vector 2, then the other way round."""
        monitor = self.monitor
        for masked_vector, other in ((1, 2), (2, 1)):
            # MASKED WHILE ITS OWN COMPLETIONS ARE ACKNOWLEDGED
            commands = await self.start_burst(masked_vector, BURST)
            await self.after_acks(masked_vector, MASK_AFTER)
            if all(command.done.is_set() for command in commands):
                self.env.fail(f"test setup: the burst on vector {masked_vector} ended before the mask")
            await monitor.mask(masked_vector)
            await self.end_burst(masked_vector, commands)
            await cycles(SETTLE)
            monitor.check()
            await monitor.check_pending()
            if not monitor.settled(masked_vector, "pending"):
                self.env.fail(f"test setup: no message of vector {masked_vector} was turned into its pending bit")

            # UNMASKED WHILE THE OTHER VECTOR'S COMPLETIONS ARE ACKNOWLEDGED
            commands = await self.start_burst(other, BURST)
            await self.after_acks(other, MASK_AFTER)
            unmasked = cycle_now()
            await monitor.mask(masked_vector, False)
            await self.end_burst(other, commands)
            await cycles(SETTLE)
            monitor.check()
            await monitor.check_pending()
            monitor.expect_count(masked_vector, 1, since=unmasked, what="at the unmask")


@pyuvm.test()
class VectorMaskedMidBurst(BurstTest):
    """Not coalesced: every completion owes a message, and the mask turns them into one pending bit."""

    async def body(self):
        await self.open({1: 1, 2: 2})
        await self.masked_mid_burst()
        await self.close()


@pyuvm.test()
class VectorMaskedMidBurstCoalesced(BurstTest):
    """THR = 3 with a timer that never expires: the count carries on under the mask."""

    async def body(self):
        monitor = await self.open({1: 1, 2: 2})
        command = await monitor.set_coalescing(3, 255)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        await self.masked_mid_burst()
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


class UnmaskTest(BurstTest):
    """A vector unmasked while CQE writes of its own burst are in flight on the host port.

    The host holds its write responses around the unmask, so a message may
    wait for them beyond the 40 cycles promised to a host port without
    delay. The interrupt model gets a latency that covers the hold, and the
    message counts stay exact.
    """

    async def open(self, queues, **options):
        return await super().open(queues, latency=MESSAGE_LATENCY + 2 * RESPONSE_HOLD, **options)

    async def unmasked_mid_burst(self):
        env = self.env
        monitor = self.monitor
        axi = env.host_axi

        # A BURST UNDER THE MASK SETS THE PENDING BIT
        await monitor.mask(1)
        commands = await self.start_burst(1, BURST)
        await self.end_burst(1, commands)
        await cycles(SETTLE)
        monitor.check()
        await monitor.check_pending()
        if not monitor.settled(1, "pending"):
            env.fail("test setup: the burst under the mask left no pending bit")

        # THE UNMASK COMES BETWEEN CQE WRITES AND THEIR ACKNOWLEDGEMENTS
        # Write responses are held while the register write runs, so no
        # completion of the vector is counted inside it and the model,
        # which takes the unmask at its write response, stays exact.
        commands = await self.start_burst(1, BURST)
        await self.after_acks(1, MASK_AFTER)
        latency = axi.write_latency
        axi.set_latency(write=RESPONSE_HOLD)
        await cycles(RESPONSE_DRAIN)
        unmasked = cycle_now()
        await monitor.mask(1, False)
        during = len(monitor.acks(1, since=unmasked))
        axi.set_latency(write=latency)
        if during:
            env.fail(f"test setup: {during} completions of vector 1 acknowledged during the unmask")
        if all(command.done.is_set() for command in commands):
            env.fail("test setup: the burst on vector 1 ended before the unmask")
        await self.end_burst(1, commands)
        await cycles(SETTLE)
        monitor.check()
        await monitor.check_pending()
        return unmasked


@pyuvm.test()
class VectorUnmaskedMidBurst(UnmaskTest):
    """Not coalesced: one message for the pending bit, then one for each completion after the unmask."""

    async def body(self):
        monitor = await self.open({1: 1, 2: 2})
        unmasked = await self.unmasked_mid_burst()
        after = len(monitor.acks(1, since=unmasked))
        monitor.expect_count(1, after + 1, since=unmasked, what="from the unmask")
        await self.close()


@pyuvm.test()
class VectorUnmaskedMidBurstCoalesced(UnmaskTest):
    """THR = 3: the count of the burst carries across the unmask."""

    async def body(self):
        monitor = await self.open({1: 1, 2: 2})
        command = await monitor.set_coalescing(3, 255)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        await self.unmasked_mid_burst()
        await self.close()
