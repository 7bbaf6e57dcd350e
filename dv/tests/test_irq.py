import pyuvm

from tb.config import SECTORS_PER_WORDLINE, ST_FEATURE_NOT_SAVEABLE, ST_INVALID_FIELD, ST_SUCCESS
from tb.irq import (COALESCING_TICK, FID_INTERRUPT_COALESCING, FID_INTERRUPT_VECTOR_CONFIG, MESSAGE_LATENCY,
                    IrqTest, cycles)
from tb.ticker import cycle_now

CHANGEABLE = 0x4
LONG_TIME = 255                     # 25.5 ms, never reached in these tests
CD = 1 << 16
WL = SECTORS_PER_WORDLINE


@pyuvm.test()
class DefaultOneMessagePerCompletion(IrqTest):
    async def body(self):
        monitor = await self.open({1: 1, 2: None})

        # DEFAULTS AND CAPABILITIES
        for select, value in ((0, 0), (1, 0), (2, 0), (3, CHANGEABLE)):
            await self.expect_feature(FID_INTERRUPT_COALESCING, value, select)
        for select, value in ((0, 1), (1, 1), (2, 1), (3, CHANGEABLE)):
            await self.expect_feature(FID_INTERRUPT_VECTOR_CONFIG, value, select, vector=1)
        command = await monitor.set_coalescing(7, 1, save=True)
        self.expect(command, ST_FEATURE_NOT_SAVEABLE, "Set Features 0x08 with SV")
        command = await monitor.set_vector(1, True, save=True)
        self.expect(command, ST_FEATURE_NOT_SAVEABLE, "Set Features 0x09 with SV")
        await self.expect_feature(FID_INTERRUPT_COALESCING, 0)
        await self.expect_feature(FID_INTERRUPT_VECTOR_CONFIG, 1, vector=1)

        # ONE MESSAGE PER COMPLETION, AFTER ITS CQE WRITE
        start = cycle_now()
        await self.complete(1, 6)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 6, since=start)
        await self.burst(1, 10)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()

        # NO INTERRUPTS ON THE QUEUE CREATED WITHOUT THEM
        await self.burst(2, 4)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.expect_count(0, len(monitor.acks(0, start)), since=start, what="on the admin vector")
        monitor.check()
        await self.close()


@pyuvm.test()
class ThresholdOne(IrqTest):
    async def body(self):
        monitor = await self.open({1: 1})
        command = await monitor.set_coalescing(0, LONG_TIME)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        await self.expect_feature(FID_INTERRUPT_COALESCING, LONG_TIME << 8)

        # EVERY COMPLETION REACHES A THRESHOLD OF ONE
        start = cycle_now()
        await self.complete(1, 10)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 10, since=start)
        await self.close()


@pyuvm.test()
class ThresholdEight(IrqTest):
    async def body(self):
        monitor = await self.open({1: 1})
        command = await monitor.set_coalescing(7, LONG_TIME)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        await self.expect_feature(FID_INTERRUPT_COALESCING, 7 | (LONG_TIME << 8))

        # TWENTY COMPLETIONS GIVE TWO MESSAGES AND LEAVE FOUR COUNTED
        start = cycle_now()
        await self.complete(1, 20)
        await cycles(5000)
        monitor.check()
        monitor.expect_count(1, 2, since=start)
        acks = monitor.acks(1, start)
        for message, ack in zip(monitor.messages(1, start), (acks[7], acks[15])):
            if not ack < message <= ack + MESSAGE_LATENCY:
                self.env.fail(f"threshold message at cycle {message}, the eighth completion was acknowledged at "
                              f"cycle {ack}")
        if monitor.counted(1) != 4:
            self.env.fail(f"model holds {monitor.counted(1)} completions, expected 4")

        # FOUR MORE REACH THE THRESHOLD
        await self.complete(1, 4)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 3, since=start)
        await self.close()


@pyuvm.test()
class TimeZeroSignalsEvery(IrqTest):
    async def body(self):
        monitor = await self.open({1: 1})
        command = await monitor.set_coalescing(7, 0)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        await self.expect_feature(FID_INTERRUPT_COALESCING, 7)

        # NO AGGREGATION TIME, SO NO AGGREGATION
        start = cycle_now()
        await self.complete(1, 5)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 5, since=start)
        await self.burst(1, 6)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        await self.close()


@pyuvm.test()
class CoalescingDisabledVector(IrqTest):
    async def body(self):
        monitor = await self.open({1: 1, 2: 2})
        command = await monitor.set_coalescing(7, LONG_TIME)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        command = await monitor.set_vector(1, True)
        self.expect(command, ST_SUCCESS, "Set Features 0x09 CD for vector 1")
        await self.expect_feature(FID_INTERRUPT_VECTOR_CONFIG, 1 | CD, vector=1)
        await self.expect_feature(FID_INTERRUPT_VECTOR_CONFIG, 2, vector=2)
        for select in (1, 2):
            await self.expect_feature(FID_INTERRUPT_VECTOR_CONFIG, 1, select, vector=1)

        # VECTOR 1 SIGNALS EVERY COMPLETION, VECTOR 2 EVERY EIGHTH
        start = cycle_now()
        for _ in range(8):
            await self.complete(1)
            await self.complete(2)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 8, since=start)
        monitor.expect_count(2, 1, since=start)

        # CD CLEARED AGAIN: VECTOR 1 COALESCES FROM ITS NEXT COMPLETION
        command = await monitor.set_vector(1, False)
        self.expect(command, ST_SUCCESS, "Set Features 0x09 clearing CD")
        await self.expect_feature(FID_INTERRUPT_VECTOR_CONFIG, 1, vector=1)
        middle = cycle_now()
        await self.complete(1, 8)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 1, since=middle)
        await self.close()


@pyuvm.test()
class AdminVectorNeverCoalesced(IrqTest):
    async def body(self):
        monitor = await self.open({1: 1})
        command = await monitor.set_coalescing(7, LONG_TIME)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")

        # A SET FOR VECTOR 0 SUCCEEDS AND CD STAYS 1
        command = await monitor.set_vector(0, False)
        self.expect(command, ST_SUCCESS, "Set Features 0x09 for vector 0")
        for select, value in ((0, CD), (1, CD), (2, CD)):
            await self.expect_feature(FID_INTERRUPT_VECTOR_CONFIG, value, select, vector=0)

        # EVERY ADMIN COMPLETION IS SIGNALLED
        start = cycle_now()
        for _ in range(8):
            await self.expect_feature(FID_INTERRUPT_COALESCING, 7 | (LONG_TIME << 8))
            await cycles(MESSAGE_LATENCY)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        acks = len(monitor.acks(0, start))
        if acks < 8:
            self.env.fail(f"only {acks} admin completions acknowledged")
        monitor.expect_count(0, acks, since=start, what="on the admin vector")

        # I/O STILL COALESCES
        await self.complete(1, 8)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 1, since=start)
        await self.close()


@pyuvm.test()
class SharedVector(IrqTest):
    async def body(self):
        monitor = await self.open({1: 1, 2: 1, 3: 3})
        command = await monitor.set_coalescing(3, LONG_TIME)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")

        # TWO CQS COUNT TOGETHER ON VECTOR 1
        start = cycle_now()
        for round_number in range(6):
            await self.complete(1 + round_number % 2)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 1, since=start)
        await self.complete(2, 1)
        await self.complete(1, 1)
        await self.complete(3, 4)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 2, since=start)
        monitor.expect_count(3, 1, since=start)

        # A DELETED CQ LEAVES ITS COMPLETIONS COUNTED ON THE VECTOR
        host = self.env.host
        await self.complete(1, 2)
        for command in (await host.delete_sq(1), await host.delete_cq(1)):
            self.expect(command, ST_SUCCESS, f"{command}")
        await self.complete(2, 1)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 2, since=start, what="with three of four counted")
        await self.complete(2, 1)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 3, since=start)
        await self.close()


@pyuvm.test()
class ChangesTakeEffectAtNextCompletion(IrqTest):
    async def body(self):
        monitor = await self.open({1: 1, 2: 2})
        command = await monitor.set_coalescing(7, LONG_TIME)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")

        # A LOWER THRESHOLD UNDER A COUNT OF FIVE
        start = cycle_now()
        await self.complete(1, 5)
        command = await monitor.set_coalescing(1, LONG_TIME)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 0, since=start, what="before the next completion")
        await self.complete(1, 1)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 1, since=start, what="at the completion after the change")
        await self.complete(1, 2)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 2, since=start)

        # CD SET UNDER A COUNT: THE NEXT COMPLETION SENDS FOR ALL
        await self.complete(2, 1)
        command = await monitor.set_vector(2, True)
        self.expect(command, ST_SUCCESS, "Set Features 0x09")
        await cycles(4 * MESSAGE_LATENCY)
        monitor.expect_count(2, 0, since=start, what="before the next completion")
        await self.complete(2, 1)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(2, 1, since=start)

        # TIME CLEARED UNDER A COUNT
        await self.complete(1, 1)
        command = await monitor.set_coalescing(1, 0)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        await cycles(4 * MESSAGE_LATENCY)
        monitor.expect_count(1, 2, since=start, what="before the next completion")
        await self.complete(1, 1)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        monitor.expect_count(1, 3, since=start)
        await self.close()


@pyuvm.test()
class VectorConfigInvalidVector(IrqTest):
    async def body(self):
        monitor = await self.open({1: 1})
        vectors = self.env.build.io_queues + 1

        # IV NOT BELOW THE NUMBER OF VECTORS
        for vector in (vectors, vectors + 1, 0xFFFF):
            command = await monitor.get_feature(FID_INTERRUPT_VECTOR_CONFIG, 0, vector)
            self.expect(command, ST_INVALID_FIELD, f"Get Features 0x09 for IV {vector}")
            command = await monitor.set_vector(vector, True)
            self.expect(command, ST_INVALID_FIELD, f"Set Features 0x09 for IV {vector}")

        # SELECT VALUES PAST 3
        for fid in (FID_INTERRUPT_COALESCING, FID_INTERRUPT_VECTOR_CONFIG):
            for select in (4, 7):
                command = await monitor.get_feature(fid, select, 1)
                self.expect(command, ST_INVALID_FIELD, f"Get Features 0x{fid:02x} SEL {select}")

        # THE LAST VECTOR IS VALID
        command = await monitor.set_vector(vectors - 1, True)
        self.expect(command, ST_SUCCESS, f"Set Features 0x09 for IV {vectors - 1}")
        await self.expect_feature(FID_INTERRUPT_VECTOR_CONFIG, (vectors - 1) | CD, vector=vectors - 1)
        command = await monitor.set_vector(vectors - 1, False)
        self.expect(command, ST_SUCCESS, f"Set Features 0x09 for IV {vectors - 1}")
        await self.complete(1, 2)
        await cycles(4 * MESSAGE_LATENCY)
        monitor.check()
        await self.close()


@pyuvm.test()
class CoalescingUnderTraffic(IrqTest):
    async def body(self):
        env = self.env
        build = env.build
        monitor = await self.open({1: 1, 2: 2, 3: 3, 4: 3})
        command = await monitor.set_coalescing(3, 1)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        command = await monitor.set_vector(2, True)
        self.expect(command, ST_SUCCESS, "Set Features 0x09")

        # WRITES AND READS ON FOUR QUEUES, THREE VECTORS
        targets = [(number % build.channels, (number // build.channels) % build.dies, 30 + number)
                   for number in range(8)]
        commands = []
        for number, target in enumerate(targets):
            start = env.model.chunk(env.index(*target)).rp
            commands.append(await env.write(env.lbas(*target, start, WL), env.payload(WL), sqid=1 + number % 4,
                                            wait=False))
            commands.append(await env.read([self.unwritten_lba(number)], sqid=1 + (number + 1) % 4, wait=False))
        await env.host.wait_all(commands)
        for number, target in enumerate(targets):
            commands.append(await env.read(env.lbas(*target, 0, 4), sqid=1 + (number + 2) % 4, wait=False))
        await env.host.wait_all(commands)

        # EVERY COUNT ENDS BY THRESHOLD OR TIME
        await cycles(COALESCING_TICK + 1000)
        states = monitor.check()
        timed = sum(state.timer_messages for vector in (1, 3) for state in states[vector][:1])
        env.log.info("messages by vector: %s, %d by the aggregation time",
                     {vector: len(monitor.messages(vector)) for vector in (1, 2, 3)}, timed)
        await self.close()
