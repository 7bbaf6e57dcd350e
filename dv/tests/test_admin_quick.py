import pyuvm
from cocotb.triggers import Timer

from tb.config import (CLOCK_PERIOD_PS, OPC_ABORT, OPC_AER, OPC_GET_FEATURES, OPC_GET_LOG, OPC_SET_FEATURES,
                       ST_ABORT_SQ_DELETED, ST_FEATURE_NOT_SAVEABLE, ST_INVALID_FIELD, ST_SUCCESS, status_name)
from tb.env import SmTest
from tb.nvme import CANARY

FID_COALESCING = 0x08
FID_VECTOR_CONFIG = 0x09
FID_EVENT_CONFIG = 0x0B
ST_AER_LIMIT = 0x105
ST_INVALID_LOG_PAGE = 0x109
LOG_SIZES = {0x01: 1024, 0x02: 512, 0xD0: 2080}
AER_LIMIT = 4


class AdminQuickTest(SmTest):
    watchdog_cycles = 1_500_000

    async def get_feature(self, fid, select=0, value=0):
        return await self.env.host.admin(OPC_GET_FEATURES, {10: fid | (select << 8), 11: value})

    async def expect_feature(self, fid, expected, select=0, value=0):
        command = await self.get_feature(fid, select, value)
        self.env.expect_status(command, ST_SUCCESS)
        if command.completion.dw0 != expected:
            self.env.fail(f"Get Features FID 0x{fid:02x} SEL {select} dword 11 0x{value:x}: "
                          f"DW0 0x{command.completion.dw0:08x}, expected 0x{expected:08x}")

    async def expect_set(self, fid, value, status=ST_SUCCESS, save=False):
        command = await self.env.host.admin(OPC_SET_FEATURES, {10: fid | (int(save) << 31), 11: value})
        self.env.expect_status(command, status)
        if status == ST_SUCCESS and command.completion.dw0 != 0:
            self.env.fail(f"Set Features FID 0x{fid:02x} returned DW0 0x{command.completion.dw0:x}, expected 0")

    async def expect_defaults(self):
        vectors = self.env.build.queues
        await self.expect_feature(FID_COALESCING, 0)
        await self.expect_feature(FID_EVENT_CONFIG, 0)
        await self.expect_feature(FID_VECTOR_CONFIG, 1 << 16, value=0)
        for vector in (1, vectors - 1):
            await self.expect_feature(FID_VECTOR_CONFIG, vector, value=vector)


@pyuvm.test()
class FeaturesCoalescingVectorEvents(AdminQuickTest):
    async def body(self):
        env = self.env
        vectors = env.build.queues
        await env.start(pairs=1)
        await self.expect_defaults()

        # INTERRUPT COALESCING
        await self.expect_set(FID_COALESCING, 0xFFFF_0A07)
        await self.expect_feature(FID_COALESCING, 0x0A07)
        await self.expect_feature(FID_COALESCING, 0, select=1)
        await self.expect_feature(FID_COALESCING, 0, select=2)
        await self.expect_feature(FID_COALESCING, 0x4, select=3)
        await self.expect_set(FID_COALESCING, 0x0000_0000)
        await self.expect_feature(FID_COALESCING, 0)

        # INTERRUPT VECTOR CONFIGURATION
        last = vectors - 1
        await self.expect_set(FID_VECTOR_CONFIG, (1 << 16) | last)
        await self.expect_feature(FID_VECTOR_CONFIG, (1 << 16) | last, value=last)
        await self.expect_feature(FID_VECTOR_CONFIG, last, select=1, value=last)
        await self.expect_feature(FID_VECTOR_CONFIG, 0x4, select=3, value=last)
        if last != 1:
            await self.expect_feature(FID_VECTOR_CONFIG, 1, value=1)
        await self.expect_set(FID_VECTOR_CONFIG, 0)
        await self.expect_feature(FID_VECTOR_CONFIG, 1 << 16, value=0)
        await self.expect_feature(FID_VECTOR_CONFIG, 1 << 16, select=2, value=0)
        await self.expect_set(FID_VECTOR_CONFIG, last)
        await self.expect_feature(FID_VECTOR_CONFIG, last, value=last)
        for vector in (vectors, 0xFFFF):
            await self.expect_set(FID_VECTOR_CONFIG, (1 << 16) | vector, status=ST_INVALID_FIELD)
            command = await self.get_feature(FID_VECTOR_CONFIG, value=vector)
            env.expect_status(command, ST_INVALID_FIELD)

        # ASYNCHRONOUS EVENT CONFIGURATION
        await self.expect_set(FID_EVENT_CONFIG, 0xFFFF_FF04)
        await self.expect_feature(FID_EVENT_CONFIG, 0x04)
        await self.expect_feature(FID_EVENT_CONFIG, 0, select=1)
        await self.expect_feature(FID_EVENT_CONFIG, 0x4, select=3)

        # SAVE AND SELECT
        for fid in (FID_COALESCING, FID_VECTOR_CONFIG, FID_EVENT_CONFIG):
            await self.expect_set(fid, 1, status=ST_FEATURE_NOT_SAVEABLE, save=True)
            command = await self.get_feature(fid, select=4, value=1)
            env.expect_status(command, ST_INVALID_FIELD)
        await self.expect_feature(FID_EVENT_CONFIG, 0x04)

        # DEFAULTS AFTER A DISABLE
        await self.expect_set(FID_COALESCING, 0x0101)
        await self.expect_set(FID_VECTOR_CONFIG, (1 << 16) | 1)
        await env.resume(pairs=1)
        await self.expect_defaults()
        await env.finish()


@pyuvm.test()
class AbortOutsideIoQueues(AdminQuickTest):
    async def body(self):
        env = self.env
        await env.start(pairs=1)
        for sqid in (0, env.build.io_queues + 1, 0xFFFF):
            for cid in (0, 0x1234):
                command = await env.host.admin(OPC_ABORT, {10: sqid | (cid << 16)})
                env.expect_status(command, ST_SUCCESS)
                if command.completion.dw0 != 1:
                    env.fail(f"Abort of SQ {sqid} CID 0x{cid:x}: DW0 0x{command.completion.dw0:x}, "
                             "expected 1 (not aborted)")
        await env.finish()


@pyuvm.test()
class AbortUnknownCommand(AdminQuickTest):
    watchdog_cycles = 400_000

    async def body(self):
        env = self.env
        await env.start(pairs=1)
        for sqid, cid in ((1, 0xBEEF), (env.build.io_queues, 7)):
            command = await env.host.admin(OPC_ABORT, {10: sqid | (cid << 16)})
            env.expect_status(command, ST_SUCCESS)
            if command.completion.dw0 != 1:
                env.fail(f"Abort of SQ {sqid} CID 0x{cid:x} that is not outstanding: "
                         f"DW0 0x{command.completion.dw0:x}, expected 1")
        await env.finish()


@pyuvm.test()
class EventRequestLimitAndDisable(AdminQuickTest):
    async def body(self):
        env = self.env
        host = env.host
        await env.start(pairs=1)

        # FOUR PARKED, THE FIFTH REFUSED
        parked = [await host.admin(OPC_AER, {}, wait=False) for _ in range(AER_LIMIT)]
        await Timer(2000 * CLOCK_PERIOD_PS, unit="ps")
        await self.expect_feature(FID_EVENT_CONFIG, 0)
        refused = await host.admin(OPC_AER, {})
        env.expect_status(refused, ST_AER_LIMIT)
        await self.expect_feature(FID_COALESCING, 0)
        early = [command for command in parked if command.completion is not None]
        if early:
            env.fail(f"{early[0]} completed with {status_name(early[0].status)} with no event raised")

        # A DISABLE COMPLETES THEM
        await host.disable()
        for command in parked:
            if command.completion is None:
                env.fail(f"{command} still waits after CSTS.RDY fell")
            env.expect_status(command, ST_ABORT_SQ_DELETED)
        await env.resume(pairs=1)

        # THE LIMIT COUNTS AGAIN FROM ZERO
        parked = [await host.admin(OPC_AER, {}, wait=False) for _ in range(AER_LIMIT)]
        await Timer(2000 * CLOCK_PERIOD_PS, unit="ps")
        refused = await host.admin(OPC_AER, {})
        env.expect_status(refused, ST_AER_LIMIT)
        await host.disable()
        for command in parked:
            if command.completion is None:
                env.fail(f"{command} still waits after CSTS.RDY fell")
            env.expect_status(command, ST_ABORT_SQ_DELETED)
        await env.resume(pairs=1)
        await env.finish()


@pyuvm.test()
class LogPageFieldChecks(AdminQuickTest):
    async def body(self):
        env = self.env
        await env.start(pairs=1)
        cases = []
        for lid, size in LOG_SIZES.items():
            cases += [(lid, 2, 4, ST_INVALID_FIELD, "an offset not a multiple of 4"),
                      (lid, size, 4, ST_INVALID_FIELD, "an offset at the end of the log"),
                      (lid, 1 << 32, 4, ST_INVALID_FIELD, "an offset above 4 GiB"),
                      (lid, 0, 4100, ST_INVALID_FIELD, "a length above 4 KiB")]
        for lid in (0x00, 0x03, 0x04, 0x05, 0x80, 0xC0, 0xCB, 0xD1, 0xFF):
            cases.append((lid, 0, 64, ST_INVALID_LOG_PAGE, "an unsupported LID"))
        for lid, offset, length, status, what in cases:
            dwords = length // 4 - 1
            command = await env.host.admin(OPC_GET_LOG, {10: lid | (dwords << 16), 11: dwords >> 16,
                                                         12: offset & 0xFFFFFFFF, 13: offset >> 32},
                                           nsid=1, data_length=4096)
            if command.status != status:
                env.fail(f"Get Log Page 0x{lid:02x} with {what}: {status_name(command.status)}, "
                         f"expected {status_name(status)}")
            if any(byte != CANARY for byte in command.data.read()):
                env.fail(f"Get Log Page 0x{lid:02x} with {what} wrote host memory")
        await env.finish()


@pyuvm.test()
class LogPageRealignment(AdminQuickTest):
    """Unsafe disables give the SMART page a known nonzero field to read at every dword alignment."""

    fresh = True
    disables = 3
    unsafe_offset = 144

    async def body(self):
        env = self.env
        await env.start(pairs=1)
        for _ in range(self.disables):
            await env.host.disable()
            await env.bring_up(pairs=1, scan=False)
        page = bytearray(LOG_SIZES[0x02])
        page[self.unsafe_offset:self.unsafe_offset + 16] = self.disables.to_bytes(16, "little")

        cases = [(0, 512), (0, 4), (140, 8), (144, 4), (136, 12), (132, 20), (148, 4), (128, 36), (100, 60),
                 (140, 4), (508, 4), (508, 16), (4, 4092), (144, 4096), (12, 4096)]
        for offset, length in cases:
            dwords = length // 4 - 1
            command = await env.host.admin(OPC_GET_LOG, {10: 0x02 | (1 << 15) | (dwords << 16), 11: dwords >> 16,
                                                         12: offset, 13: 0}, nsid=1, data_length=4096 + 64)
            env.expect_status(command, ST_SUCCESS)
            data = command.data.read()
            expected = bytes(page[offset:offset + length]).ljust(length, b"\0")
            if data[:length] != expected:
                first = next(i for i in range(length) if data[i] != expected[i])
                env.fail(f"SMART page at {offset} for {length} bytes: byte {offset + first} reads "
                         f"0x{data[first]:02x}, expected 0x{expected[first]:02x}")
            if any(byte != CANARY for byte in data[length:]):
                env.fail(f"SMART page at {offset} for {length} bytes wrote host memory past its last dword")
        await env.finish()
