import struct

import pyuvm

from tb.config import (CHUNK_OFFLINE, CHUNK_OPEN, CHUNK_STATE_NAMES, LID_CHUNK_INFO, REG_TIMEOUT_ERASE,
                       REG_TIMEOUT_PROG, REG_TIMEOUT_READ, SECTORS_PER_CHUNK, SECTORS_PER_WORDLINE, ST_OFFLINE_CHUNK,
                       ST_SUCCESS, ST_UNRECOVERED_READ, status_name)
from tb.logs import CAUSE_REBUILD, CAUSE_TIMEOUT, LID_NOTE, LID_SMART
from tb.ticker import cycle_now
from test_fail_paths import cycles
from test_offline import OfflineTest

WL = SECTORS_PER_WORDLINE
TIMEOUT = 20_000
NOTE_SETTLE = 5_000      # the cause 3 entries of the timeout may follow CSTS.RDY
LOG_CHUNK = 4096 // 32   # descriptors in one Get Log Page


@pyuvm.test()
class RebuildTimeoutAfterOpenChunks(OfflineTest):
    """A die times out in the middle of its rebuild: chunks it had found open go offline with cause 3.

    Which chunks the rebuild had finished is the design's choice, within the
    rules: a chunk whose probes had not finished reads offline at WP 768 with
    a cause 4 entry, one found open reads offline at the WP of its probes
    with a cause 3 entry once the rebuild has ended, and one found closed or
    free keeps that state. The chunk that stays busy, and every chunk with no
    page read before it, cannot have finished.
    """

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        address = (build.channels - 1, build.dies - 1)
        unit = address[0] * build.dies + address[1]
        healthy = (0, 0)
        open_chunks = {2: 1, 3: 5, 6: 20}
        closed_chunks = {4: 64}
        stuck = 30
        env.preload([(*address, number, wordlines) for number, wordlines in
                     {**open_chunks, **closed_chunks, stuck: 3}.items()] + [(*healthy, 2, 2)])
        vendor = env.functional_vendor()
        vendor.update({REG_TIMEOUT_READ: TIMEOUT, REG_TIMEOUT_PROG: TIMEOUT, REG_TIMEOUT_ERASE: TIMEOUT})

        # A READ OF ONE CHUNK IN THE MIDDLE OF THE REBUILD NEVER ENDS
        die = env.nand.die(*address)
        trigger = die.stick("read", match=lambda detail: detail[:2] == (stuck // 2, stuck % 2))
        await env.reset()
        await env.bring_up(vendor, pairs=2)
        if not trigger.fired:
            env.fail(f"the rebuild sent no page read to chunk {stuck} of die {address[0]}.{address[1]}")

        # THE CHUNKS THAT THE REBUILD HAD FINISHED
        seen = await self.descriptors(unit)
        reached = {2 * block + plane for (channel, lun, block, plane, _), reads in env.scoreboard.page_reads.items()
                   if (channel, lun) == address and min(reads) < trigger.fired_cycle}
        finished = set()
        for number, (state, wp) in seen.items():
            if (state, wp) == (CHUNK_OFFLINE, SECTORS_PER_CHUNK):
                continue
            probed_state, probed_wp, _ = env.model.scan_chunk(unit * build.chunks + number)
            expected = (CHUNK_OFFLINE if probed_state == CHUNK_OPEN else probed_state, probed_wp)
            if (state, wp) != expected:
                env.fail(f"chunk {number} of the timed-out die reads {CHUNK_STATE_NAMES.get(state, hex(state))} at "
                         f"WP {wp}, expected offline at WP {SECTORS_PER_CHUNK} or the state of its probes, "
                         f"{CHUNK_STATE_NAMES[expected[0]]} at WP {expected[1]}")
            if number == stuck or number not in reached:
                env.fail(f"chunk {number} reads as probed, but the rebuild "
                         + ("stayed busy on it" if number == stuck else "read none of its pages before the timeout"))
            finished.add(number)
        unfinished, found_open = env.model.rebuild_timeout(unit, finished)
        env.log.info("the rebuild finished %d chunks of the die, %d of them open", len(finished), len(found_open))
        if not found_open:
            env.fail("test setup: the rebuild found none of the open chunks before the die timed out")

        # CAUSE 4 FOR THE UNFINISHED CHUNKS, THEN CAUSE 3 FOR THOSE FOUND OPEN
        logs.notify(unfinished, CAUSE_REBUILD)
        logs.notify(found_open, CAUSE_TIMEOUT)
        logs.die_went_offline()
        await cycles(NOTE_SETTLE)
        await agent.check_log(LID_NOTE)
        await agent.check_log(LID_SMART, 0, 16)
        await env.check_chunks([unit * build.chunks + number for number in range(build.chunks)])

        # NOTHING OF THE DIE IS READ OR WRITTEN, THE OTHER DIES WORK
        for index in found_open[:2] + unfinished[:2]:
            number = index % build.chunks
            command = await env.read(env.lbas(*address, number, 0, WL))
            self.expect(command, ST_UNRECOVERED_READ, (1 << WL) - 1)
            command = await env.write(env.lbas(*address, number, SECTORS_PER_CHUNK - WL, WL), env.payload(WL))
            self.expect(command, ST_OFFLINE_CHUNK, (1 << WL) - 1)
        self.expect(await env.read(env.lbas(*healthy, 2, 0, 2 * WL)), ST_SUCCESS, 0)
        self.expect(await env.write(env.lbas(*healthy, 2, 2 * WL, WL), env.payload(WL)), ST_SUCCESS, 0)
        await env.check_chunks(found_open + [env.index(*healthy, 2)])
        await agent.check_log(LID_NOTE)
        die.unstick(cycle_now())
        await env.finish(chan_busy=False, reusable=False)

    async def descriptors(self, unit):
        """State and WP of every chunk of the unit but the record chunks, from the chunk information log."""
        env = self.env
        build = env.build
        seen = {}
        for first in range(0, build.chunks, LOG_CHUNK):
            count = min(LOG_CHUNK, build.chunks - first)
            offset = 32 * (unit * build.chunks + first)
            command, data = await env.host.get_log(LID_CHUNK_INFO, offset, 32 * count)
            if command.status:
                env.fail(f"chunk log read at chunk {first} of unit {unit} failed with {status_name(command.status)}")
            for number in range(first, first + count):
                if number in build.record_chunks:
                    continue
                raw = data[32 * (number - first):32 * (number - first + 1)]
                start, _, pointer = struct.unpack_from("<QQQ", raw, 8)
                seen[number] = (raw[0], pointer - start)
        return seen
