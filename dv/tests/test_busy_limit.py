import pyuvm

from tb.config import REG_TIMEOUT_PROG, SECTORS_PER_WORDLINE, ST_SUCCESS, ST_WRITE_FAULT
from tb.ticker import cycle_now
from test_fail_paths import FailPathTest, cycles

WL = SECTORS_PER_WORDLINE
FIRST_LIMIT = 60_000
SECOND_LIMIT = 2_000
BUSY = 30_000            # between the two limits
FIRE_LIMIT = 400_000


@pyuvm.test()
class BusyLimitWrittenDuringWait(FailPathTest):
    """TIMEOUT_PROG lowered while a program waits: that program keeps its limit, the next one takes the new one."""

    fresh = True

    async def body(self):
        env = self.env
        build = env.build
        vendor = env.functional_vendor()
        vendor[REG_TIMEOUT_PROG] = FIRST_LIMIT
        await env.start(pairs=2, vendor=vendor)
        channel, lun, chunk = 1 % build.channels, 0, 20
        unit = channel * build.dies + lun
        die = env.nand.die(channel, lun)

        # THE LIMIT DROPS BELOW THE BUSY TIME DURING THE WAIT
        trigger = die.stick("program", match=lambda detail: detail == (chunk // 2, chunk % 2, 0), cycles=BUSY)
        command = await env.write(env.lbas(channel, lun, chunk, 0, WL), env.payload(WL), wait=False)
        start = cycle_now()
        while not trigger.fired:
            if cycle_now() - start > FIRE_LIMIT:
                env.fail("the held program never reached the die")
            await cycles(20)
        await env.regs.write(REG_TIMEOUT_PROG, SECOND_LIMIT)
        await command.done.wait()
        self.expect(command, ST_SUCCESS, 0)

        # THE NEXT PROGRAM TAKES THE NEW LIMIT
        die.stick("program", match=lambda detail: detail == (chunk // 2, chunk % 2, 1), cycles=BUSY)
        env.model.die_stuck(unit)
        command = await env.write(env.lbas(channel, lun, chunk, WL, WL), env.payload(WL))
        self.expect(command, ST_WRITE_FAULT, (1 << WL) - 1)
        env.model.die_timeout(unit)
        await env.wait_nand_idle(quiet=5_000)
        await env.check_chunks([env.index(channel, lun, chunk)])
        await env.finish(reusable=False)
