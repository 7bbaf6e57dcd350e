import pyuvm

from tb.config import SECTORS_PER_WORDLINE, ST_SUCCESS, ST_UNWRITTEN, ST_WRITE_FAULT, ST_WRITE_NEXT_UNIT
from tb.logs import CAUSE_ERASE, CAUSE_PROGRAM, LID_SMART
from test_logs import LogTest

WL = SECTORS_PER_WORDLINE


@pyuvm.test()
class SmartCounters(LogTest):
    """Data units, commands, media errors, error entries and unsafe shutdowns."""

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        await env.start(pairs=2)
        await self.check_pages()

        # WRITES, READS, COPIES AND RESETS
        first = (0, 0, 30)
        second = (1 % build.channels, 1 % build.dies, 31)
        copied = (2 % build.channels, 0, 32)
        self.expect(await env.write(env.lbas(*first, 0, 2 * WL), env.payload(2 * WL)), ST_SUCCESS, 0)
        self.expect(await env.write(env.lbas(*second, 0, WL), env.payload(WL), sqid=2), ST_SUCCESS, 0)
        self.expect(await env.read(env.lbas(*first, 0, 2 * WL) + env.lbas(*second, 0, 6)), ST_SUCCESS, 0)
        self.expect(await env.read([build.lba(*second, 3)]), ST_SUCCESS, 0)
        self.expect(await env.copy(env.lbas(*first, 0, WL), env.lbas(*copied, 0, WL)), ST_SUCCESS, 0)
        self.expect(await env.chunk_reset([build.lba(*second, 0)]), ST_SUCCESS, 0)
        await self.check_pages()
        await agent.check_log(LID_SMART, 32, 64)
        await agent.check_log(LID_SMART, 36, 8)
        await agent.check_log(LID_SMART, 100, 52)

        # 64-ENTRY COMMANDS AND ERRORS THAT ARE NOT MEDIA ERRORS
        lbas = env.lbas(*first, 0, 2 * WL) * 3
        self.expect(await env.read(lbas[:64]), ST_SUCCESS, 0)
        self.expect(await env.read([build.lba(*second, 0)] * 64), ST_UNWRITTEN)
        self.expect(await env.write(env.lbas(*first, 5, WL), env.payload(WL)), ST_WRITE_NEXT_UNIT)
        await self.check_pages()

        # PROGRAM AND ERASE FAILURES ARE MEDIA ERRORS
        failing = (3 % build.channels, 0, 33)
        erasing = (4 % build.channels, 0, 34)
        env.nand.die(*failing[:2]).program_failures.add((failing[2] // 2, failing[2] % 2, 1))
        self.expect(await env.write(env.lbas(*failing, 0, 2 * WL), env.payload(2 * WL)), ST_WRITE_FAULT,
                    ((1 << WL) - 1) << WL)
        logs.notify([env.index(*failing)], CAUSE_PROGRAM)
        self.expect(await env.write(env.lbas(*erasing, 0, WL), env.payload(WL)), ST_SUCCESS, 0)
        env.nand.die(*erasing[:2]).erase_failures.add((erasing[2] // 2, erasing[2] % 2))
        self.expect(await env.chunk_reset([build.lba(*erasing, 0)]), ST_WRITE_FAULT, 1)
        logs.notify([env.index(*erasing)], CAUSE_ERASE)
        await self.check_pages()

        # UNSAFE SHUTDOWNS: A PLAIN DISABLE COUNTS, A COMPLETED SHUTDOWN DOES NOT
        await env.host.disable()
        await env.bring_up(pairs=2, scan=False)
        await self.check_pages()
        await self.shut_down(1)
        await env.host.disable()
        await env.bring_up(pairs=2, scan=False)
        await self.shut_down(2)
        await env.host.disable()
        await env.bring_up(pairs=2, scan=False)
        await self.check_pages()
        await env.finish()
