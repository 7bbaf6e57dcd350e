import random

import cocotb
import pyuvm

from tb.config import CHUNK_OFFLINE, SECTORS_PER_WORDLINE, ST_WRITE_FAULT, status_name
from tb.env import SmTest
from tb.ticker import cycle_now

WL = SECTORS_PER_WORDLINE
IMAGE_CHUNK = 140
IMAGE_WORDLINES = 4
WRITES_PER_UNIT = 1
READS_PER_UNIT = 8
READ_ENTRIES = 2
DEPTH_PER_UNIT = 3
LOSS_LIMIT = 0.05


class UnitLoad:
    """A fixed job of writes and reads on one unit, and how long it took."""

    def __init__(self, env, channel, lun, chunk, qid, seed):
        self.env = env
        self.channel = channel
        self.lun = lun
        self.chunk = chunk
        self.qid = qid
        self.rng = random.Random(f"{seed}-{channel}-{lun}")
        self.sectors = 0
        self.commands = []
        self.start = None
        self.end = None

    @property
    def cycles(self):
        return self.end - self.start

    @property
    def throughput(self):
        return self.sectors / self.cycles

    async def run(self):
        env = self.env
        build = env.build
        jobs = ["read"] * READS_PER_UNIT + ["write"] * (WRITES_PER_UNIT - 1)
        self.rng.shuffle(jobs)
        jobs.insert(0, "write")
        self.start = cycle_now()
        outstanding = []
        for job in jobs:
            while len(outstanding) >= DEPTH_PER_UNIT:
                await outstanding.pop(0).done.wait()
            if job == "write":
                chunk = env.model.chunk(env.index(self.channel, self.lun, self.chunk))
                if chunk.state == CHUNK_OFFLINE:
                    self.chunk += 1
                    chunk = env.model.chunk(env.index(self.channel, self.lun, self.chunk))
                command = await env.write(env.lbas(self.channel, self.lun, self.chunk, chunk.rp, WL),
                                          env.payload(WL, "load"), sqid=self.qid, wait=False)
            else:
                sectors = self.rng.sample(range(IMAGE_WORDLINES * WL), READ_ENTRIES)
                command = await env.read([build.lba(self.channel, self.lun, IMAGE_CHUNK, sector)
                                          for sector in sectors], sqid=self.qid, wait=False)
            outstanding.append(command)
            self.commands.append(command)
        for command in outstanding:
            await command.done.wait()
        self.end = max(command.complete_cycle for command in self.commands)
        for command in self.commands:
            mask = (1 << command.entries) - 1
            self.sectors += bin(~command.completion.bitmap & mask).count("1")


@pyuvm.test()
class ProgramFailureUnderLoad(SmTest):
    watchdog_cycles = 3_000_000

    async def phase(self, chunk, failing=None):
        env = self.env
        build = env.build
        queues = min(8, build.io_queues)
        loads = []
        for lun in range(build.dies):
            for channel in range(build.channels):
                qid = 1 + (channel * build.dies + lun) % queues
                loads.append(UnitLoad(env, channel, lun, chunk, qid, env.seed))
        if failing is not None:
            die = env.nand.die(*failing)
            die.program_failures.add((chunk // 2, chunk % 2, 0))
        tasks = [cocotb.start_soon(load.run()) for load in loads]
        for task in tasks:
            await task
        await env.quiesce()
        return {(load.channel, load.lun): load for load in loads}

    async def body(self):
        env = self.env
        build = env.build
        env.preload([(channel, lun, IMAGE_CHUNK, IMAGE_WORDLINES)
                     for channel in range(build.channels) for lun in range(build.dies)])
        await env.start(pairs=min(8, build.io_queues))
        failing = (3 % build.channels, 1 % build.dies)

        # THE SAME JOBS, WITHOUT AND WITH ONE PROGRAM FAILURE
        start = cycle_now()
        baseline = await self.phase(300)
        env.log.info("phase without the failure took %d cycles", cycle_now() - start)
        start = cycle_now()
        loaded = await self.phase(310, failing)
        env.log.info("phase with the failure took %d cycles", cycle_now() - start)

        first = loaded[failing].commands[0]
        if first.completion.status != ST_WRITE_FAULT:
            env.fail(f"{first} on unit {failing[0]}.{failing[1]} ended with {status_name(first.completion.status)}, "
                     f"so the program failure was not injected")
        worst = None
        for unit, load in sorted(loaded.items()):
            if unit == failing:
                continue
            reference = baseline[unit]
            if load.sectors != reference.sectors:
                env.fail(f"unit {unit[0]}.{unit[1]} moved {load.sectors} sectors with the failure elsewhere and "
                         f"{reference.sectors} without it")
            loss = 1.0 - load.throughput / reference.throughput
            env.log.info("unit %d.%d: %d sectors in %d cycles without the failure, %d in %d with it, loss %.1f%%",
                         *unit, reference.sectors, reference.cycles, load.sectors, load.cycles, 100 * loss)
            if worst is None or loss > worst[0]:
                worst = (loss, unit)
        loss, unit = worst
        env.log.info("largest throughput loss of a unit beside the failing one: %.1f%% on unit %d.%d (limit %.0f%%)",
                     100 * loss, *unit, 100 * LOSS_LIMIT)
        if loss >= LOSS_LIMIT:
            env.fail(f"unit {unit[0]}.{unit[1]} lost {100 * loss:.1f}% of its throughput to a program failure on "
                     f"unit {failing[0]}.{failing[1]}, the limit is {100 * LOSS_LIMIT:.0f}%")
        await env.finish(reusable=False)
