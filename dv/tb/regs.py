import logging
import warnings

from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from cocotbext.axi.constants import AxiResp

from . import coverage
from .config import REG_CC
from .ticker import cycle_now


class RegisterAgent:
    """Register port driver on the AXI4-Lite slave."""

    def __init__(self, tb, fail):
        self.tb = tb
        self.fail = fail
        logging.getLogger(f"cocotb.{tb._name}.s_axil").setLevel(logging.WARNING)
        warnings.filterwarnings("ignore", category=DeprecationWarning, module=r"cocotbext\.axi.*")
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(tb, "s_axil"), tb.clk)
        self.log = []
        self.traffic = None        # tells whether I/O commands are outstanding

    async def read(self, address):
        response = await self.master.read(address, 4)
        if response.resp != AxiResp.OKAY:
            self.fail(f"register read at 0x{address:04x} answered {response.resp}")
        return int.from_bytes(response.data, "little")

    async def write(self, address, value):
        if address == REG_CC and self.traffic is not None and self.traffic():
            shutdown = (value >> 14) & 3
            if shutdown:
                coverage.sample_reset("shutdown_normal" if shutdown == 1 else "shutdown_abrupt")
            elif not value & 1:
                coverage.sample_reset("cc_en")
        response = await self.master.write(address, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        if response.resp != AxiResp.OKAY:
            self.fail(f"register write at 0x{address:04x} answered {response.resp}")
        self.log.append((cycle_now(), address, value))

    async def write_bytes(self, address, data):
        response = await self.master.write(address, bytes(data))
        if response.resp != AxiResp.OKAY:
            self.fail(f"partial register write at 0x{address:04x} answered {response.resp}")

    async def read64(self, address):
        low = await self.read(address)
        high = await self.read(address + 4)
        return low | (high << 32)

    async def write64(self, address, value):
        await self.write(address, value & 0xFFFFFFFF)
        await self.write(address + 4, value >> 32)

    async def forget_raw(self):
        # The master's response channels record every handshake on the port,
        # so the answer to a raw access must not reach its next read or write.
        await RisingEdge(self.tb.clk)
        self.master.read_if.r_channel.clear()
        self.master.write_if.b_channel.clear()

    # RAW ACCESSES
    # These drive the port directly, for accesses that must start in a
    # given cycle. The master above must be idle while they run.
    async def raw_write(self, address, value, limit=1000):
        tb = self.tb
        tb.s_axil_awaddr.value = address
        tb.s_axil_awvalid.value = 1
        tb.s_axil_wdata.value = value
        tb.s_axil_wstrb.value = 0xF
        tb.s_axil_wvalid.value = 1
        tb.s_axil_bready.value = 1
        start = cycle_now()
        address_done = data_done = None
        response = None
        for _ in range(limit):
            await RisingEdge(tb.clk)
            cycle = cycle_now() - 1
            if address_done is None and tb.s_axil_awready.value == 1:
                address_done = cycle
                tb.s_axil_awvalid.value = 0
            if data_done is None and tb.s_axil_wready.value == 1:
                data_done = cycle
                tb.s_axil_wvalid.value = 0
            if tb.s_axil_bvalid.value == 1:
                response = int(tb.s_axil_bresp.value)
                break
        tb.s_axil_bready.value = 0
        tb.s_axil_awvalid.value = 0
        tb.s_axil_wvalid.value = 0
        await self.forget_raw()
        if response is None:
            self.fail(f"raw register write at 0x{address:04x} got no response in {limit} cycles")
        if response != 0:
            self.fail(f"raw register write at 0x{address:04x} answered {response}")
        return start, address_done, data_done

    async def raw_read(self, address, limit=1000):
        tb = self.tb
        tb.s_axil_araddr.value = address
        tb.s_axil_arvalid.value = 1
        tb.s_axil_rready.value = 1
        start = cycle_now()
        accepted = None
        data = None
        for _ in range(limit):
            await RisingEdge(tb.clk)
            cycle = cycle_now() - 1
            if accepted is None and tb.s_axil_arready.value == 1:
                accepted = cycle
                tb.s_axil_arvalid.value = 0
            if tb.s_axil_rvalid.value == 1:
                data = int(tb.s_axil_rdata.value)
                if int(tb.s_axil_rresp.value) != 0:
                    self.fail(f"raw register read at 0x{address:04x} answered {int(tb.s_axil_rresp.value)}")
                break
        tb.s_axil_rready.value = 0
        tb.s_axil_arvalid.value = 0
        await self.forget_raw()
        if data is None:
            self.fail(f"raw register read at 0x{address:04x} got no data in {limit} cycles")
        return data, start, accepted
