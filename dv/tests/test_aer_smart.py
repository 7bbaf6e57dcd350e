import pyuvm

from tb.config import REG_TIMEOUT_PROG, SECTORS_PER_WORDLINE, ST_SUCCESS, ST_WRITE_FAULT
from tb.logs import (CAUSE_TIMEOUT, EVENT_ERROR, EVENT_SMART, EVENT_VENDOR, FID_EVENT_CONFIG, INFO_DOORBELL_REGISTER,
                     LID_SMART)
from test_aer import AerTest

WL = SECTORS_PER_WORDLINE
TIMEOUT = 20_000


class SmartEventTest(AerTest):
    """A die that times out sets Critical Warning bit 2, reported when the configuration enables it."""

    config = 0
    fresh = True
    watchdog_cycles = 1_500_000

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        vendor = env.functional_vendor()
        vendor[REG_TIMEOUT_PROG] = TIMEOUT
        await env.start(pairs=2, vendor=vendor)
        self.expect(await agent.set_feature(FID_EVENT_CONFIG, self.config), ST_SUCCESS)
        die_address = (1 % build.channels, build.dies - 1)
        unit = die_address[0] * build.dies + die_address[1]
        written = (*die_address, 20)
        stuck = (*die_address, 21)
        idle = (*die_address, 22)
        self.expect(await env.write(env.lbas(*written, 0, WL), env.payload(WL)), ST_SUCCESS, 0)
        await self.before_timeout()

        # THE PROGRAM STAYS BUSY PAST ITS TIMEOUT
        die = env.nand.die(*die_address)
        env.model.die_stuck(unit)
        die.stick("program", match=lambda detail: detail == (stuck[2] // 2, stuck[2] % 2, 0), cycles=TIMEOUT + 1000)
        command = await env.write(env.lbas(*stuck, 0, WL), env.payload(WL))
        self.expect(command, ST_WRITE_FAULT, (1 << WL) - 1)
        env.model.die_timeout(unit)
        logs.notify([env.index(*written), env.index(*stuck)], CAUSE_TIMEOUT)
        logs.die_went_offline()
        await self.settle()
        await self.after_timeout()

        # AN IDLE CHUNK OF THE DIE STAYS FREE AND GETS NO ENTRY
        await env.check_chunks([env.index(*written), env.index(*stuck), env.index(*idle)])
        await self.check_pages()
        await self.drain_aers(vendor)
        await env.check_chunks([env.index(*written), env.index(*stuck)])
        await self.check_pages()
        await env.wait_nand_idle(quiet=5_000)
        await env.finish(chan_busy=False, reusable=False)

    async def before_timeout(self):
        pass

    async def after_timeout(self):
        pass


@pyuvm.test()
class SmartEventEnabled(SmartEventTest):
    config = 0x04

    async def before_timeout(self):
        # An error pending with no AER waiting, so all three types meet.
        await self.doorbell_error(missing=True)

    async def after_timeout(self):
        agent = self.agent
        first, second, third, fourth = [await agent.submit_aer() for _ in range(4)]
        await self.settle()
        self.expect_event(first, EVENT_ERROR, INFO_DOORBELL_REGISTER)
        self.expect_event(second, EVENT_SMART, 0)
        self.expect_event(third, EVENT_VENDOR, 0)
        self.expect_open([fourth])
        await agent.check_log(LID_SMART, 0, 16, rae=0)
        await self.settle()
        self.expect_open([fourth])


@pyuvm.test()
class SmartEventDisabled(SmartEventTest):
    config = 0xFB

    async def before_timeout(self):
        # Mask the vendor type first, so nothing may complete the waiting AER.
        agent = self.agent
        self.waiting = await agent.submit_aer()
        await self.program_failure((0, 0, 23))
        await self.settle()
        self.expect_event(self.waiting, EVENT_VENDOR, 0)
        self.waiting = await agent.submit_aer()

    async def after_timeout(self):
        self.expect_open([self.waiting])
        self.expect(await self.agent.set_feature(FID_EVENT_CONFIG, 0x04), ST_SUCCESS)
        await self.settle()
        self.expect_open([self.waiting])
