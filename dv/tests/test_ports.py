import collections
import random

import cocotb
import pyuvm
from cocotb.triggers import Timer

from tb import bch
from tb.arbitration import arbitration_dword
from tb.axi import RESP_SLVERR
from tb.config import (CLOCK_PERIOD_PS, FID_ARBITRATION, NUM_TAGS, OPC_VECTOR_READ, PAGES_PER_WORDLINE, REG_CC,
                       REG_CSTS, SECTORS_PER_PAGE, SECTORS_PER_WORDLINE, ST_SUCCESS, ST_UNWRITTEN, status_name)
from tb.env import SmTest
from tb.irq import IrqTest
from tb.nvme import CQE_BYTES, MSI_BASE, SQE_BYTES
from tb.ticker import cycle_now

WL = SECTORS_PER_WORDLINE
IMAGE_CHUNK = 40                 # written on every unit before the rebuild
IMAGE_WORDLINES = 4
IMAGE_PAGES = IMAGE_WORDLINES * WL // SECTORS_PER_PAGE
UNWRITTEN_CHUNK = 44             # chunks 44 to 51 are never written in this suite
CREDIT_CHUNK = 0                 # chunks 0 to 29 take the erases that hold the op credits
CREDIT_RESETS = 15               # 15 x 64 erases, the 960 op credits of admission
PAIR_CHUNK = 54                  # chunks 54 and 55 take the erases of the op id test
WRITE_CHUNK = 56
CSTS_RDY = 1
CSTS_CFS = 2
TRANSFER_BYTES = 256             # one grant's SQE read, split in two bursts at this boundary
TRANSFER_SPLIT_CYCLES = 4        # the two bursts of one split read are accepted this close together
ARBITRATION_BURST = 2            # four SQEs a grant, so their beats come back to back

ADMISSION_SETTLE = 3_000         # the erases have reached their dies well within this
ADMISSION_HOLD = 8_000           # cycles the stream waits behind the held erases
STREAM_DEPTH = 10                # commands a queue, 160 in all, more than the 128 tags
SQE_DELAY = 800                  # extra latency of SQE reads in the fetch error test
FATAL_LIMIT = 20_000             # the specification gives no bound, so CFS gets this many cycles
DISABLE_LIMIT = 200_000          # cycles for RDY to fall after CC.EN is cleared
ERROR_COUNTS = (0, 2, 17, 40, 5, 0, 33, 1)   # bit errors of the codewords of one unit, cycled
UNCORRECTABLE = (41, 47, 60)

MESSAGE_HOLD_LATENCY = 4_000     # a message waits behind held writes of every other vector
CQE_HOLD = 300                   # extra write response latency of every I/O CQE write
MSI_HOLD = 150                   # and of every MSI-X write
AW_HELD = 300                    # cycles the write address channel is held in every AW_PERIOD
AW_PERIOD = 1_000
IRQ_BURST = 12
IRQ_THRESHOLD = 4
LONG_TIME = 255                  # 25.5 ms, never reached here


async def cycles(count):
    await Timer(count * CLOCK_PERIOD_PS, unit="ps")


def suite_image(env):
    # One image serves every test of the suite, so the rebuild of the first
    # test finds it and the others take it over.
    build = env.build
    env.preload([(channel, lun, IMAGE_CHUNK, IMAGE_WORDLINES) for channel in range(build.channels)
                 for lun in range(build.dies)])


def units_of(build):
    """Every unit, consecutive ones on different channels."""
    return [(channel, lun) for lun in range(build.dies) for channel in range(build.channels)]


class SqHeadBound:
    """The SQ head of a CQE lies between its own entry and the entries whose SQE reads the host had accepted."""

    def __init__(self, env):
        self.env = env
        self.numbers = collections.Counter()
        self.commands = collections.defaultdict(list)
        self.checked = 0

    def submitted(self, command):
        command.sq_number = self.numbers[command.sqid]
        self.numbers[command.sqid] += 1
        self.commands[command.sqid].append(command)

    def completed(self, command):
        sq = self.env.host.sqs.get(command.sqid)
        number = getattr(command, "sq_number", None)
        if not command.sqid or sq is None or number is None:
            return
        posted = command.completion.cycle
        read = [other.sq_number for other in self.commands[command.sqid]
                if other.fetch_cycle is not None and other.fetch_cycle <= posted]
        ahead = max(read, default=number) - number
        allowed = [(command.slot + 1 + step) % sq.size for step in range(ahead + 1)]
        if command.completion.sq_head not in allowed:
            self.env.fail(f"{command}: SQ head {command.completion.sq_head} in its CQE, but only the entries up to "
                          f"{allowed[-1]} had been read when it was posted (allowed {allowed})")
        self.checked += 1


class PortTest(SmTest):
    watchdog_cycles = 2_000_000

    def watch_heads(self):
        bound = SqHeadBound(self.env)
        self.env.host.listeners.append(bound)
        return bound

    async def fetch_in_bursts(self):
        command = await self.env.host.set_features(FID_ARBITRATION, arbitration_dword(ARBITRATION_BURST, 0, 0, 0))
        self.env.expect_status(command, ST_SUCCESS)

    def unwritten(self, qid, number, entries):
        build = self.env.build
        units = units_of(build)
        return [build.lba(*units[(qid * 7 + number * 3 + entry) % len(units)], UNWRITTEN_CHUNK + qid % 8,
                          (number * 8 + entry) % 700) for entry in range(entries)]

    # HELD ERASES
    def hold_erases(self):
        """Every die stays busy on its next erase until it is released."""
        return [die.stick("erase") for die in self.env.nand.all_dies()]

    def release_erases(self):
        for die in self.env.nand.all_dies():
            die.unstick(cycle_now())

    async def fill_credits(self):
        """Chunk resets of 64 entries on SQ 1 to 15, two chunks of every unit each, one erase an entry."""
        env = self.env
        build = env.build
        units = units_of(build)
        resets = []
        for number in range(CREDIT_RESETS):
            lbas = [build.lba(*units[entry % len(units)], CREDIT_CHUNK + 2 * number + entry // len(units))
                    for entry in range(2 * len(units))]
            resets.append(await env.chunk_reset(lbas, sqid=1 + number % build.io_queues, wait=False))
        return resets

    def check_erases(self, resets, mark):
        """One erase on the die for every reset entry that succeeded, none for the others."""
        env = self.env
        seen = collections.Counter((channel, lun, block, plane)
                                   for channel, lun, block, plane, _, _ in env.scoreboard.erases[mark:])
        expected = collections.Counter()
        for command in resets:
            for entry in command.expect.entries:
                if not command.completion.bitmap >> entry.index & 1:
                    die, block, plane = env.model.die_of(entry.chunk)
                    expected[(die.channel, die.lun, block, plane)] += 1
        if seen != expected:
            extra = sorted((seen - expected).elements())[:4]
            missing = sorted((expected - seen).elements())[:4]
            env.fail(f"erases at the dies differ from the reset entries that succeeded: erased without success "
                     f"{extra}, succeeded without an erase {missing}")

    # FATAL STATUS AND DISABLE
    async def wait_fatal(self, since):
        env = self.env
        while True:
            status = await env.regs.read(REG_CSTS)
            if status & CSTS_CFS:
                return cycle_now() - since
            if cycle_now() - since > FATAL_LIMIT:
                env.fail(f"CSTS.CFS not set {cycle_now() - since} cycles after the failed transfer "
                         f"(CSTS 0x{status:x})")
            await cycles(100)

    async def clear_enable(self):
        """Clear CC.EN and wait for RDY to fall, with CFS set."""
        env = self.env
        for listener in env.host.listeners:
            if hasattr(listener, "disabled"):
                listener.disabled(True)
        value = await env.regs.read(REG_CC)
        # Taken before the write, so an SQE that arrives while the write is
        # on its way is not counted as one that came before the clear.
        cleared = cycle_now()
        await env.regs.write(REG_CC, value & ~1)
        while (await env.regs.read(REG_CSTS)) & CSTS_RDY:
            if cycle_now() - cleared > DISABLE_LIMIT:
                env.fail(f"CSTS.RDY still set {DISABLE_LIMIT} cycles after CC.EN was cleared")
            await cycles(100)
        env.log.info("CSTS.RDY fell %d cycles after CC.EN was cleared", cycle_now() - cleared)
        return cleared

    def reads_covering(self):
        covering = {}
        for _, sqid, first, count, burst in self.env.host.fetch_log:
            burst.slots = (first, first + count - 1)
            for slot in range(first, first + count):
                covering.setdefault((sqid, slot), []).append(burst)
        return covering

    def failed_transfers(self):
        """Ids of the bursts that failed, or that may share one SQE transfer with a burst that failed."""
        bursts = [(sqid, burst) for _, sqid, _, _, burst in self.env.host.fetch_log]
        failed = {id(burst) for _, burst in bursts if any(resp != 0 for resp in burst.resps)}
        halves = set(failed)
        for sqid, burst in bursts:
            if id(burst) not in failed:
                continue
            for other_sqid, other in bursts:
                if other_sqid != sqid or other is burst:
                    continue
                low, high = sorted((burst, other), key=lambda item: item.address)
                boundary = low.address + low.beats * 16
                if (boundary == high.address and boundary % TRANSFER_BYTES == 0
                        and (low.beats + high.beats) * 16 <= TRANSFER_BYTES
                        and abs(low.accept_cycle - high.accept_cycle) <= TRANSFER_SPLIT_CYCLES):
                    halves.add(id(other))
        return halves

    def settle_after_clear(self, commands, cleared, lost=()):
        """A command whose SQE arrived before the clear has one completion, one never read or lost has none.

        The other SQEs of a read that failed on a lost one may have a
        completion or none, since their own beats arrived. So may the SQEs of
        the burst beside a failed one when the two can be the halves of one
        transfer split at a 256-byte boundary, which the specification drops
        whole. Every command is looked at before the first fault is reported.
        """
        env = self.env
        faults = []
        host = env.host
        covering = self.reads_covering()
        failed_transfer = self.failed_transfers()
        counts = collections.Counter(id(command) for command in host.completed)
        outcome = collections.Counter()
        for command in commands:
            bursts = [burst for burst in covering.get((command.sqid, command.slot), ())
                      if burst.accept_cycle >= command.submit_cycle]
            burst = bursts[0] if bursts else None
            if counts[id(command)] > 1:
                faults.append(f"{command}: {counts[id(command)]} completions")
            failed = burst is not None and id(burst) in failed_transfer
            arrived = burst is not None and not failed and burst.last_cycle and burst.last_cycle < cleared
            if command in lost:
                if command.completion is not None:
                    faults.append(f"{command} completed, but its SQE read failed")
                outcome["lost"] += 1
            elif failed:
                outcome["beside the failed SQE"] += 1
            elif arrived and command.completion is None:
                faults.append(f"{command}: its SQE arrived at cycle {burst.last_cycle} in the read of slots "
                         f"{burst.slots[0]} to {burst.slots[1]} accepted at {burst.accept_cycle}, before CC.EN was "
                         f"cleared at {cleared}, but it had no completion when CSTS.RDY fell")
            elif burst is None and command.completion is not None:
                faults.append(f"{command} completed without an SQE read of its entry")
            if command.completion is None:
                host.outstanding.pop((command.sqid, command.cid), None)
                if command not in lost:
                    outcome["none"] += 1
            else:
                outcome[status_name(command.completion.status)] += 1
        env.log.info("outcome of the commands cut by the disable: %s", dict(outcome))
        return faults


@pyuvm.test()
class SqeStreamsBehindFullAdmission(PortTest):
    """Every queue streams SQEs while held erases take all op credits, with more commands than tags."""

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        axi = env.host_axi
        suite_image(env)
        await env.start()
        await self.fetch_in_bursts()
        bound = self.watch_heads()

        # SQE AND LIST READS ANSWERED OUT OF ORDER
        axi.reorder = True
        axi.set_latency(read=(4, 60))

        # ERASES HELD ON EVERY DIE TAKE EVERY OP CREDIT
        triggers = self.hold_erases()
        erase_mark = len(env.scoreboard.erases)
        resets = await self.fill_credits()
        await cycles(ADMISSION_SETTLE)
        idle = [die.name for die, trigger in zip(env.nand.all_dies(), triggers) if not trigger.fired]
        if idle:
            env.fail(f"test setup: no erase reached {', '.join(idle[:4])}")

        # EVERY QUEUE STREAMS, A DOORBELL A COMMAND
        # Entry counts differ between neighbours, so a CQE that carries the
        # CID of another command of its queue shows in the bitmap.
        stream = []
        for number in range(STREAM_DEPTH):
            for qid in range(1, build.io_queues + 1):
                entries = 1 + (number + qid) % 6
                stream.append(await env.read(self.unwritten(qid, number, entries), sqid=qid, wait=False))
        await cycles(ADMISSION_HOLD)
        finished = [command for command in resets + stream if command.done.is_set()]
        if finished:
            env.fail(f"{finished[0]} completed while held erases took every op credit")
        fetched = sum(1 for command in stream if command.fetch_cycle is not None)
        env.log.info("%d of %d streamed SQEs fetched with %d tags held by the resets", fetched, len(stream),
                     len(resets))
        if fetched + len(resets) > NUM_TAGS:
            env.fail(f"{fetched + len(resets)} I/O commands fetched and not completed, more than the {NUM_TAGS} tags")
        if not fetched:
            env.fail("test setup: no streamed SQE was fetched")

        # THE DIES GO ON, EVERYTHING DRAINS
        self.release_erases()
        await host.wait_all(resets + stream)
        for command in resets:
            self.expect_bitmap(command, 0)
        for command in stream:
            env.expect_status(command, ST_UNWRITTEN)
            self.expect_bitmap(command, (1 << command.entries) - 1)
        env.log.info("SQ heads checked against the SQE reads in %d CQEs", bound.checked)
        axi.reorder = False
        axi.set_latency(read=(4, 4))
        self.check_erases(resets, erase_mark)
        await env.check_chunks([env.index(*unit, CREDIT_CHUNK + number) for unit in units_of(build)
                                for number in range(2 * CREDIT_RESETS)])
        await env.finish()

    def expect_bitmap(self, command, bitmap):
        if command.completion.bitmap != bitmap:
            self.env.fail(f"{command}: bitmap 0x{command.completion.bitmap:016x}, expected 0x{bitmap:016x}")


@pyuvm.test()
class BackToBackOpIds(PortTest):
    """Commands whose entries each make an op of their own, checked back to back on four queues, twice over."""

    async def body(self):
        env = self.env
        build = env.build
        suite_image(env)
        await env.start(pairs=4)
        self.watch_heads()
        used = collections.defaultdict(set)
        for round_number in range(2):
            await self.round(used, round_number)
        await env.check_chunks([env.index(*unit, PAIR_CHUNK + plane) for unit in units_of(build) for plane in (0, 1)])
        await env.finish()

    async def round(self, used, round_number):
        env = self.env
        build = env.build
        host = env.host
        units = units_of(build)

        def page_lba(unit, page, slot):
            used[unit].add(page)
            return build.lba(*unit, IMAGE_CHUNK, page * SECTORS_PER_PAGE + slot)

        def free_page(unit, start):
            return next(page % IMAGE_PAGES for page in range(start, start + IMAGE_PAGES)
                        if page % IMAGE_PAGES not in used[unit])

        # READS AND RESETS, ONE OP AN ENTRY
        shift = 3 * round_number
        plan = [(1, "read", [page_lba(unit, free_page(unit, index + shift), (index + round_number) % 4)
                             for index, unit in enumerate(units)]),
                (2, "reset", [build.lba(*unit, PAIR_CHUNK) for unit in units]),
                (3, "read", [page_lba(unit, free_page(unit, index + 5 + shift), (index + 1) % 4)
                             for index, unit in enumerate(reversed(units))]),
                (4, "reset", [build.lba(*unit, PAIR_CHUNK + 1) for unit in units])]
        for number in range(8):
            unit = units[(3 * number + 1 + round_number) % len(units)]
            plan.append((1 + number % 4, "read", [page_lba(unit, free_page(unit, number + 7), number % 4)]))

        # ONE PAGE READ FOR FOUR ENTRIES, THEN ONE A PAGE AGAIN
        unit = units[5 + round_number]
        first = free_page(unit, 0)
        merged = [page_lba(unit, first, slot) for slot in range(SECTORS_PER_PAGE)]
        merged += [page_lba(other, free_page(other, 9), 2) for other in units[16:24]]
        plan.append((2, "read", merged))

        read_start = cycle_now()
        erase_mark = len(env.scoreboard.erases)
        commands = []
        for qid, kind, lbas in plan:
            action = env.read if kind == "read" else env.chunk_reset
            commands.append(await action(lbas, sqid=qid, ring=False, wait=False))
        for qid in range(1, 5):
            await host.ring(qid)
        await host.wait_all(commands)
        for command in commands:
            env.expect_status(command, ST_SUCCESS)
        self.check_erases([command for command in commands if command.opcode != OPC_VECTOR_READ], erase_mark)
        self.check_page_reads([command for command in commands if command.opcode == OPC_VECTOR_READ], read_start)

    def check_page_reads(self, reads, since):
        """Each run of one command in one page is one page read, and a die takes its reads in check order."""
        env = self.env
        order = sorted(reads, key=lambda command: (command.fetch_cycle, command.sqid, command.slot))
        expected = collections.defaultdict(list)
        for command in order:
            last, previous = None, None
            for entry in command.expect.entries:
                die, block, plane = env.model.die_of(entry.chunk)
                page = (entry.sector // WL) * PAGES_PER_WORDLINE + (entry.sector % WL) // SECTORS_PER_PAGE
                key = (die.channel, die.lun, block, plane, page)
                if key != last or entry.sector != previous + 1:
                    expected[(die.channel, die.lun)].append((block, plane, page))
                last, previous = key, entry.sector
        seen = collections.defaultdict(list)
        for (channel, lun, block, plane, page), cycles_seen in env.scoreboard.page_reads.items():
            for cycle in cycles_seen:
                if cycle >= since:
                    seen[(channel, lun)].append((cycle, (block, plane, page)))
        for die in sorted(set(expected) | set(seen)):
            got = [key for _, key in sorted(seen[die])]
            if got != expected[die]:
                env.fail(f"die {die[0]}.{die[1]} read pages {got}, expected {expected[die]} in check order")


@pyuvm.test()
class DecodeAndEncodeOnEveryChannel(PortTest):
    """Reads decoding on every channel, with bit errors, while a word line encodes for every channel."""

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        suite_image(env)
        await env.start(pairs=2)
        self.watch_heads()
        units = units_of(build)
        rng = random.Random(f"{env.seed}-codec")

        # BIT ERRORS ON THE PAGES READ, SOME PAST WHAT THE CODE CORRECTS
        lbas = []
        for number, unit in enumerate(units):
            page = (number * 5) % IMAGE_PAGES
            die = env.nand.die(*unit)
            for slot in (1, 2):
                lbas.append(build.lba(*unit, IMAGE_CHUNK, page * SECTORS_PER_PAGE + slot))
                for codeword in range(4):
                    count = ERROR_COUNTS[(number + 4 * slot + codeword) % len(ERROR_COUNTS)]
                    if number % 8 == 3 and slot == 2 and codeword == number % 4:
                        count = UNCORRECTABLE[number % len(UNCORRECTABLE)]
                    if count:
                        positions = rng.sample(range(bch.CODEWORD_BITS), count)
                        die.set_bit_errors(IMAGE_CHUNK // 2, IMAGE_CHUNK % 2, page, slot * 4 + codeword,
                                           positions)

        # SLOW AND UNEVEN BUSES, DRAM AND HOST
        dram = env.dram_axi
        saved = (dram.read_latency, dram.write_latency, dict(dram.ready_probability), dram.r_gap_probability)
        env.nand.set_pacing("random", random.Random(f"{env.seed}-pacing"), 0.75)
        dram.set_latency(read=(8, 40), write=(4, 20))
        dram.set_backpressure(ar=0.6, aw=0.6, w=0.7, r_gap=0.2)
        env.host_axi.set_backpressure(aw=0.7, w=0.7)

        # A WORD LINE FOR EVERY CHANNEL, THE READS BEHIND THEM
        program_mark = len(env.scoreboard.programs)
        read_start = cycle_now()
        writes = [await env.write(env.lbas(channel, channel % build.dies, WRITE_CHUNK, 0, WL), env.payload(WL),
                                  sqid=1, wait=False) for channel in range(build.channels)]
        read = await env.read(lbas, sqid=2, wait=False)
        await host.wait_all(writes + [read])
        for command in writes:
            env.expect_status(command, ST_SUCCESS)
        env.log.info("read of %d sectors on every unit: status %s, bitmap 0x%016x", len(lbas),
                     status_name(read.status), read.completion.bitmap)
        programmed = {entry[0] for entry in env.scoreboard.programs[program_mark:]}
        read_channels = {key[0] for key, cycles_seen in env.scoreboard.page_reads.items()
                         if any(cycle >= read_start for cycle in cycles_seen)}
        if programmed != set(range(build.channels)) or read_channels != set(range(build.channels)):
            env.fail(f"test setup: programs on channels {sorted(programmed)} and reads on {sorted(read_channels)}")

        env.nand.set_pacing("full")
        dram.read_latency, dram.write_latency = saved[0], saved[1]
        dram.set_backpressure(**saved[2], r_gap=saved[3])
        env.host_axi.set_backpressure()
        await env.finish()


@pyuvm.test()
class MsixUnderHeldHostWrites(IrqTest):
    """Messages of every vector while CQE and message writes wait for their responses and for the write address."""

    async def body(self):
        env = self.env
        host = env.host
        axi = env.host_axi
        suite_image(env)
        queues = {qid: qid for qid in range(1, env.build.io_queues + 1)}
        monitor = await self.open(queues, latency=MESSAGE_HOLD_LATENCY)
        host.listeners.append(SqHeadBound(env))

        # ODD VECTORS SIGNAL EVERY COMPLETION, EVEN ONES EVERY FOURTH
        command = await monitor.set_coalescing(IRQ_THRESHOLD - 1, LONG_TIME)
        self.expect(command, ST_SUCCESS, "Set Features 0x08")
        for vector in queues.values():
            if vector % 2:
                command = await monitor.set_vector(vector, True)
                self.expect(command, ST_SUCCESS, "Set Features 0x09")

        # HELD WRITE RESPONSES AND A WRITE ADDRESS CHANNEL HELD IN STRETCHES
        for qid, cq in host.cqs.items():
            if qid:
                axi.add_write_delay(cq.base, cq.base + cq.size * CQE_BYTES, CQE_HOLD)
        axi.add_write_delay(MSI_BASE, MSI_BASE + 0x10000, MSI_HOLD)
        holding = True

        async def hold_address():
            while holding:
                axi.set_backpressure(aw=0.0, w=0.6)
                await cycles(AW_HELD)
                axi.set_backpressure(aw=0.5, w=0.6)
                await cycles(AW_PERIOD - AW_HELD)

        holder = cocotb.start_soon(hold_address())
        for round_number in range(2):
            start = cycle_now()
            commands = []
            for _ in range(IRQ_BURST):
                for qid in queues:
                    self.serial += 1
                    commands.append(await env.read([self.unwritten_lba(self.serial)], sqid=qid, ring=False,
                                                   wait=False))
            for qid in queues:
                await host.ring(qid)
            await host.wait_all(commands)
            for command in commands:
                self.expect(command, ST_UNWRITTEN)
            for qid in queues:
                await self.acknowledged(qid, limit=50_000)
            await cycles(2 * MESSAGE_HOLD_LATENCY)
            monitor.check()
            for vector in queues.values():
                expected = IRQ_BURST if vector % 2 else IRQ_BURST // IRQ_THRESHOLD
                monitor.expect_count(vector, expected, since=start, what=f"in round {round_number}")
        holding = False
        await holder
        axi.set_backpressure()
        axi.clear_write_delays()
        env.log.info("longest wait of a message owed at once under held writes: %d cycles", monitor.model.worst_delay)
        await self.close()


@pyuvm.test()
class SqeReadErrorUnderLoad(PortTest):
    """SLVERR on one SQE read while other queues' SQE reads are in flight and admission is full."""

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        axi = env.host_axi
        suite_image(env)
        await env.start()
        await self.fetch_in_bursts()
        self.watch_heads()

        # ADMISSION FULL
        self.hold_erases()
        erase_mark = len(env.scoreboard.erases)
        resets = await self.fill_credits()
        await cycles(ADMISSION_SETTLE)

        # SQE READS OF EVERY QUEUE, LATE AND OUT OF ORDER, ONE OF THEM FAILS
        for qid, sq in host.sqs.items():
            if qid:
                axi.add_delay(sq.base, sq.base + sq.size * SQE_BYTES, SQE_DELAY)
        axi.reorder = True
        axi.set_latency(read=(4, 60))
        stream = []
        for number in range(4):
            for qid in range(1, build.io_queues + 1):
                stream.append(await env.read(self.unwritten(qid, number, 1 + number), sqid=qid, ring=False,
                                             wait=False))
        victim = [command for command in stream if command.sqid == 9][1]
        sq = host.sqs[victim.sqid]
        axi.add_error(sq.base + SQE_BYTES * victim.slot, sq.base + SQE_BYTES * (victim.slot + 1), RESP_SLVERR,
                      writes=False)
        for qid in range(1, build.io_queues + 1):
            await host.ring(qid)

        # CFS ONCE THE FAILED READ IS ANSWERED
        start = cycle_now()
        while True:
            bursts = [(first, count, burst) for _, sqid, first, count, burst in host.fetch_log
                      if sqid == victim.sqid and first <= victim.slot < first + count
                      and burst.accept_cycle >= victim.submit_cycle]
            if bursts and bursts[0][2].last_cycle:
                first, count, burst = bursts[0]
                answered = burst.last_cycle
                env.log.info("the failed SQE read of %s covers slots %d to %d of SQ %d, accepted at cycle %d and "
                             "answered at %d", victim, first, first + count - 1, victim.sqid, burst.accept_cycle,
                             answered)
                break
            if cycle_now() - start > 4 * SQE_DELAY + 10_000:
                env.fail(f"test setup: the SQE read of {victim} was not answered")
            await cycles(20)
        in_flight = [burst for _, sqid, _, _, burst in host.fetch_log
                     if sqid and burst.accept_cycle < answered
                     and (not burst.last_cycle or burst.last_cycle > answered)]
        taken = await self.wait_fatal(answered)
        env.log.info("CSTS.CFS read set %d cycles after the failed SQE read, %d other SQE reads were in flight",
                     taken, len(in_flight))
        if not in_flight:
            env.fail("test setup: no other SQE read was in flight when the failed one was answered")
        finished = [command for command in resets + stream if command.done.is_set()]
        if finished:
            env.fail(f"test setup: {finished[0]} completed while held erases took every op credit")

        # THE DIES GO ON, THEN CC.EN IS CLEARED
        for command in resets + stream:
            env.model.allow_abort(command.expect)
        self.release_erases()
        await cycles(500)
        cleared = await self.clear_enable()
        faults = self.settle_after_clear(resets + stream, cleared, lost={victim})
        faults += [f"{command} was fetched before the failed SQE read but had no completion" for command in resets
                   if command.completion is None]
        self.check_erases(resets, erase_mark)
        if faults:
            env.fail("; ".join(faults[:4]))
        axi.clear_errors()
        axi.clear_delays()
        axi.reorder = False
        axi.set_latency(read=(4, 4))
        await env.finish(chan_busy=False, reusable=False)


@pyuvm.test()
class CqeWriteErrorUnderLoad(PortTest):
    """SLVERR on one CQE write while the CQE writes of eight other queues wait for their responses."""

    async def body(self):
        env = self.env
        host = env.host
        axi = env.host_axi
        suite_image(env)
        await env.start(pairs=8)
        self.watch_heads()
        victim_queue = 9
        command = await host.create_cq(victim_queue, 16, interrupts=False)
        env.expect_status(command, ST_SUCCESS)
        command = await host.create_sq(victim_queue, 16, victim_queue)
        env.expect_status(command, ST_SUCCESS)

        # HELD CQE WRITES ON EIGHT QUEUES, ONE WRITE OF THE NINTH FAILS
        for qid, cq in host.cqs.items():
            if qid and qid != victim_queue:
                axi.add_write_delay(cq.base, cq.base + cq.size * CQE_BYTES, CQE_HOLD)
        axi.set_backpressure(aw=0.5, w=0.6)
        victim_cq = host.cqs[victim_queue]
        axi.add_error(victim_cq.base, victim_cq.base + CQE_BYTES, RESP_SLVERR, reads=False)
        responses = []

        def response(burst, cycle):
            if victim_cq.base <= burst.address < victim_cq.base + victim_cq.size * CQE_BYTES:
                responses.append(cycle)

        axi.b_observers.append(response)
        commands = []
        for number in range(8):
            for qid in range(1, 9):
                commands.append(await env.read(self.unwritten(qid, number, 1 + number % 3), sqid=qid, ring=False,
                                               wait=False))
            if number == 3:
                victim = await env.read(self.unwritten(victim_queue, number, 2), sqid=victim_queue, ring=False,
                                        wait=False)
        for qid in range(1, victim_queue + 1):
            await host.ring(qid)

        # CFS ONCE THE FAILED WRITE IS ANSWERED
        start = cycle_now()
        while not responses:
            if cycle_now() - start > 50_000:
                env.fail(f"test setup: no CQE write of {victim} was answered")
            await cycles(20)
        taken = await self.wait_fatal(responses[0])
        held = sum(1 for command in commands if command.completion is None)
        env.log.info("CSTS.CFS read set %d cycles after the failed CQE write, %d other commands had no CQE yet",
                     taken, held)
        if not held:
            env.fail("test setup: every other command had its CQE before the failed write was answered")

        # THE VICTIM'S QUEUE IS LEFT ALONE, THEN CC.EN IS CLEARED
        host.cq_ranges = [entry for entry in host.cq_ranges if entry[2] is not victim_cq]
        host.outstanding.pop((victim.sqid, victim.cid), None)
        for command in commands:
            env.model.allow_abort(command.expect)
        cleared = await self.clear_enable()
        faults = self.settle_after_clear(commands, cleared)
        if faults:
            env.fail("; ".join(faults[:4]))
        axi.b_observers.remove(response)
        axi.clear_errors()
        axi.clear_write_delays()
        axi.set_backpressure()
        await env.finish(chan_busy=False, reusable=False)
