import cocotb
import pyuvm
from cocotb.triggers import Event, RisingEdge, Timer

from tb.config import (CLOCK_PERIOD_PS, NAND_READ_1, REG_CHAN_BUSY, REG_DOORBELL, REG_POLL_DELAY_READ,
                       REG_POLL_INTERVAL, SECTORS_PER_WORDLINE, ST_SUCCESS)
from tb.env import SmTest
from tb.nand import DieTiming
from tb.ticker import cycle_now

LATENCY_LIMIT = 150
ARRAY_READ_CYCLES = 1725
BUSY_TARGET = 0.85
WINDOW_CYCLES = 200_000
DEPTH_PER_UNIT = 3


class InFlight:
    """Reads in flight per unit, so every die is kept at the same depth."""

    def __init__(self, build):
        self.build = build
        self.units = {}
        self.retired = Event()

    def submitted(self, command):
        if command.sqid and command.lbas:
            unit = self.build.split_lba(command.lbas[0])[:2]
            self.units[unit] = self.units.get(unit, 0) + 1

    def completed(self, command):
        if command.sqid and command.lbas:
            unit = self.build.split_lba(command.lbas[0])[:2]
            self.units[unit] -= 1
            self.retired.set()


def suite_media(env):
    # Both tests read chunks of one image, so the scan runs once.
    build = env.build
    env.preload([(build.channels - 1, build.dies - 1, 33, 6)]
                + [(channel, lun, 200, 4) for channel in range(build.channels) for lun in range(build.dies)])


@pyuvm.test()
class ReadLatency(SmTest):
    async def body(self):
        env = self.env
        target = (env.build.channels - 1, env.build.dies - 1, 33)
        suite_media(env)
        await env.start(pairs=1)
        env.host_axi.set_latency(read=(90, 90), write=(20, 20))
        env.scoreboard.watch_commands()
        results = []
        for sector in (5, 40, 71):
            await env.quiesce()
            await env.wait_nand_idle()
            await env.regs.master.wait()
            for _ in range(50):
                await RisingEdge(env.tb.clk)
            fetches_before = len(env.host.fetch_log)
            env.scoreboard.first_commands.clear()
            command = await env.read([env.build.lba(*target, sector)], ring=False, wait=False)
            sq = env.host.sqs[1]
            start, address_cycle, data_cycle = await env.regs.raw_write(REG_DOORBELL + 8, sq.tail)
            doorbell = max(address_cycle, data_cycle)
            await command.done.wait()
            env.expect_status(command, ST_SUCCESS)
            fetches = [entry for entry in env.host.fetch_log[fetches_before:] if entry[1] == 1]
            if len(fetches) != 1:
                env.fail(f"expected one SQE fetch for the read, saw {len(fetches)}")
            burst = fetches[0][4]
            fetch_cycles = burst.last_cycle - burst.accept_cycle
            commands = [entry for entry in env.scoreboard.first_commands
                        if entry[1] == target[0] and entry[2] == target[1] and entry[3] == NAND_READ_1
                        and entry[0] > doorbell]
            if not commands:
                env.fail("no page read command reached the die")
            latency = commands[0][0] - doorbell - fetch_cycles
            env.log.info("sector %d: doorbell to read command %d cycles, SQE fetch %d cycles, latency %d",
                         sector, commands[0][0] - doorbell, fetch_cycles, latency)
            results.append(latency)
        env.log.info("read latency excluding the SQE fetch: %s cycles (limit %d)", results, LATENCY_LIMIT)
        if max(results) > LATENCY_LIMIT:
            env.fail(f"doorbell to first NAND command took {max(results)} cycles without the SQE fetch, "
                     f"the limit is {LATENCY_LIMIT}")
        await env.finish()


@pyuvm.test()
class ReadThroughput(SmTest):
    watchdog_cycles = 2_500_000
    timing = DieTiming(read=60, program=300, erase=500, feature=8)

    async def body(self):
        env = self.env
        build = env.build
        rng = env.rng
        units = [(channel, lun) for channel in range(build.channels) for lun in range(build.dies)]
        wordlines = 4
        suite_media(env)
        pairs = min(8, build.io_queues)
        await env.start(pairs=pairs, queue_size=64)

        # STEADY-STATE SETTINGS
        # The scan ran with a short array time to keep it quick; the
        # measured reads use the target array time and pacing.
        env.nand.set_timing(read=ARRAY_READ_CYCLES)
        env.nand.set_pacing("onfi800")
        await env.regs.write(REG_POLL_DELAY_READ, ARRAY_READ_CYCLES)
        await env.regs.write(REG_POLL_INTERVAL, 32)
        env.host_axi.set_latency(read=(150, 250), write=(40, 80))
        env.host_axi.reorder = True

        tracker = InFlight(build)
        env.host.listeners.append(tracker)
        stop = False
        submitted = 0

        async def feeder(qid):
            nonlocal submitted
            while not stop:
                depth = min(tracker.units.get(unit, 0) for unit in units)
                if depth >= DEPTH_PER_UNIT:
                    tracker.retired.clear()
                    await tracker.retired.wait()
                    continue
                channel, lun = rng.choice([unit for unit in units if tracker.units.get(unit, 0) == depth])
                sector = rng.randrange(wordlines * SECTORS_PER_WORDLINE)
                await env.read([build.lba(channel, lun, 200, sector)], sqid=qid, wait=False)
                submitted += 1

        feeders = [cocotb.start_soon(feeder(qid)) for qid in range(1, pairs + 1)]

        # WARM-UP, THEN THE WINDOW
        await Timer(3 * ARRAY_READ_CYCLES * 8 * CLOCK_PERIOD_PS, unit="ps")
        first = []
        for channel in range(build.channels):
            first.append((await env.regs.read(REG_CHAN_BUSY + 4 * channel), cycle_now()))
        await Timer(WINDOW_CYCLES * CLOCK_PERIOD_PS, unit="ps")
        last = []
        for channel in range(build.channels):
            last.append((await env.regs.read(REG_CHAN_BUSY + 4 * channel), cycle_now()))
        stop = True
        for task in feeders:
            task.cancel()

        worst = None
        for channel in range(build.channels):
            busy = (last[channel][0] - first[channel][0]) & 0xFFFFFFFF
            window = last[channel][1] - first[channel][1]
            share = busy / window
            env.log.info("channel %d: %d busy cycles of %d, %.1f%%", channel, busy, window, 100 * share)
            worst = share if worst is None else min(worst, share)
        env.log.info("%d reads submitted, lowest channel busy share %.1f%% (target %.0f%%)", submitted,
                     100 * worst, 100 * BUSY_TARGET)
        if worst < BUSY_TARGET:
            env.fail(f"a channel was busy {100 * worst:.1f}% of the window, the target is {100 * BUSY_TARGET:.0f}%")
        await env.finish()
