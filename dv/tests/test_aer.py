import pyuvm

from tb.config import (OPC_ABORT, REG_DOORBELL, SECTORS_PER_WORDLINE, ST_ABORT_SQ_DELETED, ST_SUCCESS, ST_WRITE_FAULT,
                       status_name)
from tb.logs import (CAUSE_ERASE, CAUSE_PROGRAM, EVENT_ERROR, EVENT_SMART, EVENT_VENDOR,
                     FID_EVENT_CONFIG, INFO_DOORBELL_REGISTER, INFO_DOORBELL_VALUE, LID_ERROR, LID_NOTE, LID_SMART,
                     ST_AER_LIMIT)
from test_logs import LogTest, cycles

WL = SECTORS_PER_WORDLINE
QUIET = 1_500            # an event reaches its AER well within this


def event_dw0(kind, info):
    return kind | info << 8 | {EVENT_ERROR: LID_ERROR, EVENT_SMART: LID_SMART, EVENT_VENDOR: LID_NOTE}[kind] << 16


class AerTest(LogTest):
    missing_queue = 5

    async def doorbell_error(self, missing=True):
        """One ignored doorbell write, told to the model first."""
        env = self.env
        env.log.info("doorbell error, %s", "missing queue" if missing else "value out of range")
        if missing:
            self.agent.logs.doorbell_error(self.missing_queue, True)
            await env.regs.write(REG_DOORBELL + 8 * self.missing_queue, 1)
        else:
            sq = env.host.sqs[1]
            self.agent.logs.doorbell_error(1, False)
            await env.regs.write(REG_DOORBELL + 8, sq.size + 3)

    async def settle(self):
        await cycles(QUIET)
        self.agent.check_aers()

    def expect_open(self, commands):
        for command in commands:
            if command.done.is_set():
                self.env.fail(f"AER cid {command.cid} completed with {status_name(command.completion.status)} DW0 "
                              f"0x{command.completion.dw0:x}, expected it still waiting")

    def expect_fetched(self, commands):
        log = self.env.host.fetch_log
        for command in commands:
            slots = set()
            for cycle, sqid, first, count, _ in log:
                if sqid == command.sqid and cycle >= command.submit_cycle:
                    slots.update(range(first, first + count))
            if command.slot not in slots:
                self.env.fail(f"AER cid {command.cid} in SQ {command.sqid} slot {command.slot} was never fetched")

    def expect_event(self, command, kind, info):
        if not command.done.is_set():
            self.env.fail(f"AER cid {command.cid} still waits, expected type {kind} info {info}")
        completion = command.completion
        if completion.status != ST_SUCCESS or completion.dw0 != event_dw0(kind, info):
            self.env.fail(f"AER cid {command.cid}: {status_name(completion.status)} DW0 0x{completion.dw0:x}, "
                          f"expected DW0 0x{event_dw0(kind, info):06x}")

    async def program_failure(self, target, wordline=0):
        env = self.env
        env.nand.die(*target[:2]).program_failures.add((target[2] // 2, target[2] % 2, wordline))
        command = await env.write(env.lbas(*target, 0, (wordline + 1) * WL), env.payload((wordline + 1) * WL))
        self.expect(command, ST_WRITE_FAULT, ((1 << WL) - 1) << (wordline * WL))
        self.agent.logs.notify([env.index(*target)], CAUSE_PROGRAM)

    async def erase_failure(self, target):
        env = self.env
        env.nand.die(*target[:2]).erase_failures.add((target[2] // 2, target[2] % 2))
        command = await env.chunk_reset([env.build.lba(*target, 0)])
        self.expect(command, ST_WRITE_FAULT, 1)
        self.agent.logs.notify([env.index(*target)], CAUSE_ERASE)

    async def drain_aers(self, vendor=None, pairs=2):
        """Clear CC.EN so that every waiting AER completes, then enable again."""
        env = self.env
        if self.agent.open_aers():
            await env.host.disable()
            await env.bring_up(vendor, pairs=pairs, scan=False)
        self.agent.check_aers()


@pyuvm.test()
class ErrorEventMasking(AerTest):
    """Doorbell errors complete AERs, and the type stays masked until the error log is read with RAE = 0."""

    async def body(self):
        env = self.env
        agent, logs = self.attach()
        await env.start(pairs=2)
        first, second = await agent.submit_aer(), await agent.submit_aer()
        await self.settle()
        self.expect_open([first, second])

        # INVALID DOORBELL REGISTER
        await self.doorbell_error(missing=True)
        await self.settle()
        self.expect_event(first, EVENT_ERROR, INFO_DOORBELL_REGISTER)
        self.expect_open([second])

        # MASKED: LATER ERRORS ARE MERGED, RAE = 1 KEEPS THE MASK
        await self.doorbell_error(missing=False)
        await self.settle()
        await agent.check_log(LID_ERROR, 0, 128, rae=1)
        await self.doorbell_error(missing=True)
        await self.settle()
        self.expect_open([second])

        # RAE = 0 ENDS THE MASK, THE MERGED EVENTS ARE NOT REPORTED
        await agent.check_log(LID_ERROR, 64, 64, rae=0)
        await self.settle()
        self.expect_open([second])
        await self.doorbell_error(missing=False)
        await self.settle()
        self.expect_event(second, EVENT_ERROR, INFO_DOORBELL_VALUE)

        # A FAILED READ OF THE LOG KEEPS THE MASK
        third = await agent.submit_aer()
        await agent.expect_log_status(LID_ERROR, 2, 16, 0x002)
        await self.doorbell_error(missing=True)
        await self.settle()
        self.expect_open([third])
        await agent.check_log(LID_ERROR, rae=0)
        await self.doorbell_error(missing=True)
        await self.settle()
        self.expect_event(third, EVENT_ERROR, INFO_DOORBELL_REGISTER)

        # AN EVENT PENDING BEFORE ITS AER COMES
        await agent.check_log(LID_ERROR, 0, 4, rae=0)
        await self.doorbell_error(missing=False)
        await cycles(QUIET)
        fourth = await agent.submit_aer()
        await self.settle()
        self.expect_event(fourth, EVENT_ERROR, INFO_DOORBELL_VALUE)
        await self.check_pages()
        await self.drain_aers()
        await env.finish()


@pyuvm.test()
class NotificationEvents(AerTest):
    """Program and erase failures raise the vendor event of the notification log."""

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        await env.start(pairs=2)
        first = await agent.submit_aer()

        # PROGRAM FAILURE
        await self.program_failure((1 % build.channels, 0, 30), wordline=1)
        await self.settle()
        self.expect_event(first, EVENT_VENDOR, 0)

        # ERASE FAILURE WHILE MASKED, THEN AFTER THE READ
        second = await agent.submit_aer()
        await self.erase_failure((2 % build.channels, 0, 31))
        await self.settle()
        self.expect_open([second])
        await agent.check_log(LID_NOTE, 0, 64, rae=1)
        await self.settle()
        self.expect_open([second])
        await agent.check_log(LID_NOTE, 32, 96, rae=0)
        await self.erase_failure((3 % build.channels, 1 % build.dies, 32))
        await self.settle()
        self.expect_event(second, EVENT_VENDOR, 0)

        # ERROR AHEAD OF VENDOR WHEN BOTH ARE PENDING
        await agent.check_log(LID_NOTE, rae=0)
        await self.program_failure((4 % build.channels, 0, 33))
        await self.doorbell_error(missing=True)
        await cycles(QUIET)
        third, fourth, fifth = await agent.submit_aer(), await agent.submit_aer(), await agent.submit_aer()
        await self.settle()
        self.expect_event(third, EVENT_ERROR, INFO_DOORBELL_REGISTER)
        self.expect_event(fourth, EVENT_VENDOR, 0)
        self.expect_open([fifth])
        await self.check_pages()
        await self.drain_aers()
        await env.finish()


@pyuvm.test()
class LimitAndDisable(AerTest):
    """Four AERs wait, a fifth is refused, and clearing CC.EN or an abrupt shutdown ends them with 0x008."""

    async def body(self):
        env = self.env
        host = env.host
        agent, logs = self.attach()
        await env.start(pairs=2)

        # FOUR WAIT, OTHER ADMIN COMMANDS STILL RUN
        waiting = [await agent.submit_aer() for _ in range(4)]
        await self.settle()
        self.expect_open(waiting)
        command, _ = await host.identify(1)
        self.expect(command, ST_SUCCESS)
        self.expect(await agent.get_feature(FID_EVENT_CONFIG), ST_SUCCESS)
        refused = [await agent.submit_aer() for _ in range(2)]
        for command in refused:
            await command.done.wait()
        await self.settle()

        # ABORT DOES NOT TAKE A WAITING AER
        abort = await host.admin(OPC_ABORT, {10: 0 | waiting[1].cid << 16})
        self.expect(abort, ST_SUCCESS)
        if abort.completion.dw0 & 1 != 1:
            env.fail(f"Abort of the waiting AER cid {waiting[1].cid} reports it aborted")
        await self.settle()
        self.expect_open(waiting)

        # ONE COMPLETES, SO ONE MORE FITS
        await self.doorbell_error(missing=True)
        await self.settle()
        self.expect_event(waiting[0], EVENT_ERROR, INFO_DOORBELL_REGISTER)
        waiting = waiting[1:] + [await agent.submit_aer()]
        extra = await agent.submit_aer()
        await extra.done.wait()
        self.expect(extra, ST_AER_LIMIT)
        await self.settle()

        # CC.EN CLEARED: ALL FOUR END WITH 0x008, MASKS AND PENDING EVENTS GO
        self.expect(await agent.set_feature(FID_EVENT_CONFIG, 0x04), ST_SUCCESS)
        await self.doorbell_error(missing=False)
        await env.host.disable()
        for command in waiting:
            if not command.done.is_set():
                env.fail(f"AER cid {command.cid} did not complete when CC.EN was cleared")
        self.agent.check_aers()
        await env.bring_up(pairs=2, scan=False)
        await self.expect_config(0)
        after = await agent.submit_aer()
        await self.settle()
        self.expect_open([after])
        await self.doorbell_error(missing=True)
        await self.settle()
        self.expect_event(after, EVENT_ERROR, INFO_DOORBELL_REGISTER)

        # A NORMAL SHUTDOWN KEEPS THEM, AN ABRUPT ONE ENDS THEM
        # A normal shutdown stops fetch, so both requests must be parked
        # before CC.SHN is written or the second one is never taken.
        kept = [await agent.submit_aer() for _ in range(2)]
        await self.settle()
        self.expect_fetched(kept)
        await self.shut_down(1)
        await self.settle()
        self.expect_open(kept)
        await self.drain_aers()
        ended = [await agent.submit_aer() for _ in range(3)]
        await self.settle()
        await self.shut_down(2)
        await self.settle()
        for command in ended:
            if not command.done.is_set():
                env.fail(f"AER cid {command.cid} did not complete during the abrupt shutdown")
        await env.host.disable()
        await env.bring_up(pairs=2, scan=False)
        self.agent.check_aers()
        await self.check_pages()
        await env.finish()

    async def expect_config(self, value):
        command = await self.agent.get_feature(FID_EVENT_CONFIG)
        if command.completion.status != ST_SUCCESS or command.completion.dw0 != value:
            self.env.fail(f"Asynchronous Event Configuration reads {status_name(command.completion.status)} "
                          f"0x{command.completion.dw0:x}, expected 0x{value:x}")


@pyuvm.test()
class DisableWithUnfetchedRequests(AerTest):
    """CC.EN cleared with requests parked and others rung but never fetched: only the parked ones complete."""

    async def body(self):
        env = self.env
        host = env.host
        agent, logs = self.attach()
        await env.start(pairs=2)

        # TWO REQUESTS PARK, THEN A NORMAL SHUTDOWN STOPS THE FETCH
        parked = [await agent.submit_aer() for _ in range(2)]
        await self.settle()
        self.expect_fetched(parked)
        self.expect_open(parked)
        await self.shut_down(1)

        # TWO MORE ARE RUNG WHILE THE FETCH IS STOPPED
        rung = [await agent.submit_aer() for _ in range(2)]
        await self.settle()
        for command in rung:
            if command.fetch_cycle is not None:
                env.fail(f"AER cid {command.cid} was fetched at cycle {command.fetch_cycle}, after SHST read "
                         f"complete")
        self.expect_open(parked + rung)

        # CC.EN CLEARED: ONE 0x008 FOR EACH PARKED REQUEST, NOTHING FOR THE OTHERS
        await host.disable()
        await self.settle()
        for command in parked:
            if not command.done.is_set():
                env.fail(f"parked AER cid {command.cid} did not complete when CC.EN was cleared")
            self.expect(command, ST_ABORT_SQ_DELETED)
        self.expect_open(rung)
        entries = [(command.sqid, command.cid) for command in host.completed if command.sqid == 0
                   and command in parked + rung]
        if sorted(entries) != sorted((command.sqid, command.cid) for command in parked):
            env.fail(f"completions of the requests {entries}, expected exactly one for each of "
                     f"{[command.cid for command in parked]}")
        agent.check_aers()

        # THE NEXT ENABLE STARTS WITH NO REQUEST WAITING
        await env.bring_up(pairs=2, scan=False)
        await self.doorbell_error(missing=True)
        await self.settle()
        after = await agent.submit_aer()
        await self.settle()
        self.expect_event(after, EVENT_ERROR, INFO_DOORBELL_REGISTER)
        self.expect_open(rung)
        agent.check_aers()
        await self.check_pages()
        await env.finish()
