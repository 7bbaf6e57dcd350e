import statistics

import cocotb
import pyuvm
from cocotb.triggers import Timer

from tb.config import CLOCK_PERIOD_PS, SECTORS_PER_PAGE, SECTORS_PER_WORDLINE, ST_UNWRITTEN
from tb.env import SmTest
from tb.nand import DieTiming
from tb.nvme import CQE_BYTES, MSI_BASE
from tb.ticker import cycle_now
from test_perf import InFlight

WL = SECTORS_PER_WORDLINE
IMAGE_CHUNK = 200
IMAGE_WORDLINES = 4
DECODER_BYTES_PER_CYCLE = 7
CHANNELS_PER_DECODER = 4
DEPTH_PER_UNIT = 3
WARM_UP = 30_000
WINDOW = 100_000
LIST_DELAY = 400         # cycles the LBA list comes after the PRP list
CHECK_MARGIN = 8         # cycles the completion path of two commands may differ by
TRIALS = 3
CHECK_COUNTS = (2, 32, 64)


def decoders(build):
    return -(-build.channels // CHANNELS_PER_DECODER)


class DataWrites:
    """Bytes of read data the controller writes to host memory, by cycle."""

    def __init__(self, env):
        self.env = env
        self.beats = []
        env.host_axi.write_observers.append(self._written)

    def _written(self, address, payload, strobes, cycle, burst):
        if MSI_BASE <= address < MSI_BASE + 0x10000:
            return
        if any(cq.base <= address < cq.base + cq.size * CQE_BYTES for cq in self.env.host.cqs.values()):
            return
        self.beats.append((cycle, bin(strobes).count("1")))

    def between(self, first, last):
        return sum(count for cycle, count in self.beats if first <= cycle < last)

    def detach(self):
        self.env.host_axi.write_observers.remove(self._written)


@pyuvm.test()
class DecodedReadRate(SmTest):
    """A read stream that keeps every channel busy: the host port takes each decoder's 7 bytes a cycle."""

    fresh = True
    watchdog_cycles = 1_500_000
    timing = DieTiming(read=60, program=300, erase=500, feature=8)

    async def body(self):
        env = self.env
        build = env.build
        rng = env.rng
        units = [(channel, lun) for channel in range(build.channels) for lun in range(build.dies)]
        env.preload([(*unit, IMAGE_CHUNK, IMAGE_WORDLINES) for unit in units])
        pairs = min(8, build.io_queues)
        await env.start(pairs=pairs)

        # FULL-RATE DIES, A HOST THAT NEVER HOLDS WRITES BACK
        env.nand.set_pacing("full")
        env.host_axi.set_latency(read=(40, 40), write=(8, 8))
        env.host_axi.set_backpressure()
        writes = DataWrites(env)
        tracker = InFlight(build)
        env.host.listeners.append(tracker)
        stop = False

        async def feeder(qid):
            while not stop:
                depth = min(tracker.units.get(unit, 0) for unit in units)
                if depth >= DEPTH_PER_UNIT:
                    tracker.retired.clear()
                    await tracker.retired.wait()
                    continue
                unit = rng.choice([unit for unit in units if tracker.units.get(unit, 0) == depth])
                page = rng.randrange(IMAGE_WORDLINES * WL // SECTORS_PER_PAGE)
                first = page * SECTORS_PER_PAGE
                await env.read(env.lbas(*unit, IMAGE_CHUNK, first, SECTORS_PER_PAGE), sqid=qid, wait=False)

        feeders = [cocotb.start_soon(feeder(qid)) for qid in range(1, pairs + 1)]

        # WARM-UP, THEN THE WINDOW
        await Timer(WARM_UP * CLOCK_PERIOD_PS, unit="ps")
        start = cycle_now()
        await Timer(WINDOW * CLOCK_PERIOD_PS, unit="ps")
        end = cycle_now()
        stop = True
        for task in feeders:
            task.cancel()
        moved = writes.between(start, end)
        rate = moved / (end - start)
        target = DECODER_BYTES_PER_CYCLE * decoders(build)
        env.log.info("decoded read data to the host: %d bytes in %d cycles, %.2f bytes a cycle (target %d from %d "
                     "decoders)", moved, end - start, rate, target, decoders(build))
        await env.quiesce()
        writes.detach()
        env.host.listeners.remove(tracker)
        if rate < target:
            env.fail(f"the host port took {rate:.2f} bytes a cycle of decoded read data with every channel busy, "
                     f"below {target} for {decoders(build)} decoders")
        await env.finish()


@pyuvm.test()
class CheckRate(SmTest):
    """Entries of one unit pass the check at one a cycle, seen in the completion time of failed reads."""

    async def body(self):
        env = self.env
        build = env.build
        await env.start(pairs=1)
        env.host_axi.set_latency(read=(40, 40), write=(8, 8))
        env.host_axi.set_backpressure()
        env.host_axi.reorder = True
        unit = (1 % build.channels, build.dies - 1)
        delays = {count: [] for count in CHECK_COUNTS}
        for trial in range(TRIALS):
            for count in CHECK_COUNTS:
                delays[count].append(await self.unwritten_reads(unit, count, trial))
        short, long = (statistics.median(delays[count]) for count in CHECK_COUNTS[-2:])
        extra = CHECK_COUNTS[-1] - CHECK_COUNTS[-2]
        bound = short + extra + CHECK_MARGIN
        env.log.info("last list beat to CQE write, by entry count: %s; bound %d for %d entries", delays, bound,
                     CHECK_COUNTS[-1])
        if long > bound:
            env.fail(f"{CHECK_COUNTS[-1]} entries of one unit took {long} cycles from the last list beat to the CQE "
                     f"write, {CHECK_COUNTS[-2]} took {short}, so the check took more than one cycle an entry "
                     f"(bound {bound})")
        await env.finish()

    async def unwritten_reads(self, unit, count, trial):
        """Reads of sector 0 of free chunks, which all report Unwritten at the check.

        The LBA list is held back until the PRP list of a long read has
        arrived, so that the check and not the PRP fetch sets the time, which
        runs from the last beat of either list.
        """
        env = self.env
        await env.quiesce()
        await env.wait_nand_idle()
        chunks = [700 + (trial * 64 + number) % 300 for number in range(count)]
        lbas = [env.build.lba(*unit, chunk, 0) for chunk in chunks]
        address = env.lba_list(lbas)
        ranges = [(address, address + 8 * count)]
        beats = []

        def returned(burst, cycle):
            if any(burst.address < end and start < burst.address + 16 * burst.beats for start, end in ranges):
                beats.append(cycle)

        env.host_axi.r_last_observers.append(returned)
        env.host_axi.add_delay(address, address + 8 * count, LIST_DELAY)
        command = await env.read(lbas, list_address=address, wait=False)
        ranges += [(page, page + 4096) for page in command.data.list_pages]
        await command.done.wait()
        env.host_axi.clear_delays()
        env.host_axi.r_last_observers.remove(returned)
        env.expect_status(command, ST_UNWRITTEN)
        if command.completion.bitmap != (1 << count) - 1 or not beats:
            env.fail(f"{command}: bitmap 0x{command.completion.bitmap:x}, list beats {beats}")
        return command.complete_cycle - max(beats)
