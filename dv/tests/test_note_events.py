import struct

import cocotb
import pyuvm
from cocotb.triggers import Event, First

from tb.config import (CHUNK_OFFLINE, HOST_PAGE, OPC_GET_LOG, REG_TIMEOUT_PROG, REG_TIMEOUT_READ, ST_SUCCESS,
                       ST_UNRECOVERED_READ, ST_WRITE_FAULT, status_name)
from tb.logs import (CAUSE_ERASE, CAUSE_TIMEOUT, EVENT_VENDOR, INFO_NOTE, LID_NOTE, NOTE_DEPTH, NOTE_ENTRY_BYTES,
                     NOTE_HEADER_BYTES, PAGE_BYTES, LogAgent)
from tb.ticker import cycle_now
from test_aer import AerTest
from test_fail_paths import cycles
from test_record import RecordTest

TIMEOUT = 20_000
OPEN_CHUNKS = 30
SETTLE = 30_000          # far past the walk of a die's rows
HOLD = 20_000            # write responses of a held log read, far past an erase failure
EVENT_LIMIT = 5_000      # an event reaches its waiting AER well within this
STILL = 1_000            # no data beat for this long: the held read waits for its responses
WRAP_HOLD = 80_000       # far past 65 erase failures on three dies


class EventReader:
    """A host that reads the notification log with RAE = 0 at each vendor event, then asks for the next event."""

    def __init__(self, env, agent):
        self.env = env
        self.agent = agent
        self.stop = Event()
        self.reads = []          # (cycle, newest, lost, {seq: (lba, state, cause)})
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        env = self.env
        while True:
            request = await self.agent.submit_aer()
            await First(request.done.wait(), self.stop.wait())
            if not request.done.is_set():
                return
            completion = request.completion
            kind, lid = completion.dw0 & 7, completion.dw0 >> 16 & 0xFF
            if completion.status != ST_SUCCESS or (kind, lid) != (EVENT_VENDOR, LID_NOTE):
                env.fail(f"AER cid {request.cid}: status 0x{completion.status:03x} DW0 0x{completion.dw0:06x}, "
                         f"expected the vendor event of the notification log")
            command, data = await self.agent.get_log(LID_NOTE, 0, PAGE_BYTES[LID_NOTE], rae=0)
            if command.status != ST_SUCCESS:
                env.fail(f"Get Log Page 0xD0 after an event failed with 0x{command.status:03x}")
            newest, lost = struct.unpack_from("<QQ", data, 0)
            entries = {}
            for slot in range(NOTE_DEPTH):
                offset = NOTE_HEADER_BYTES + NOTE_ENTRY_BYTES * slot
                seq, lba, state, cause = struct.unpack_from("<QQBB", data, offset)
                if seq:
                    entries[seq] = (lba, state, cause)
            env.log.info("event read at cycle %d: newest %d, lost %d", cycle_now(), newest, lost)
            self.reads.append((cycle_now(), newest, lost, entries))

    def received(self):
        """Entries up to the header's newest of each read, as the host takes them."""
        taken = {}
        for _, newest, _, entries in self.reads:
            for seq, entry in entries.items():
                if seq <= newest:
                    taken[seq] = entry
        return taken


@pyuvm.test()
class NotificationsAtEachEvent(RecordTest):
    """A host that reads the notification log at each event gets every entry of a busy timeout, none lost.

    The open chunks are spread over the die's rows, so their entries come
    throughout the walk, some of them while the host reads the log.
    """

    fresh = True
    watchdog_cycles = 2_000_000

    async def body(self):
        env = self.env
        build = env.build
        address = (6 % build.channels, 2 % build.dies)
        unit = address[0] * build.dies + address[1]
        last = build.chunks - 3
        numbers = sorted({round(step * (last - 1) / (OPEN_CHUNKS - 1)) for step in range(OPEN_CHUNKS)})
        env.preload([(*address, number, 1 + number % 3) for number in numbers] + [(*address, last, 64)])
        agent = LogAgent(env)
        logs = agent.logs
        vendor = env.functional_vendor()
        vendor.update({REG_TIMEOUT_READ: TIMEOUT, REG_TIMEOUT_PROG: TIMEOUT})
        await env.start(pairs=2, vendor=vendor)
        reader = EventReader(env, agent)

        # A READ OF THE CLOSED CHUNK STAYS BUSY FOR GOOD
        die = env.nand.die(*address)
        env.model.die_stuck(unit)
        die.stick("read", match=lambda detail: detail[:2] == (last // 2, last % 2))
        command = await env.read(env.lbas(*address, last, 0, 1))
        self.expect(command, ST_UNRECOVERED_READ, 1)
        taken = env.model.die_timeout(unit)
        if sorted(taken) != sorted(env.index(*address, number) for number in numbers):
            env.fail(f"test setup: the model took chunks {taken} offline, expected the {len(numbers)} open ones")
        logs.notify(taken, CAUSE_TIMEOUT)
        logs.die_went_offline()
        await cycles(SETTLE)
        reader.stop.set()
        await cycles(10)

        # EVERY ENTRY REACHED THE HOST THROUGH AN EVENT, NONE LOST
        if not reader.reads:
            env.fail("no vendor event reached the host after the busy timeout")
        lost = [(cycle, value) for cycle, _, value, _ in reader.reads if value]
        if lost:
            env.fail(f"event reads at (cycle, lost count) {lost} report lost entries")
        received = reader.received()
        expected = {build.lba(*build.chunk_address(index), 0) for index in taken}
        got = {entry[0] for entry in received.values()}
        wrong = {seq: entry for seq, entry in received.items()
                 if entry[1:] != (CHUNK_OFFLINE, CAUSE_TIMEOUT) or entry[0] not in expected}
        if wrong:
            env.fail(f"entries {wrong} are not cause 3 offline entries of the timed-out die")
        if got != expected or sorted(received) != list(range(1, len(taken) + 1)):
            missing = sorted(set(range(1, len(taken) + 1)) - set(received))
            reads = [(cycle, newest) for cycle, newest, _, _ in reader.reads]
            env.fail(f"the host got {len(received)} of the {len(taken)} entries through {len(reader.reads)} events; "
                     f"sequence numbers {missing} never came with an event (reads at (cycle, newest) {reads})")

        # THE LOG AS A WHOLE
        # The die answers again, so no record op for it can hold the disable.
        await agent.check_log(LID_NOTE)
        die.unstick(cycle_now())
        await env.host.disable()
        await env.bring_up(vendor, pairs=2, scan=False)
        await env.finish(chan_busy=False, reusable=False)


@pyuvm.test()
class EventAfterReadBehindRing(AerTest):
    """A read of the notification log that ends behind the ring raises a new vendor event as it ends.

    The write responses of the read's data are held back, so an erase
    failure adds its entry after the read took its header and before the
    read ends, while the vendor type is masked. Once with the whole page
    and once with a slice that leaves the header out.
    """

    fresh = True

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        await env.start(pairs=2)
        targets = [(5 % build.channels, build.dies - 1, number) for number in (20, 23, 26)]

        # THE FIRST ENTRY COMPLETES AN AER AND MASKS THE VENDOR TYPE
        first = await agent.submit_aer()
        await self.settle()
        await self.erase_failure(targets[0])
        await self.settle()
        self.expect_event(first, EVENT_VENDOR, INFO_NOTE)

        # AN ENTRY AFTER THE HEADER, BEFORE THE READ ENDS
        for target, (offset, length) in zip(targets[1:], ((0, PAGE_BYTES[LID_NOTE]), (1024, 64))):
            waiting = await agent.submit_aer()
            await self.settle()
            self.expect_open([waiting])
            header = logs.note_newest()
            expected = logs.note_page()[offset:offset + length]
            read, beats = await self.held_read(offset, length)
            await self.erase_failure(target)
            if read.done.is_set():
                env.fail(f"test setup: the held log read completed at cycle {read.complete_cycle}, before the "
                         f"erase failure behind it")
            if getattr(read, "note_header", None) != header:
                env.fail(f"test setup: the model took header {read.note_header} for the held read, expected "
                         f"{header}")
            await read.done.wait()
            env.host_axi.clear_write_delays()
            env.host_axi.write_observers.remove(read.done_observer)
            if len(beats) != length // 16:
                env.fail(f"held Get Log Page 0xD0 at {offset} of {length} bytes wrote {len(beats)} data beats, "
                         f"expected {length // 16}")
            if read.completion.status != ST_SUCCESS:
                env.fail(f"held Get Log Page 0xD0 at {offset} of {length} bytes failed with "
                         f"{status_name(read.completion.status)}")
            data = read.data.read(0, length)
            if data != expected:
                env.fail(f"held Get Log Page 0xD0 at {offset} of {length} bytes read {data[:48].hex()}..., "
                         f"expected the page as it stood before the erase failure, {expected[:48].hex()}...")
            ended = read.complete_cycle
            while not waiting.done.is_set() and cycle_now() - ended < EVENT_LIMIT:
                await cycles(50)
            if not waiting.done.is_set():
                env.fail(f"Get Log Page 0xD0 at {offset} of {length} bytes with RAE = 0 ended at cycle {ended} "
                         f"with header {header} behind the ring's newest {logs.note_newest()}, and no vendor "
                         f"event reached the waiting AER in {EVENT_LIMIT} cycles")
            self.expect_event(waiting, EVENT_VENDOR, INFO_NOTE)
            agent.check_aers()

        # A READ THAT ENDS LEVEL WITH THE RING RAISES NOTHING
        last = await agent.submit_aer()
        await agent.check_log(LID_NOTE, rae=0)
        await cycles(EVENT_LIMIT)
        self.expect_open([last])
        agent.check_aers()
        await agent.check_log(LID_NOTE)
        await self.drain_aers()
        await env.finish()

    async def held_read(self, offset, length, hold=HOLD):
        """Get Log Page 0xD0 with RAE = 0, its write responses `hold` cycles late, once its data has started."""
        env = self.env
        host = env.host
        page = -(-host.next_free // HOST_PAGE) * HOST_PAGE
        env.host_axi.add_write_delay(page, page + HOST_PAGE, hold)
        beats = []

        def observe(address, payload, strobes, cycle, burst):
            if page <= address < page + HOST_PAGE:
                beats.append(cycle)

        env.host_axi.write_observers.append(observe)
        dwords = length // 4 - 1
        read = await host.admin(OPC_GET_LOG, {10: LID_NOTE | (dwords & 0xFFFF) << 16, 11: dwords >> 16,
                                              12: offset, 13: 0}, data_length=length, wait=False)
        if read.data.prp1 != page:
            env.fail(f"test setup: the log read's buffer is at 0x{read.data.prp1:x}, not the held page 0x{page:x}")
        # The port keeps only so many writes in flight, so the last beats
        # may wait for the held responses. The header is taken all the same.
        start = cycle_now()
        while len(beats) < length // 16 and (not beats or cycle_now() - beats[-1] < STILL):
            if cycle_now() - start > hold // 2:
                env.fail(f"held Get Log Page 0xD0 at {offset} of {length} bytes wrote no data beat in "
                         f"{hold // 2} cycles")
            await cycles(10)
        env.log.info("held log read: %d of %d data beats at cycles %d to %d", len(beats), length // 16, beats[0],
                     beats[-1])
        read.done_observer = observe
        return read, beats


@pyuvm.test()
class MarkOfReadBehindWrappedRing(EventAfterReadBehindRing):
    """The mark of a read that ends behind the ring is its header, even when the ring wraps during the read.

    While the read is held, 65 erase failures overwrite every slot, so the
    next read counts one entry lost: newest 66, less 64, less the header 1.
    """

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        await env.start(pairs=2)
        first = await agent.submit_aer()
        await self.settle()
        await self.erase_failure((5 % build.channels, build.dies - 1, 20))
        await self.settle()
        self.expect_event(first, EVENT_VENDOR, INFO_NOTE)

        # THE RING WRAPS WHILE THE READ IS HELD
        waiting = await agent.submit_aer()
        await self.settle()
        header = logs.note_newest()
        expected = logs.note_page()
        read, beats = await self.held_read(0, PAGE_BYTES[LID_NOTE], hold=WRAP_HOLD)
        written = len(beats)
        batches = [((7 % build.channels, (1 + step) % build.dies), [2 * number for number in range(size)])
                   for step, size in enumerate((22, 22, 21))]
        commands = []
        for die_address, numbers in batches:
            die = env.nand.die(*die_address)
            for number in numbers:
                die.erase_failures.add((number // 2, number % 2))
            commands.append(await env.chunk_reset([build.lba(*die_address, number, 0) for number in numbers],
                                                  wait=False))
        await env.host.wait_all(commands)
        for command, (_, numbers) in zip(commands, batches):
            self.expect(command, ST_WRITE_FAULT, (1 << len(numbers)) - 1)
        # The three dies erase side by side, so their entries may interleave.
        logs.notify([env.index(*die_address, number) for die_address, numbers in batches for number in numbers],
                    CAUSE_ERASE)
        if read.done.is_set():
            env.fail(f"test setup: the held log read completed at cycle {read.complete_cycle}, before the 65 "
                     f"erase failures behind it")
        await read.done.wait()
        env.host_axi.clear_write_delays()
        env.host_axi.write_observers.remove(read.done_observer)
        if read.completion.status != ST_SUCCESS:
            env.fail(f"held Get Log Page 0xD0 failed with {status_name(read.completion.status)}")
        data = read.data.read(0, PAGE_BYTES[LID_NOTE])
        if data[:16 * written] != expected[:16 * written]:
            env.fail(f"held Get Log Page 0xD0: the {written} data beats written before the erase failures differ "
                     f"from the page as it stood")

        # THE EVENT AS THE READ ENDS, THEN ONE ENTRY LOST
        ended = read.complete_cycle
        while not waiting.done.is_set() and cycle_now() - ended < EVENT_LIMIT:
            await cycles(50)
        self.expect_event(waiting, EVENT_VENDOR, INFO_NOTE)
        agent.check_aers()
        if logs.note_mark != header or logs.note_newest() - NOTE_DEPTH - header != 1:
            env.fail(f"test setup: the model holds mark {logs.note_mark} and newest {logs.note_newest()}, expected "
                     f"mark {header} and one entry lost")
        await agent.check_log(LID_NOTE)
        await agent.check_log(LID_NOTE, 8, 8)
        await self.drain_aers()
        await env.finish()
