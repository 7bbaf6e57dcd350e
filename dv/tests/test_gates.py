import pyuvm
from cocotb.triggers import RisingEdge

from tb.config import SECTORS_PER_WORDLINE, ST_SUCCESS
from tb.env import SmTest

WL = SECTORS_PER_WORDLINE
SAFE_WORDLINES = 4

# Outputs that must be known from the first cycle after reset, whatever the
# registers held before it.
CONTROL_OUTPUTS = ("s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
                   "m_host_awvalid", "m_host_wvalid", "m_host_bready", "m_host_arvalid", "m_host_rready",
                   "m_dram_awvalid", "m_dram_wvalid", "m_dram_bready", "m_dram_arvalid", "m_dram_rready",
                   "nand_ce_n", "nand_cle", "nand_ale", "nand_we_n", "nand_re_n", "nand_dq_oe")


@pyuvm.test()
class ResetFromUnknown(SmTest):
    """The simulation starts with every register unknown."""

    fresh = True

    async def body(self):
        env = self.env
        tb = env.tb
        await env.reset()
        for _ in range(100):
            await RisingEdge(tb.clk)
            for name in CONTROL_OUTPUTS:
                value = getattr(tb, name).value
                if not value.is_resolvable:
                    env.fail(f"{name} is {value} after reset")


@pyuvm.test()
class WriteAndReadEveryChannel(SmTest):
    fresh = True

    async def body(self):
        env = self.env
        build = env.build
        await env.start(pairs=2)
        targets = [(channel, 0, 10 + channel) for channel in range(build.channels)]

        # FOUR WORD LINES PER CHANNEL
        # The first word line is safe once three more stand above it, so its
        # read comes from the die and the last one's from the write buffer.
        writes = []
        for number, target in enumerate(targets):
            lbas = env.lbas(*target, 0, SAFE_WORDLINES * WL)
            writes.append(await env.write(lbas, env.payload(len(lbas), "gates"), sqid=1 + number % 2, wait=False))
        await env.host.wait_all(writes)
        for command in writes:
            env.expect_status(command, ST_SUCCESS)

        # READ BACK FROM THE DIE AND FROM THE BUFFER
        for target in targets:
            for wordline, source in ((0, "nand"), (SAFE_WORDLINES - 1, "buffer")):
                command = await env.read(env.lbas(*target, wordline * WL, WL), sqid=1)
                env.expect_status(command, ST_SUCCESS)
                sources = {entry.source for entry in command.expect.entries}
                if sources != {source}:
                    env.fail(f"test setup: {command} reads from {sorted(map(str, sources))}, expected {source}")
        await env.check_chunks([env.index(*target) for target in targets])
        await env.finish()
