import struct

import cocotb
import pyuvm
from cocotb.triggers import Timer

from tb.config import (CLOCK_PERIOD_PS, LID_CHUNK_INFO, OPC_IDENTIFY, REG_CC, REG_CSTS, REG_DOORBELL,
                       SECTORS_PER_WORDLINE, ST_FEATURE_NOT_SAVEABLE, ST_INVALID_FIELD, ST_INVALID_NS,
                       ST_LBA_OUT_OF_RANGE, ST_SUCCESS, ST_UNWRITTEN, status_name)
from tb.env import SmTest
from tb.logs import (FID_COALESCING, FID_EVENT_CONFIG, FID_VECTOR_CONFIG, LID_ERROR, LID_NOTE, LID_SMART,
                     LOG_LENGTH_MAX, PAGE_BYTES, ST_INVALID_LOG_PAGE, LogAgent)
from tb.ticker import cycle_now

WL = SECTORS_PER_WORDLINE
LOG_LIDS = (LID_ERROR, LID_SMART, LID_NOTE)
SETTLE = 400             # counters may lag a completion by a few cycles


async def cycles(count):
    if count > 0:
        await Timer(count * CLOCK_PERIOD_PS, unit="ps")


class LogTest(SmTest):
    watchdog_cycles = 1_200_000

    def build_phase(self):
        super().build_phase()
        self.agent = None

    def attach(self):
        self.agent = LogAgent(self.env)
        return self.agent, self.agent.logs

    def expect(self, command, status, bitmap=None):
        self.env.expect_status(command, status)
        if bitmap is not None and command.completion.bitmap != bitmap:
            self.env.fail(f"{command}: bitmap 0x{command.completion.bitmap:016x}, expected 0x{bitmap:016x}")

    async def check_pages(self, rae=1):
        await cycles(SETTLE)
        for lid in LOG_LIDS:
            await self.agent.check_log(lid, rae=rae)

    async def traffic(self, target, sqid, stop):
        """Writes and reads that succeed, on one chunk, until stop is set."""
        env = self.env
        commands = []
        while not stop["now"]:
            chunk = env.model.chunk(env.index(*target))
            if chunk.rp + WL > 30 * WL:
                break
            commands.append(await env.write(env.lbas(*target, chunk.rp, WL), env.payload(WL, "traffic"),
                                            sqid=sqid, wait=False))
            if chunk.wp:
                commands.append(await env.read(env.lbas(*target, max(0, chunk.wp - 5), 5), sqid=sqid, wait=False))
            await env.host.wait_all(commands[-2:])
        for command in commands:
            if command.completion.status != ST_SUCCESS:
                env.fail(f"traffic {command} failed with {status_name(command.completion.status)}")
        return commands

    async def shut_down(self, mode):
        """CC.SHN with no command outstanding, until SHST reads complete."""
        env = self.env
        control = await env.regs.read(REG_CC)
        if mode == 1:
            env.model.shutdown_padding()
        else:
            self.agent.logs.abrupt_shutdown()
        await env.regs.write(REG_CC, (control & ~(3 << 14)) | (mode << 14))
        start = cycle_now()
        while (await env.regs.read(REG_CSTS)) >> 2 & 3 != 2:
            if cycle_now() - start > 400_000:
                env.fail(f"CSTS.SHST never read complete after CC.SHN = {mode}")
            await cycles(200)


@pyuvm.test()
class IdentifyAndFeatures(LogTest):
    """Identify fields of the logs and events, and the features behind them."""

    async def body(self):
        env = self.env
        agent, logs = self.attach()
        await env.start(pairs=2)

        # IDENTIFY CONTROLLER
        command, data = await env.host.identify(1)
        self.expect(command, ST_SUCCESS)
        fields = {"OAES": (struct.unpack_from("<I", data, 92)[0], 0), "ACL": (data[258], 0), "AERL": (data[259], 3),
                  "LPA": (data[261], 0x04), "ELPE": (data[262], 15)}
        for name, (seen, expected) in fields.items():
            if seen != expected:
                env.fail(f"Identify {name} is 0x{seen:x}, expected 0x{expected:x}")

        # DEFAULTS, SEL 0 TO 3
        vectors = (0, 1, env.build.io_queues)
        for select in range(4):
            for fid in (FID_EVENT_CONFIG, FID_COALESCING):
                await self.expect_feature(fid, select)
            for vector in vectors:
                await self.expect_feature(FID_VECTOR_CONFIG, select, vector)

        # SET AND GET ROUND TRIPS
        settings = ((FID_EVENT_CONFIG, 0xFFFF_FF04), (FID_EVENT_CONFIG, 0xA5), (FID_COALESCING, 0x0307),
                    (FID_COALESCING, 0xFFFF_2A80), (FID_VECTOR_CONFIG, 1 | 1 << 16),
                    (FID_VECTOR_CONFIG, env.build.io_queues | 1 << 16), (FID_VECTOR_CONFIG, 0 | 0 << 16),
                    (FID_VECTOR_CONFIG, 1 | 0 << 16), (FID_VECTOR_CONFIG, 2 | 1 << 16))
        for fid, value in settings:
            self.expect(await agent.set_feature(fid, value), ST_SUCCESS)
            vector = value & 0xFFFF if fid == FID_VECTOR_CONFIG else 0
            for select in range(4):
                await self.expect_feature(fid, select, vector)

        # SEL 4 TO 7 ARE RESERVED
        for select in range(4, 8):
            for fid, cdw11 in ((FID_EVENT_CONFIG, 0), (FID_COALESCING, 0), (FID_VECTOR_CONFIG, 1)):
                self.expect(await agent.get_feature(fid, select, cdw11), ST_INVALID_FIELD)

        # VECTORS OUT OF RANGE, SAVE NOT SUPPORTED
        last = env.build.io_queues + 1
        for value in (last, last | 1 << 16, 0xFFFF):
            self.expect(await agent.set_feature(FID_VECTOR_CONFIG, value), ST_INVALID_FIELD)
            self.expect(await agent.get_feature(FID_VECTOR_CONFIG, 0, value & 0xFFFF), ST_INVALID_FIELD)
        for fid, value in ((FID_EVENT_CONFIG, 0x4), (FID_COALESCING, 0x101), (FID_VECTOR_CONFIG, 1)):
            self.expect(await agent.set_feature(fid, value, save=True), ST_FEATURE_NOT_SAVEABLE)
        for fid in (FID_EVENT_CONFIG, FID_COALESCING):
            await self.expect_feature(fid, 0)
        await self.expect_feature(FID_VECTOR_CONFIG, 0, 1)

        # DEFAULTS AGAIN AFTER CC.EN IS CLEARED
        await env.host.disable()
        await env.bring_up(pairs=2, scan=False)
        for fid in (FID_EVENT_CONFIG, FID_COALESCING):
            await self.expect_feature(fid, 0)
        for vector in vectors + (2,):
            await self.expect_feature(FID_VECTOR_CONFIG, 0, vector)
        await self.check_pages()
        await env.finish()

    async def expect_feature(self, fid, select, vector=0):
        command = await self.agent.get_feature(fid, select, vector)
        expected = self.agent.logs.feature_value(fid, select, vector)
        if command.completion.status != ST_SUCCESS or command.completion.dw0 != expected:
            self.env.fail(f"Get Features 0x{fid:02x} SEL {select}" + (f" vector {vector}" if vector else "")
                          + f": {status_name(command.completion.status)} DW0 0x{command.completion.dw0:x}, "
                          f"expected 0x{expected:x}")


@pyuvm.test()
class ErrorLogEntries(LogTest):
    """Ignored doorbell writes and failed commands each take one error entry, newest first."""

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        agent, logs = self.attach()
        await env.start(pairs=2)
        await self.check_pages()

        # IGNORED DOORBELL WRITES
        missing = 3
        logs.doorbell_error(missing, True)
        await env.regs.write(REG_DOORBELL + 8 * missing, 1)
        await cycles(100)
        logs.doorbell_error(missing + 1, True)
        await env.regs.write(REG_DOORBELL + 8 * (missing + 1) + 4, 0)
        await cycles(100)
        sq = host.sqs[1]
        logs.doorbell_error(1, False)
        await env.regs.write(REG_DOORBELL + 8 * 1, sq.size)
        await cycles(100)
        cq = host.cqs[2]
        logs.doorbell_error(2, False)
        await env.regs.write(REG_DOORBELL + 8 * 2 + 4, (cq.head + 5) % cq.size)
        await cycles(100)
        logs.doorbell_error(1, False)
        await env.regs.write(REG_DOORBELL + 8 * 1, 1 << 10 | sq.tail)
        await cycles(100)
        await env.regs.write(REG_DOORBELL + 8 * 1, 1 << 16 | sq.tail)
        await cycles(100)
        await agent.check_log(LID_ERROR)

        # WRITES THAT ARE IGNORED WITHOUT AN ERROR
        await env.regs.write(REG_DOORBELL + 8 * (build.io_queues + 1), 1)
        await env.regs.write_bytes(REG_DOORBELL + 8 * missing, b"\x01\x00")
        await env.host.disable()
        await env.regs.write(REG_DOORBELL + 8 * missing, 1)
        await env.regs.write(REG_DOORBELL + 8 * 1, sq.size)
        await env.bring_up(pairs=2, scan=False)
        await self.check_pages()

        # FAILED I/O AND ADMIN COMMANDS
        target = (1 % build.channels, 0, 30)
        self.expect(await env.read([build.lba(*target, 0)]), ST_UNWRITTEN, 1)
        self.expect(await env.write([build.lba(*target, 0) | 1 << 40] * WL, env.payload(WL), sqid=2),
                    ST_LBA_OUT_OF_RANGE)
        self.expect(await env.read([build.lba(*target, 0)], nsid=2), ST_INVALID_NS, 1)
        command, _ = await agent.get_log(0x05, 0, 64)
        self.expect(command, ST_INVALID_LOG_PAGE)
        command = await host.admin(OPC_IDENTIFY, {10: 0x55}, data_length=4096)
        self.expect(command, ST_INVALID_FIELD)
        await self.check_pages()
        for offset, length in ((64, 64), (4, 60), (68, 8), (1020, 4), (960, 4096)):
            await agent.check_log(LID_ERROR, offset, length)

        # MORE THAN SIXTEEN: THE OLDEST LEAVE THE PAGE
        for number in range(18):
            if number % 3 == 0:
                logs.doorbell_error(missing, True)
                await env.regs.write(REG_DOORBELL + 8 * missing, number + 1)
            else:
                self.expect(await env.read([build.lba(*target, number)], sqid=1 + number % 2), ST_UNWRITTEN)
        await self.check_pages()

        # ERRORS UNDER TRAFFIC ON THE OTHER QUEUE
        stop = {"now": False}
        worker = cocotb.start_soon(self.traffic((2 % build.channels, 0, 31), 2, stop))
        for number in range(6):
            self.expect(await env.read([build.lba(*target, 100 + number)], sqid=1), ST_UNWRITTEN)
            await agent.check_log(LID_ERROR, 0, 128 + 64 * number)
        stop["now"] = True
        await worker
        await self.check_pages()
        await env.finish()


@pyuvm.test()
class LogPageOffsets(LogTest):
    """Every page at offsets and lengths below, at and above its size, under I/O traffic."""

    async def body(self):
        env = self.env
        build = env.build
        agent, logs = self.attach()
        await env.start(pairs=2)
        stop = {"now": False}
        worker = cocotb.start_soon(self.traffic((3 % build.channels, build.dies - 1, 32), 2, stop))
        self.expect(await env.read([build.lba(0, 0, 33, 0)]), ST_UNWRITTEN, 1)

        # ACCEPTED OFFSETS AND LENGTHS
        for lid in LOG_LIDS:
            size = PAGE_BYTES[lid]
            cases = [(0, size), (0, 4), (4, 8), (12, 20), (20, 44), (36, 500), (size - 4, 4), (size - 4, 64),
                     (size - 12, 24), (0, size + 4), (0, LOG_LENGTH_MAX), (4, LOG_LENGTH_MAX), (size - 4,
                                                                                             LOG_LENGTH_MAX),
                     (size // 2 + 4, 16), (size // 2 + 8, 100)]
            for offset, length in cases:
                await agent.check_log(lid, offset, length)
            for nsid in (1, 0xFFFFFFFF):
                await agent.check_log(lid, 8, 40, nsid=nsid)

        # REFUSED OFFSETS AND LENGTHS
        for lid in LOG_LIDS:
            size = PAGE_BYTES[lid]
            for offset, length, numd in ((2, 16, None), (1, 16, None), (size, 4, None), (size + 4, 16, None),
                                         (1 << 32, 16, None), (0, LOG_LENGTH_MAX + 4, None), (0, 16, 1 << 16),
                                         (0, 16, 0xFFFF_FFFF)):
                await agent.expect_log_status(lid, offset, length, ST_INVALID_FIELD, numd)

        # UNKNOWN LOG PAGES
        for lid in (0x00, 0x03, 0x04, 0x05, 0x80, 0xC0, 0xCB, 0xD1, 0xFF):
            await agent.expect_log_status(lid, 0, 64, ST_INVALID_LOG_PAGE)

        # THE CHUNK INFORMATION LOG KEEPS ITS OWN RULES
        await env.check_chunks([env.index(3 % build.channels, build.dies - 1, 32), env.index(0, 0, 33)])
        for offset, length in ((16, 32), (0, 48), (32, LOG_LENGTH_MAX + 32)):
            command, _ = await env.host.get_log(LID_CHUNK_INFO, offset, length)
            self.expect(command, ST_INVALID_FIELD)
        stop["now"] = True
        await worker
        await self.check_pages()
        await env.finish()
