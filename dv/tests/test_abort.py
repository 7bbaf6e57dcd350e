import dataclasses

import pyuvm

from tb.config import (OPC_ABORT, OPC_VECTOR_WRITE, REG_TIMEOUT_READ, SECTORS_PER_PAGE, SECTORS_PER_WORDLINE,
                       ST_SUCCESS, ST_UNRECOVERED_READ, status_name)
from tb.logs import LID_NOTE, LID_SMART, ST_ABORT_REQUESTED
from tb.ticker import cycle_now
from test_logs import LogTest, cycles

WL = SECTORS_PER_WORDLINE
TIMEOUT = 100_000
CREDIT_READS = 16        # 16 x 64 entries, more than the op credits admission holds
FULL_CHUNK = 40
SETTLED = 4_000          # a fetched command has its tag well within this
ROUNDS = 12
TRAFFIC_CHUNK = 50
TRAFFIC_WORDLINES = 4
TRAFFIC_WRITE_CHUNK = 51
TRAFFIC_READS = 18       # 18 x 64 entries, past the 960 op credits of admission
TRAFFIC_ABORTS = 3
TRAFFIC_ROUNDS = 2
SLOW_READ = 3_000


class AbortTest(LogTest):
    async def abort(self, sqid, cid):
        command = await self.env.host.admin(OPC_ABORT, {10: sqid & 0xFFFF | (cid & 0xFFFF) << 16})
        self.expect(command, ST_SUCCESS)
        return command.completion.dw0 & 1 == 0

    async def expect_abort(self, sqid, cid, aborted, what):
        seen = await self.abort(sqid, cid)
        if seen != aborted:
            self.env.fail(f"Abort of {what} (SQID {sqid} CID 0x{cid:04x}) reports "
                          f"{'aborted' if seen else 'not aborted'}")

    def expect_aborted(self, command):
        completion = command.completion
        every = (1 << command.entries) - 1
        if completion.status != ST_ABORT_REQUESTED or completion.bitmap != every:
            self.env.fail(f"{command}: {status_name(completion.status)} bitmap 0x{completion.bitmap:x} after its "
                          f"Abort, expected Command Abort Requested on every entry (0x{every:x})")


@pyuvm.test()
class AbortAtAdmission(AbortTest):
    """Reads stuck behind a busy die hold every op credit, so later commands wait at admission."""

    fresh = True
    watchdog_cycles = 2_500_000

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        agent, logs = self.attach()
        die_address = (build.channels - 1, 0)
        unit = die_address[0] * build.dies + die_address[1]
        env.preload([(*die_address, FULL_CHUNK, 64)])
        vendor = env.functional_vendor()
        vendor[REG_TIMEOUT_READ] = TIMEOUT
        await env.start(pairs=3, vendor=vendor)
        await self.check_pages()

        # EVERY READ STAYS ON THE DIE OR IN ITS QUEUE
        die = env.nand.die(*die_address)
        env.model.die_stuck(unit)
        trigger = die.stick("read")
        sectors = [4 * step for step in range(64)]
        lbas = [build.lba(*die_address, FULL_CHUNK, sector) for sector in sectors]
        reads = [await env.read(lbas, sqid=1, wait=False, predict=number < CREDIT_READS - 1)
                 for number in range(CREDIT_READS)]
        await cycles(SETTLED)
        if not trigger.fired:
            env.fail(f"no read reached {die.name}")

        # A WRITE AND THE LAST READ WAIT AT ADMISSION
        target = (0, 0, 41)
        waiting = await env.write(env.lbas(*target, 0, WL), env.payload(WL), sqid=2, wait=False, predict=False)
        held = await env.write(env.lbas(0, 0, 42, 0, WL), env.payload(WL), sqid=3, wait=False)
        await cycles(SETTLED)
        for command in (waiting, held, reads[-1]):
            if command.done.is_set():
                env.fail(f"{command} completed while every op credit was held")

        # ABORTS THAT FIND NOTHING TO ABORT
        first = reads[0]
        await self.expect_abort(1, first.cid, False, "a read past admission")
        await self.expect_abort(1, (reads[-1].cid + 100) & 0xFFFF, False, "an unknown CID")
        await self.expect_abort(0, 0, False, "SQID 0")
        await self.expect_abort(build.io_queues + 1, waiting.cid, False, "an SQID above the I/O queues")
        await self.expect_abort(4, waiting.cid, False, "an SQID with no queue")
        if waiting.cid != reads[-1].cid:
            await self.expect_abort(1, waiting.cid, False, "the CID of the waiting write on another SQ")

        # ABORTS OF THE WAITING WRITE AND READ
        await self.expect_abort(2, waiting.cid, True, "the write waiting at admission")
        await self.expect_abort(1, reads[-1].cid, True, "the read waiting at admission")
        await waiting.done.wait()
        await reads[-1].done.wait()
        self.expect_aborted(waiting)
        self.expect_aborted(reads[-1])
        await self.expect_abort(2, waiting.cid, False, "a write already aborted")
        await cycles(SETTLED)
        if held.done.is_set():
            env.fail(f"{held} completed while every op credit was held")

        # THE TIMEOUT ENDS THE READS, THE HELD WRITE THEN PASSES
        await host.wait_all(reads[:-1])
        env.model.die_timeout(unit)
        logs.die_went_offline()
        for command in reads[:-1]:
            self.expect(command, ST_UNRECOVERED_READ, (1 << 64) - 1)
        await held.done.wait()
        self.expect(held, ST_SUCCESS, 0)

        # NOTHING OF THE ABORTED WRITE REACHED THE MEDIA
        programs = [entry for entry in env.scoreboard.programs if entry[:4] == (0, 0, target[2] // 2, target[2] % 2)]
        if programs:
            env.fail(f"the aborted write programmed chunk {target[2]}: {programs}")
        command = await env.write(env.lbas(*target, 0, WL), env.payload(WL), sqid=2)
        self.expect(command, ST_SUCCESS, 0)
        self.expect(await env.read(env.lbas(*target, 0, WL)), ST_SUCCESS, 0)
        await env.check_chunks([env.index(*target), env.index(0, 0, 42), env.index(*die_address, FULL_CHUNK)])
        await self.check_pages()
        await agent.check_log(LID_SMART, 0, 192)
        await agent.check_log(LID_NOTE, 0, 64)
        die.unstick(cycle_now())
        await env.wait_nand_idle(quiet=5_000)
        await env.finish(chan_busy=False, reusable=False)


@pyuvm.test()
class AbortAgreesWithCompletion(AbortTest):
    """Aborts sent right behind reads on working dies: the answer and the read's completion must agree."""

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        await env.start(pairs=2)
        target = (1 % build.channels, 0, 43)
        self.expect(await env.write(env.lbas(*target, 0, 2 * WL), env.payload(2 * WL)), ST_SUCCESS, 0)
        aborted_count = 0
        for round_number in range(ROUNDS):
            count = 1 + (round_number * 7) % 24
            reads = [await env.read(env.lbas(*target, 0, count), sqid=1 + number % 2, wait=False)
                     for number in range(3)]
            for command in reads:
                for entry in command.expect.entries:
                    entry.allowed = entry.allowed | {ST_ABORT_REQUESTED}
            await cycles(round_number * 37 % 300)
            victim = reads[round_number % 3]
            aborted = await self.abort(victim.sqid, victim.cid)
            await env.host.wait_all(reads)
            completion = victim.completion
            if aborted:
                aborted_count += 1
                self.expect_aborted(victim)
            elif completion.status == ST_ABORT_REQUESTED:
                env.fail(f"{victim} completed with Command Abort Requested, but its Abort reported it not aborted")
            for command in reads:
                if command is not victim and command.completion.status == ST_ABORT_REQUESTED:
                    env.fail(f"{command} was aborted by the Abort of another command")
        env.log.info("%d of %d Aborts found their read at admission", aborted_count, ROUNDS)

        # A COMMAND THAT HAS COMPLETED IS NOT FOUND
        command = await env.read(env.lbas(*target, 0, 4))
        await self.expect_abort(1, command.cid, False, "a completed read")
        await self.check_pages()
        await env.finish()


@pyuvm.test()
class AbortsInReadTraffic(AbortTest):
    """Slow dies hold every op credit under a read and write stream, and Aborts catch the newest commands."""

    fresh = True
    watchdog_cycles = 3_000_000

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        agent, logs = self.attach()
        units = [(channel, lun) for channel in range(build.channels) for lun in range(build.dies)]
        env.preload([(*unit, TRAFFIC_CHUNK, TRAFFIC_WORDLINES) for unit in units])
        await env.start(pairs=2)
        for die in env.nand.all_dies():
            die.timing = dataclasses.replace(die.timing, read=SLOW_READ)
        pages = TRAFFIC_WORDLINES * WL // SECTORS_PER_PAGE
        caught = 0
        for round_number in range(TRAFFIC_ROUNDS):
            # EVERY ENTRY OF A READ IS A PAGE OF ITS OWN, SO EACH TAKES ONE OP CREDIT
            commands = []
            for number in range(TRAFFIC_READS):
                offset = round_number * TRAFFIC_READS + number
                lbas = [build.lba(*units[(entry + offset) % len(units)], TRAFFIC_CHUNK,
                                  SECTORS_PER_PAGE * ((entry // len(units) + offset) % pages) + number % SECTORS_PER_PAGE)
                        for entry in range(64)]
                commands.append(await env.read(lbas, sqid=1 + number % 2, wait=False))
                if number == TRAFFIC_READS // 2:
                    target = (*units[round_number % len(units)], TRAFFIC_WRITE_CHUNK)
                    start = env.model.chunk(env.index(*target)).rp
                    commands.append(await env.write(env.lbas(*target, start, WL), env.payload(WL), sqid=2,
                                                    wait=False))
            for command in commands:
                for entry in command.expect.entries:
                    entry.allowed = entry.allowed | {ST_ABORT_REQUESTED}

            # ABORTS OF THE NEWEST COMMANDS AND OF THE WRITE
            write = next(command for command in commands if command.opcode == OPC_VECTOR_WRITE)
            victims = list(reversed(commands[-TRAFFIC_ABORTS:])) + [write]
            answers = [(victim, await self.abort(victim.sqid, victim.cid)) for victim in victims]
            await host.wait_all(commands)
            for victim, aborted in answers:
                completion = victim.completion
                if aborted:
                    caught += 1
                    self.expect_aborted(victim)
                elif completion.status == ST_ABORT_REQUESTED:
                    env.fail(f"{victim} completed with Command Abort Requested, but its Abort reported it not "
                             f"aborted")
            for command in commands:
                if command not in victims and command.completion.status == ST_ABORT_REQUESTED:
                    env.fail(f"{command} was aborted by the Abort of another command")
            if dict(answers)[write]:
                programs = [entry for entry in env.scoreboard.programs
                            if entry[:4] == (*target[:2], target[2] // 2, target[2] % 2) and entry[4] == start // WL]
                if programs:
                    env.fail(f"the aborted write programmed word line {start // WL} of chunk {target[2]}")
            env.log.info("round %d: %d of %d Aborts found their command at admission", round_number,
                         sum(aborted for _, aborted in answers), len(answers))

        # MORE ENTRIES THAN OP CREDITS WERE SUBMITTED, SO SOME COMMAND WAITED AT ADMISSION
        if not caught:
            env.fail(f"no Abort found its command at admission in {TRAFFIC_ROUNDS} rounds of "
                     f"{TRAFFIC_READS} reads of 64 entries")
        for die in env.nand.all_dies():
            die.timing = dataclasses.replace(die.timing, read=env.timing.read)
        await env.check_chunks([env.index(*units[number % len(units)], TRAFFIC_WRITE_CHUNK)
                                for number in range(TRAFFIC_ROUNDS)])
        await self.check_pages()
        await env.finish(reusable=False)
