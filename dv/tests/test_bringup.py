import pyuvm
from cocotb.triggers import RisingEdge, Timer

from tb.config import (CHUNK_OFFLINE, CHUNK_OPEN, CLOCK_PERIOD_PS, FID_ARBITRATION,
                       FID_NUMBER_OF_QUEUES, LID_CHUNK_INFO, OPC_ABORT, OPC_AER, OPC_GET_FEATURES, OPC_IDENTIFY,
                       OPC_SET_FEATURES, REG_ACQ, REG_AQA, REG_ASQ, REG_CAP, REG_CC, REG_CHAN_BUSY, REG_CSTS,
                       REG_DOORBELL, REG_INTMC, REG_INTMS, REG_MSIX_PBA, REG_MSIX_TABLE, REG_RETRY_OFFSET, REG_VS,
                       SECTORS_PER_WORDLINE, ST_CQ_INVALID, ST_FEATURE_NOT_SAVEABLE, ST_INVALID_FIELD, ST_INVALID_NS,
                       ST_INVALID_OPCODE, ST_INVALID_QDELETE, ST_INVALID_VECTOR, ST_QID_INVALID, ST_QSIZE_INVALID,
                       ST_SUCCESS, ST_UNWRITTEN, VENDOR_FIELD_MASKS, VENDOR_RESET_VALUES, status_name)
from tb.env import SmTest
from tb.image import sector_pattern
from tb.ticker import cycle_now

CAP_LOW = 1023 | (1 << 16) | (1 << 17) | (2 << 24)
CAP_HIGH = 0x01 << 5
VERSION = 0x00010400


def bad_block_list(build):
    # chunk numbers spread over dies, both planes and the block range ends
    last = build.chunks - 1
    picks = [(0, 0, 0), (build.channels - 1, build.dies - 1, last), (build.channels // 2, 0, build.chunks // 2 + 5),
             (1 % build.channels, build.dies // 2, 2), (build.channels - 1, 0, build.chunks // 4 - 1)]
    return sorted(set(picks))


class BringupTest(SmTest):
    def expect_register(self, name, seen, expected):
        if seen != expected:
            self.env.fail(f"{name} reads 0x{seen:08x}, expected 0x{expected:08x}")


@pyuvm.test()
class RegisterResetValues(BringupTest):
    async def body(self):
        env = self.env
        regs = env.regs
        await env.reset()

        # IDENTIFICATION AND NVMe REGISTERS
        self.expect_register("CAP low", await regs.read(REG_CAP), CAP_LOW)
        self.expect_register("CAP high", await regs.read(REG_CAP + 4), CAP_HIGH)
        self.expect_register("VS", await regs.read(REG_VS), VERSION)
        for name, address in (("INTMS", REG_INTMS), ("INTMC", REG_INTMC), ("CC", REG_CC), ("CSTS", REG_CSTS),
                              ("AQA", REG_AQA), ("ASQ low", REG_ASQ), ("ASQ high", REG_ASQ + 4),
                              ("ACQ low", REG_ACQ), ("ACQ high", REG_ACQ + 4)):
            self.expect_register(name, await regs.read(address), 0)

        # VENDOR REGISTERS
        for address, value in VENDOR_RESET_VALUES.items():
            self.expect_register(f"vendor 0x{address:04x}", await regs.read(address), value)
        for level in range(8):
            self.expect_register(f"RETRY_OFFSET {level}", await regs.read(REG_RETRY_OFFSET + 4 * level), 0)
        for channel in range(env.build.channels):
            self.expect_register(f"CHAN_BUSY {channel}", await regs.read(REG_CHAN_BUSY + 4 * channel), 0)

        # MSI-X MASKS AND PENDING BITS
        for vector in range(env.build.queues):
            control = await regs.read(REG_MSIX_TABLE + 16 * vector + 12)
            if control & 1 != 1:
                env.fail(f"MSI-X vector {vector} control reads 0x{control:x}, the mask must reset to 1")
        for word in range((env.build.queues + 31) // 32):
            self.expect_register(f"PBA word {word}", await regs.read(REG_MSIX_PBA + 4 * word), 0)

        # DOORBELLS ARE WRITE-ONLY
        for queue in (0, 1, env.build.io_queues):
            self.expect_register(f"SQ{queue}TDBL", await regs.read(REG_DOORBELL + 8 * queue), 0)
            self.expect_register(f"CQ{queue}HDBL", await regs.read(REG_DOORBELL + 8 * queue + 4), 0)

        # READ-WRITE FIELDS
        await regs.write(REG_AQA, 0xFFFFFFFF)
        self.expect_register("AQA", await regs.read(REG_AQA), 0x0FFF0FFF)
        await regs.write(REG_ASQ, 0x12345FFF)
        await regs.write(REG_ASQ + 4, 0x9ABCDEF0)
        self.expect_register("ASQ low", await regs.read(REG_ASQ), 0x12345000)
        self.expect_register("ASQ high", await regs.read(REG_ASQ + 4), 0x9ABCDEF0)
        await regs.write(REG_ACQ, 0xFFFFFFFF)
        self.expect_register("ACQ low", await regs.read(REG_ACQ), 0xFFFFF000)
        cc_fields = (0x7 << 4) | (0xF << 7) | (0x7 << 11) | (0xF << 16) | (0xF << 20)
        await regs.write(REG_CC, cc_fields)
        self.expect_register("CC", await regs.read(REG_CC), cc_fields)
        await regs.write(REG_CC, 0)
        for address, mask in VENDOR_FIELD_MASKS.items():
            await regs.write(address, 0xFFFFFFFF)
            self.expect_register(f"vendor 0x{address:04x}", await regs.read(address), mask)
            await regs.write(address, VENDOR_RESET_VALUES[address])
        await regs.write(REG_RETRY_OFFSET + 12, 0xFFFFFFFF)
        self.expect_register("RETRY_OFFSET 3", await regs.read(REG_RETRY_OFFSET + 12), 0xFF)

        # READ-ONLY, UNMAPPED AND PARTIAL WRITES
        await regs.write(REG_CAP, 0)
        await regs.write(REG_VS, 0)
        await regs.write(REG_CSTS, 0xF)
        await regs.write(REG_INTMS, 0xFFFFFFFF)
        await regs.write(REG_CHAN_BUSY, 0x1234)
        self.expect_register("CAP low after write", await regs.read(REG_CAP), CAP_LOW)
        self.expect_register("VS after write", await regs.read(REG_VS), VERSION)
        self.expect_register("CSTS after write", await regs.read(REG_CSTS), 0)
        self.expect_register("INTMS after write", await regs.read(REG_INTMS), 0)
        self.expect_register("CHAN_BUSY 0 after write", await regs.read(REG_CHAN_BUSY), 0)
        for address in (0x0040, 0x0E00, 0x5000, 0xFFFC):
            await regs.write(address, 0xDEADBEEF)
            self.expect_register(f"unmapped 0x{address:04x}", await regs.read(address), 0)
        await regs.write(REG_AQA, 0x00050007)
        await regs.write_bytes(REG_AQA, b"\x11\x22")
        self.expect_register("AQA after a partial write", await regs.read(REG_AQA), 0x00050007)
        await env.finish(chan_busy=False, reusable=False)


@pyuvm.test()
class EnableScanBadBlocks(BringupTest):
    fresh = True

    async def body(self):
        env = self.env
        bad = bad_block_list(env.build)
        for channel, lun, chunk in bad:
            env.nand.die(channel, lun).bad_blocks.add((chunk // 2, chunk % 2))
        scan_cycles = await env.start(pairs=1)
        env.log.info("scan of %d chunks took %d cycles", env.build.total_chunks, scan_cycles)

        # PROBES ONLY
        if env.scoreboard.programs or env.scoreboard.erases:
            env.fail("the scan programmed or erased a die")
        probed = {key[:4] for key in env.scoreboard.page_reads}
        for channel in range(env.build.channels):
            for lun in range(env.build.dies):
                for block, plane in ((0, 0), (env.build.blocks // 2 - 1, 1), (env.build.record_block, 0),
                                     (env.build.record_block, 1)):
                    if (channel, lun, block, plane) not in probed:
                        env.fail(f"the scan never read block {block} plane {plane} of die {channel}.{lun}")

        # CHUNK LOG
        indices = set()
        for channel, lun, chunk in bad:
            index = env.build.chunk_index(channel, lun, chunk)
            indices.update(i for i in range(index - 2, index + 3)
                           if 0 <= i < env.build.total_chunks and i // env.build.chunks == index // env.build.chunks)
        indices.update(env.rng.sample(range(env.build.total_chunks), 40))
        await env.check_chunks(indices)
        for channel, lun, chunk in bad:
            index = env.build.chunk_index(channel, lun, chunk)
            if env.model.chunk(index).state != CHUNK_OFFLINE:
                env.fail(f"model disagrees on bad chunk {index}")

        # AN OFFLINE CHUNK REFUSES WRITES, A FREE ONE READS UNWRITTEN
        channel, lun, chunk = bad[0]
        lbas = [env.build.lba(channel, lun, chunk, sector) for sector in range(SECTORS_PER_WORDLINE)]
        datas = [sector_pattern("bad", sector) for sector in range(SECTORS_PER_WORDLINE)]
        await env.write(lbas, datas)
        command = await env.read([env.build.lba(channel, lun, chunk + 1 if chunk < env.build.chunks - 1 else chunk - 1, 5)])
        env.expect_status(command, ST_UNWRITTEN)
        await env.finish()


@pyuvm.test()
class EnableToggleNoTraffic(BringupTest):
    async def body(self):
        env = self.env
        host = env.host
        await env.start(pairs=2)

        # one word line, so the table has an open chunk to keep
        lbas = [env.build.lba(1 % env.build.channels, 0, 40, sector) for sector in range(SECTORS_PER_WORDLINE)]
        datas = [sector_pattern("toggle", sector) for sector in range(SECTORS_PER_WORDLINE)]
        command = await env.write(lbas, datas)
        env.expect_status(command, ST_SUCCESS)
        chunks = [env.build.chunk_index(1 % env.build.channels, 0, 40), env.build.chunk_index(0, 0, 7)]
        chunks += [chunk.index for chunk in env.model.chunks.values() if chunk.state == CHUNK_OFFLINE][:4]
        await env.check_chunks(chunks)

        # CC.AMS TAKES NO WRITE WHILE ENABLED
        control = await env.regs.read(REG_CC)
        await env.regs.write(REG_CC, control | (1 << 11))
        self.expect_register("CC after writing AMS while enabled", await env.regs.read(REG_CC), control)

        # DISABLE
        reads_before = sum(len(cycles) for cycles in env.scoreboard.page_reads.values())
        await host.disable()
        if await env.regs.read(REG_CSTS) & 1:
            env.fail("CSTS.RDY still set after CC.EN cleared")
        env.model.controller_reset()

        # AN ADMIN QUEUE SIZE OF ZERO IS FATAL UNTIL CC.EN IS CLEARED
        await env.regs.write(REG_AQA, 0x001F0000)
        await env.regs.write(REG_CC, 1 | (6 << 16) | (4 << 20))
        for _ in range(20):
            await RisingEdge(env.tb.clk)
        status = await env.regs.read(REG_CSTS)
        if status & 3 != 2:
            env.fail(f"CSTS 0x{status:x} after enabling with ASQS 0, expected CFS and no RDY")
        await env.regs.write(REG_CC, 0)
        status = await env.regs.read(REG_CSTS)
        if status & 3:
            env.fail(f"CSTS 0x{status:x} after clearing CC.EN, CFS should clear")

        # ENABLE AGAIN WITHOUT A SCAN
        await host.setup_admin()
        ready_cycles = await host.enable(limit=5000)
        env.log.info("CSTS.RDY %d cycles after the second enable", ready_cycles)
        if ready_cycles > 1000:
            env.fail(f"CSTS.RDY took {ready_cycles} cycles after a later enable")
        reads_after = sum(len(cycles) for cycles in env.scoreboard.page_reads.values())
        if reads_after != reads_before:
            env.fail(f"a later enable read {reads_after - reads_before} pages from the dies")

        # THE I/O QUEUES WERE DELETED, THE CHUNK TABLE WAS KEPT
        command = await host.create_sq(1, 16, 1)
        env.expect_status(command, ST_CQ_INVALID)
        await host.create_pairs(2, 64)
        await env.check_chunks(chunks)
        command = await env.read(lbas[:4] + [env.build.lba(1 % env.build.channels, 0, 40, SECTORS_PER_WORDLINE)])
        if command.completion.bitmap != 1 << 4:
            env.fail(f"{command}: bitmap 0x{command.completion.bitmap:x} after the re-enable")
        await env.finish()


@pyuvm.test()
class ResetAloneFirstCycleAccess(BringupTest):
    async def body(self):
        env = self.env
        tb = env.tb
        await env.start(pairs=1)
        channel = env.build.channels - 1
        lbas = [env.build.lba(channel, 0, 9, sector) for sector in range(SECTORS_PER_WORDLINE)]
        datas = [sector_pattern("reset", sector) for sector in range(SECTORS_PER_WORDLINE)]
        command = await env.write(lbas, datas)
        env.expect_status(command, ST_SUCCESS)
        await env.wait_nand_idle()

        # RESET WITH AN ACCESS READY FOR THE FIRST CYCLE AFTER IT
        env.ticker.stop()
        tb.rst_n.value = 0
        env.host.forget_interrupts()
        for _ in range(6):
            await RisingEdge(tb.clk)
            env.check_reset_outputs()
        env.host_axi.reset_state()
        env.dram_axi.reset_state()
        env.nand.reset_counters()
        await RisingEdge(tb.clk)
        tb.rst_n.value = 1
        tb.s_axil_araddr.value = 0x0008
        tb.s_axil_arvalid.value = 1
        tb.s_axil_rready.value = 1
        env.ticker.start()
        released = cycle_now()
        accepted = None
        data = None
        for _ in range(100):
            await RisingEdge(tb.clk)
            cycle = cycle_now() - 1
            if accepted is None and int(tb.s_axil_arready.value):
                accepted = cycle
                tb.s_axil_arvalid.value = 0
            if int(tb.s_axil_rvalid.value):
                data = int(tb.s_axil_rdata.value)
                break
        tb.s_axil_rready.value = 0
        tb.s_axil_arvalid.value = 0
        await env.regs.forget_raw()
        if accepted is None or data is None:
            env.fail("a register read issued in the first cycle after rst_n never completed")
        if accepted < released + 2:
            env.fail(f"the register port accepted a read {accepted - released} cycles after rst_n rose, "
                     f"while its logic was still in reset")
        self.expect_register("VS read in the first cycle after reset", data, VERSION)

        # STATE AFTER THE RESET
        self.expect_register("CSTS after rst_n", await env.regs.read(REG_CSTS), 0)
        self.expect_register("CC after rst_n", await env.regs.read(REG_CC), 0)
        start, address_cycle, data_cycle = await env.regs.raw_write(REG_AQA, 0x001F001F)
        self.expect_register("AQA", await env.regs.read(REG_AQA), 0x001F001F)

        # THE NEXT ENABLE REBUILDS THE TABLE FROM THE MEDIA
        await env.bring_up(pairs=1)
        index = env.build.chunk_index(channel, 0, 9)
        if env.model.chunk(index).state != CHUNK_OPEN:
            env.fail("model expects the written chunk open after the scan")
        await env.check_chunks([index, index + 1])
        command = await env.read(lbas)
        env.expect_status(command, ST_SUCCESS)
        await env.finish()


@pyuvm.test()
class AdminIdentify(BringupTest):
    async def body(self):
        env = self.env
        host = env.host
        build = env.build
        await env.start(pairs=0)

        # CONTROLLER
        command, data = await host.identify(1)
        env.expect_status(command, ST_SUCCESS)
        fields = {0: (2, 0x1D1D), 2: (2, 0x1D1D), 77: (1, 6), 78: (2, 0), 80: (4, VERSION), 256: (2, 0),
                  258: (1, 0), 259: (1, 3), 261: (1, 0x04), 262: (1, 15), 512: (1, 0x66), 513: (1, 0x44),
                  516: (4, 1)}
        strings = {4: (20, "SM0001"), 24: (40, "Saltmarsh-OCSSD"), 64: (8, "1.0")}
        covered = set()
        for offset, (size, value) in fields.items():
            seen = int.from_bytes(data[offset:offset + size], "little")
            covered.update(range(offset, offset + size))
            if seen != value:
                env.fail(f"Identify controller byte {offset}: 0x{seen:x}, expected 0x{value:x}")
        for offset, (size, text) in strings.items():
            seen = data[offset:offset + size]
            covered.update(range(offset, offset + size))
            if seen != text.ljust(size).encode():
                env.fail(f"Identify controller byte {offset}: {seen!r}, expected {text!r} padded with spaces")
        stray = [offset for offset in range(4096) if offset not in covered and data[offset]]
        if stray:
            env.fail(f"Identify controller has nonzero bytes at {stray[:10]}")

        # NAMESPACE
        command, data = await host.identify(0, nsid=1)
        env.expect_status(command, ST_SUCCESS)
        # the namespace covers every LBA the packed address format can name
        size = 1 << build.lba_bits
        for offset, name in ((0, "NSZE"), (8, "NCAP"), (16, "NUSE")):
            seen = int.from_bytes(data[offset:offset + 8], "little")
            if seen != size:
                env.fail(f"Identify namespace {name} is {seen}, expected {size}")
        if data[25] != 0 or data[26] != 0:
            env.fail(f"Identify namespace NLBAF {data[25]} FLBAS {data[26]}, expected 0 and 0")
        lbaf = int.from_bytes(data[128:132], "little")
        if (lbaf >> 16) & 0xFF != 12 or lbaf & 0xFFFF:
            env.fail(f"Identify namespace LBAF0 is 0x{lbaf:08x}, expected LBADS 12 and no metadata")
        for nsid in (0, 2, 0xFFFFFFFF):
            command, _ = await host.identify(0, nsid=nsid)
            env.expect_status(command, ST_INVALID_NS)

        # ACTIVE NAMESPACE LIST
        command, data = await host.identify(2, nsid=0)
        env.expect_status(command, ST_SUCCESS)
        if int.from_bytes(data[0:4], "little") != 1 or any(data[4:]):
            env.fail(f"active namespace list starts {data[:16].hex()}, expected only namespace 1")
        command, data = await host.identify(2, nsid=1)
        env.expect_status(command, ST_SUCCESS)
        if any(data):
            env.fail(f"active namespace list after namespace 1 starts {data[:16].hex()}, expected empty")
        for nsid in (0xFFFFFFFE, 0xFFFFFFFF):
            command, _ = await host.identify(2, nsid=nsid)
            env.expect_status(command, ST_INVALID_NS)
        for cns in (0x03, 0x10):
            command, _ = await host.identify(cns, nsid=1)
            env.expect_status(command, ST_INVALID_FIELD)

        # FEATURES
        command = await host.get_features(FID_NUMBER_OF_QUEUES)
        env.expect_status(command, ST_SUCCESS)
        expected = (build.io_queues - 1) | ((build.io_queues - 1) << 16)
        if command.completion.dw0 != expected:
            env.fail(f"Number of Queues reads 0x{command.completion.dw0:x}, expected 0x{expected:x}")
        command = await host.set_features(FID_NUMBER_OF_QUEUES, 0x00030003)
        env.expect_status(command, ST_SUCCESS)
        if command.completion.dw0 != expected:
            env.fail(f"Set Number of Queues returned 0x{command.completion.dw0:x}, expected 0x{expected:x}")
        arbitration = 0x07030102
        command = await host.set_features(FID_ARBITRATION, arbitration)
        env.expect_status(command, ST_SUCCESS)
        command = await host.get_features(FID_ARBITRATION)
        env.expect_status(command, ST_SUCCESS)
        if command.completion.dw0 & 0xFFFFFF07 != arbitration:
            env.fail(f"Arbitration reads 0x{command.completion.dw0:x} after setting 0x{arbitration:x}")
        for fid in (0x02, 0x04, 0x80):
            command = await host.get_features(fid)
            env.expect_status(command, ST_INVALID_FIELD)

        # FEATURE SELECT AND SAVE
        command = await host.admin(OPC_GET_FEATURES, {10: FID_ARBITRATION | (1 << 8)})
        env.expect_status(command, ST_SUCCESS)
        if command.completion.dw0 != 0:
            env.fail(f"default Arbitration reads 0x{command.completion.dw0:x}, expected 0")
        command = await host.admin(OPC_GET_FEATURES, {10: FID_ARBITRATION | (3 << 8)})
        env.expect_status(command, ST_SUCCESS)
        if command.completion.dw0 != 0x4:
            env.fail(f"Arbitration capabilities read 0x{command.completion.dw0:x}, expected 0x4")
        command = await host.admin(OPC_SET_FEATURES, {10: FID_ARBITRATION | (1 << 31), 11: 0})
        env.expect_status(command, ST_FEATURE_NOT_SAVEABLE)
        command = await host.set_features(FID_NUMBER_OF_QUEUES, 0x0000FFFF)
        env.expect_status(command, ST_INVALID_FIELD)

        # OPCODES THAT THE CONTROLLER DOES NOT HAVE, RESERVED FIELDS
        for opcode in (0x10, 0x11, 0x7F, 0x80, 0xC1):
            command = await host.admin(opcode, {})
            env.expect_status(command, ST_INVALID_OPCODE)

        # ABORT OF NOTHING, AND AN AER THAT WAITS
        command = await host.admin(OPC_ABORT, {10: 1 | 0x1234 << 16})
        env.expect_status(command, ST_SUCCESS)
        if command.completion.dw0 & 1 != 1:
            env.fail("Abort of an unknown command reports it aborted")
        event_request = await host.admin(OPC_AER, {}, wait=False)
        await Timer(2000 * CLOCK_PERIOD_PS, unit="ps")
        if event_request.done.is_set():
            env.fail(f"an AER with no event completed with {status_name(event_request.status)}")
        for flags, name in ((0x01, "FUSE"), (0x40, "PSDT")):
            command = await host.admin(OPC_IDENTIFY, {10: 1}, data_length=4096, flags=flags)
            if command.status != ST_INVALID_FIELD:
                env.fail(f"Identify with {name} set: {status_name(command.status)}, expected Invalid Field")

        # CHUNK LOG BOUNDS
        last = build.total_chunks - 1
        for offset, length, what in ((16, 64, "an offset not a multiple of 32"), (0, 48, "a length of 48"),
                                     (0, 8192, "more than 4 KiB"), (32 * (last + 1), 32, "an offset past the log")):
            command, _ = await host.get_log(LID_CHUNK_INFO, offset, length)
            if command.status != ST_INVALID_FIELD:
                env.fail(f"chunk log read with {what}: {status_name(command.status)}, expected Invalid Field")
        command, data = await host.get_log(LID_CHUNK_INFO, 32 * last, 64)
        env.expect_status(command, ST_SUCCESS)
        env.scoreboard.check_descriptor(last, data[:32])
        if any(data[32:]):
            env.fail("the descriptor past the last chunk does not read zero")
        command, _ = await host.get_log(0x01, 0, 64)
        env.expect_status(command, ST_SUCCESS)
        for lid in (0x03, 0x05, 0xCB):
            command, _ = await host.get_log(lid, 0, 64)
            env.expect_status(command, 0x109)

        # GEOMETRY PAGE
        command, page = await host.geometry()
        env.expect_status(command, ST_SUCCESS)
        expected_fields = {0x00: (1, 1), 0x01: (1, 0), 0x08: (2, build.channels), 0x0A: (2, build.dies),
                           0x0C: (4, build.chunks), 0x10: (4, 768), 0x14: (4, 12), 0x18: (4, 24), 0x1C: (4, 4096),
                           0x20: (1, build.group_bits), 0x21: (1, build.pu_bits), 0x22: (1, build.chunk_bits), 0x23: (1, 10),
                           0x24: (1, build.group_offset), 0x25: (1, build.pu_offset), 0x26: (1, 10),
                           0x27: (1, 0), 0x28: (4, 4), 0x2C: (4, 128), 0x30: (4, 64)}
        covered = set()
        for offset, (size, value) in expected_fields.items():
            seen = int.from_bytes(page[offset:offset + size], "little")
            covered.update(range(offset, offset + size))
            if seen != value:
                env.fail(f"geometry byte 0x{offset:02x}: {seen}, expected {value}")
        stray = [offset for offset in range(4096) if offset not in covered and page[offset]]
        if stray:
            env.fail(f"geometry page has nonzero bytes at {stray[:10]}")

        # CLEARING CC.EN ENDS THE WAITING AER
        await host.disable()
        if not event_request.done.is_set() or event_request.status != 0x008:
            env.fail("the waiting AER did not complete with Command Aborted due to SQ Deletion when CC.EN was cleared")
        await env.bring_up(pairs=0, scan=False)
        await env.finish()


@pyuvm.test()
class AdminQueueErrors(BringupTest):
    async def body(self):
        env = self.env
        host = env.host
        last = env.build.io_queues
        await env.start(pairs=0)

        async def expect(coroutine, status, what):
            command = await coroutine
            if command.status != status:
                env.fail(f"{what}: {status_name(command.status)}, expected {status_name(status)}")

        # CREATE CQ
        await expect(host.create_cq(0, 16), ST_QID_INVALID, "create CQ 0")
        await expect(host.create_cq(last + 1, 16), ST_QID_INVALID, "create CQ past the last queue")
        await expect(host.create_cq(1, 1), ST_QSIZE_INVALID, "create CQ of one entry")
        await expect(host.create_cq(1, 1025), ST_QSIZE_INVALID, "create CQ of 1025 entries")
        await expect(host.create_cq(1, 16, contiguous=0), ST_INVALID_FIELD, "create CQ not contiguous")
        await expect(host.create_cq(1, 16, vector=env.build.queues), ST_INVALID_VECTOR, "create CQ bad vector")
        await expect(host.create_cq(1, 1024, vector=1), ST_SUCCESS, "create CQ of 1024 entries")
        await expect(host.create_cq(1, 16), ST_QID_INVALID, "create CQ already there")

        # CREATE SQ
        await expect(host.create_sq(2, 16, 2), ST_CQ_INVALID, "create SQ on a missing CQ")
        await expect(host.create_sq(0, 16, 1), ST_QID_INVALID, "create SQ 0")
        await expect(host.create_sq(last + 1, 16, 1), ST_QID_INVALID, "create SQ past the last queue")
        await expect(host.create_sq(2, 1, 1), ST_QSIZE_INVALID, "create SQ of one entry")
        await expect(host.create_sq(2, 2048, 1), ST_QSIZE_INVALID, "create SQ of 2048 entries")
        await expect(host.create_sq(2, 16, 1, contiguous=0), ST_INVALID_FIELD, "create SQ not contiguous")
        await expect(host.create_sq(2, 2, 1), ST_SUCCESS, "create SQ of two entries")
        await expect(host.create_sq(2, 16, 1), ST_QID_INVALID, "create SQ already there")

        # DELETE
        await expect(host.delete_cq(1), ST_INVALID_QDELETE, "delete CQ with an SQ on it")
        await expect(host.delete_sq(0), ST_QID_INVALID, "delete SQ 0")
        await expect(host.delete_sq(3), ST_QID_INVALID, "delete a missing SQ")
        await expect(host.delete_cq(0), ST_QID_INVALID, "delete CQ 0")
        await expect(host.delete_cq(last), ST_QID_INVALID, "delete a missing CQ")
        await expect(host.delete_sq(2), ST_SUCCESS, "delete SQ 2")
        await expect(host.delete_cq(1), ST_SUCCESS, "delete CQ 1")

        # EVERY QUEUE PAIR CARRIES A COMMAND
        await host.create_pairs(last, 16)
        commands = []
        for qid in range(1, last + 1):
            lba = env.build.lba(qid % env.build.channels, qid % env.build.dies, qid, 0)
            commands.append(await env.read([lba], sqid=qid, wait=False))
        await host.wait_all(commands)
        for command in commands:
            env.expect_status(command, ST_UNWRITTEN)

        # DELETE ALL AND CREATE AGAIN
        for qid in range(1, last + 1):
            await expect(host.delete_sq(qid), ST_SUCCESS, f"delete SQ {qid}")
            await expect(host.delete_cq(qid), ST_SUCCESS, f"delete CQ {qid}")
        await host.create_pairs(last, 16)
        command = await env.read([env.build.lba(0, 0, 0, 0)], sqid=last)
        env.expect_status(command, ST_UNWRITTEN)

        # QUEUE ENTRY SIZES MUST BE SET BEFORE THE FIRST I/O QUEUE
        for qid in range(1, last + 1):
            await host.delete_sq(qid)
            await host.delete_cq(qid)
        await host.disable()
        await host.setup_admin()
        await env.regs.write(REG_CC, 1)
        await host.wait_ready(1, 5000)
        await expect(host.create_cq(1, 16), ST_INVALID_FIELD, "create CQ with CC.IOCQES 0")
        await env.finish()
