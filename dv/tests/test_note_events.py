import struct

import cocotb
import pyuvm
from cocotb.triggers import Event, First

from tb.config import CHUNK_OFFLINE, REG_TIMEOUT_PROG, REG_TIMEOUT_READ, ST_SUCCESS, ST_UNRECOVERED_READ
from tb.logs import (CAUSE_TIMEOUT, EVENT_VENDOR, LID_NOTE, NOTE_DEPTH, NOTE_ENTRY_BYTES, NOTE_HEADER_BYTES,
                     PAGE_BYTES, LogAgent)
from tb.ticker import cycle_now
from test_fail_paths import cycles
from test_record import RecordTest

TIMEOUT = 20_000
OPEN_CHUNKS = 30
SETTLE = 30_000          # far past the walk of a die's rows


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
