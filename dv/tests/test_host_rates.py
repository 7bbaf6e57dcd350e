import pyuvm

from tb.config import HOST_PAGE, SECTORS_PER_WORDLINE, ST_SUCCESS
from tb.env import SmTest

WL = SECTORS_PER_WORDLINE
RUNS = 5
GEN4_X4_BYTES_PER_CYCLE = 13.7
BUS_BYTES_PER_CYCLE = 16 * 16 / 17    # one idle cycle between 256-byte bursts
SHORT_LATENCY = 40
# The first beat comes this long after the address, so that the last beat of
# a 256-byte read comes 575 cycles (1 us) after it.
MICROSECOND_LATENCY = 560


class HostReads:
    """Host memory reads that ended, by kind: PRP list, data, other."""

    def __init__(self, env):
        self.env = env
        self.ranges = {}
        self.reads = []
        env.host_axi.r_last_observers.append(self._returned)

    def watch(self, name, spans):
        self.ranges[name] = spans

    def kind(self, burst):
        for name, spans in self.ranges.items():
            if any(start <= burst.address < end for start, end in spans):
                return name
        return "other"

    def _returned(self, burst, cycle):
        self.reads.append((self.kind(burst), burst.accept_cycle, cycle, burst.beats))

    def of(self, name):
        return [read for read in self.reads if read[0] == name]

    def detach(self):
        self.env.host_axi.r_last_observers.remove(self._returned)


def spread(env, chunk, runs, first=0):
    """One word line on each of `runs` units, from unit `first` on."""
    build = env.build
    units = [(channel, lun) for lun in range(build.dies) for channel in range(build.channels)]
    lbas = []
    for channel, lun in units[first:first + runs]:
        lbas += env.lbas(channel, lun, chunk, 0, WL)
    return lbas


class HostRateTest(SmTest):
    async def write_rate(self, latency, chunk, first):
        """Bytes a cycle of one write's data, first data beat to last, with every read answered after `latency`."""
        env = self.env
        env.host_axi.set_backpressure()
        env.host_axi.set_latency(read=(latency, latency), write=(8, 8))
        lbas = spread(env, chunk, RUNS, first)
        reads = HostReads(env)
        command = await env.write(lbas, env.payload(len(lbas)), ring=False, wait=False)
        if len(command.data.list_pages) != 1:
            env.fail("test setup: the data should need one PRP list page")
        reads.watch("list", [(page, page + HOST_PAGE) for page in command.data.list_pages])
        reads.watch("data", [(address, address + length) for address, length in command.data.segments])
        await env.host.ring(1)
        await command.done.wait()
        reads.detach()
        env.host_axi.set_latency(read=(4, 4), write=(2, 2))
        env.expect_status(command, ST_SUCCESS)

        data = reads.of("data")
        if not reads.of("list") or not data:
            env.fail(f"latency {latency}: {len(reads.of('list'))} PRP list reads and {len(data)} data reads")
        first_beat = min(end - beats + 1 for _, _, end, beats in data)
        last_beat = max(end for _, _, end, _ in data)
        moved = 16 * sum(beats for *_, beats in data)
        if moved != len(lbas) * 4096:
            env.fail(f"latency {latency}: {moved} bytes of data read for {len(lbas)} entries")
        rate = moved / (last_beat - first_beat + 1)
        env.log.info("read latency %d: %d bytes of write data in %d cycles, %.2f bytes a cycle", latency, moved,
                     last_beat - first_beat + 1, rate)
        return rate


@pyuvm.test()
class PrpListWriteRate(HostRateTest):
    """With a short host latency the data bus sets the rate of write data behind a PRP list."""

    async def body(self):
        env = self.env
        await env.start(pairs=1)
        rate = await self.write_rate(SHORT_LATENCY, 36, 0)
        if rate < BUS_BYTES_PER_CYCLE:
            env.fail(f"write data behind a PRP list moved at {rate:.2f} bytes a cycle with a read latency of "
                     f"{SHORT_LATENCY} cycles, below {BUS_BYTES_PER_CYCLE:.2f}")
        await env.finish()


@pyuvm.test()
class PrpListMicrosecondRate(HostRateTest):
    """With 1 us of host latency, 32 reads in flight carry write data at the Gen4 x4 rate."""

    async def body(self):
        env = self.env
        await env.start(pairs=1)
        rate = await self.write_rate(MICROSECOND_LATENCY, 37, RUNS)
        if rate < GEN4_X4_BYTES_PER_CYCLE:
            env.fail(f"write data behind a PRP list moved at {rate:.2f} bytes a cycle with 1 us of read latency, "
                     f"below the Gen4 x4 rate of {GEN4_X4_BYTES_PER_CYCLE}")
        await env.finish()
