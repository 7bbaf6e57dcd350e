import pyuvm

from tb.config import (CHUNK_OFFLINE, CHUNK_STATE_NAMES, REG_CC, REG_CSTS, REG_TIMEOUT_ERASE, REG_TIMEOUT_PROG,
                       SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE, ST_SUCCESS, ST_WRITE_FAULT)
from tb.logs import CAUSE_REBUILD, CAUSE_TIMEOUT, LID_NOTE, LogAgent
from tb.record import media_record
from tb.ticker import cycle_now
from test_fail_paths import cycles
from test_record import RecordTest

WL = SECTORS_PER_WORDLINE
ERASE_LIMIT = 20_000
PROGRAM_LIMIT = 1_000_000     # limit of a record op sent to the stuck die
# Each wait below is bounded well under PROGRAM_LIMIT. A timeout gives every
# other die one record write of about 2,100 cycles, one at a time, and a
# live die's write waits for at most one write of each of them.
BOUND = 150_000


class StuckDieRecordTest(RecordTest):
    fresh = True
    watchdog_cycles = 1_500_000

    def build_phase(self):
        super().build_phase()
        self.problems = []

    async def stick_for_good(self, address, number):
        """A reset whose erase never ends: the die times out and stays busy."""
        env = self.env
        unit = address[0] * env.build.dies + address[1]
        die = env.nand.die(*address)
        env.model.die_stuck(unit)
        trigger = die.stick("erase", match=lambda detail: detail == (number // 2, number % 2))
        command = await env.chunk_reset([env.build.lba(*address, number, 0)])
        self.expect(command, ST_WRITE_FAULT, 1)
        if not trigger.fired:
            env.fail(f"test setup: the erase of chunk {number} never reached die {address[0]}.{address[1]}")
        return env.model.die_timeout(unit)

    def report(self):
        if self.problems:
            self.env.fail("; ".join(self.problems))


@pyuvm.test()
class StuckDieHoldsNoRecordWrite(StuckDieRecordTest):
    """A die stuck for good: another die's record write, a disable and a shutdown each end well within its limit."""

    async def body(self):
        env = self.env
        build = env.build
        vendor = env.functional_vendor()
        vendor.update({REG_TIMEOUT_ERASE: ERASE_LIMIT, REG_TIMEOUT_PROG: PROGRAM_LIMIT})
        await env.start(pairs=2, vendor=vendor)
        stuck = (1 % build.channels, build.dies - 1)
        stuck_unit = stuck[0] * build.dies + stuck[1]
        failing = (5 % build.channels, 0, 20)
        failing_unit = failing[0] * build.dies + failing[1]
        self.expect(await env.write(env.lbas(*stuck, 10, 0, WL), env.payload(WL)), ST_SUCCESS, 0)

        # THE DIE TIMES OUT ON AN ERASE AND STAYS BUSY
        await self.stick_for_good(stuck, 12)
        timed_out = cycle_now()

        # A PROGRAM FAILURE ON ANOTHER DIE, ITS RECORD WRITE
        env.nand.die(*failing[:2]).program_failures.add((failing[2] // 2, failing[2] % 2, 0))
        command = await env.write(env.lbas(*failing, 0, WL), env.payload(WL))
        self.expect(command, ST_WRITE_FAULT, (1 << WL) - 1)
        failed = cycle_now()
        programs = env.scoreboard.media_programs
        while not any(unit == failing_unit and failing[2] in bits
                      for unit, bits, _, cycle, _ in programs.records if cycle > timed_out):
            if cycle_now() - failed > BOUND:
                env.fail(f"no record write of die {failing[0]}.{failing[1]} holding chunk {failing[2]} within "
                         f"{BOUND} cycles of its program failure, while die {stuck[0]}.{stuck[1]} stays busy "
                         f"(TIMEOUT_PROG {PROGRAM_LIMIT})")
            await cycles(200)
        env.log.info("record write of the failing die %d cycles after its failure", cycle_now() - failed)
        await env.check_chunks([env.index(*stuck, 10), env.index(*stuck, 12), env.index(*failing)])

        # DISABLE, THEN ENABLE AND A NORMAL SHUTDOWN
        disable = await env.host.disable(limit=BOUND)
        env.log.info("disable took %d cycles", disable)
        await env.bring_up(vendor, pairs=2, scan=False)
        control = await env.regs.read(REG_CC)
        env.model.shutdown_padding()
        await env.regs.write(REG_CC, (control & ~(3 << 14)) | (1 << 14))
        start = cycle_now()
        while (await env.regs.read(REG_CSTS)) >> 2 & 3 != 2:
            if cycle_now() - start > BOUND:
                env.fail(f"CSTS.SHST not complete {BOUND} cycles after CC.SHN = 01, while die "
                         f"{stuck[0]}.{stuck[1]} stays busy (TIMEOUT_PROG {PROGRAM_LIMIT})")
            await cycles(200)
        env.log.info("shutdown took %d cycles", cycle_now() - start)

        # NO RECORD OP FOR THE STUCK DIE, ONE WRITE WITH THE MASK FOR EVERY OTHER DIE
        masks = programs.masks
        written = {unit for unit, _, cycle in masks if cycle > timed_out}
        if stuck_unit in written:
            self.problems.append(f"a record write reached die {stuck[0]}.{stuck[1]} after its timeout")
        missing = sorted(set(range(build.units)) - {stuck_unit} - written)
        if missing:
            self.problems.append(f"units {missing} took no record write after the timeout of unit {stuck_unit}")
        unmasked = sorted({unit for unit, mask, cycle in masks if cycle > timed_out and stuck_unit not in mask})
        if unmasked:
            self.problems.append(f"record writes of units {unmasked} after the timeout lack unit {stuck_unit} in "
                                 f"their retired die mask")
        self.report()
        await env.finish(reusable=False)


@pyuvm.test()
class TimedOutDieAnswersAfterReset(StuckDieRecordTest):
    """A die times out, answers again, rst_n: the chunks its timeout took offline come back offline, cause 4."""

    async def body(self):
        env = self.env
        build = env.build
        vendor = env.functional_vendor()
        vendor.update({REG_TIMEOUT_ERASE: ERASE_LIMIT, REG_TIMEOUT_PROG: ERASE_LIMIT})
        await env.start(pairs=2, vendor=vendor)
        agent = LogAgent(env)
        logs = agent.logs
        stuck = (3 % build.channels, 1 % build.dies)
        unit = stuck[0] * build.dies + stuck[1]
        written = {10: 1, 13: 2}
        for number, count in written.items():
            self.expect(await env.write(env.lbas(*stuck, number, 0, count * WL), env.payload(count * WL)),
                        ST_SUCCESS, 0)

        # THE DIE TIMES OUT, THE RECORD WRITES END, THE DIE ANSWERS AGAIN
        taken = await self.stick_for_good(stuck, 12)
        taken = sorted(set(taken) | {env.index(*stuck, 12)})
        expected = sorted(env.index(*stuck, number) for number in [*written, 12])
        if taken != expected:
            env.fail(f"test setup: the model took chunks {taken} offline, expected {expected}")
        logs.notify(taken, CAUSE_TIMEOUT)
        logs.die_went_offline()
        await self.wait_records()
        await agent.check_log(LID_NOTE)
        env.nand.die(*stuck).unstick(cycle_now())

        # RST_N AND THE REBUILD
        await env.reset()
        logs.power_on()
        await env.bring_up(vendor, pairs=2)
        rebuilt = []
        for channel in range(build.channels):
            for lun in range(build.dies):
                other = channel * build.dies + lun
                if other != unit:
                    rebuilt += [other * build.chunks + number
                                for number in sorted(media_record(env.nand.die(channel, lun)))]
        if unit not in env.model.scan_retired:
            self.problems.append(f"no valid record copy after rst_n holds die {stuck[0]}.{stuck[1]} in its retired "
                                 f"die mask")
        logs.notify(rebuilt + env.model.retired_chunks, CAUSE_REBUILD)

        # THE CHUNKS OF THE TIMEOUT READ OFFLINE
        for index in taken:
            state, wp = await self.state_of(index)
            if (state, wp) != (CHUNK_OFFLINE, SECTORS_PER_CHUNK):
                self.problems.append(f"chunk {index % build.chunks} of die {stuck[0]}.{stuck[1]}, taken offline "
                                     f"by its busy timeout, reads {CHUNK_STATE_NAMES.get(state, hex(state))} with "
                                     f"WP {wp} after rst_n, expected offline with WP {SECTORS_PER_CHUNK}")
        self.report()
        await agent.check_log(LID_NOTE)
        await env.check_chunks(taken + [env.index(*stuck, 30)])
        await env.finish(reusable=False)
