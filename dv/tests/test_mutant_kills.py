import itertools

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from tb.config import (CHUNK_OFFLINE, REG_AQA, REG_ASQ, REG_READ_GUARD, REG_RETRY_OFFSET, SECTORS_PER_WORDLINE,
                       ST_SUCCESS, ST_UNWRITTEN, ST_WRITE_FAULT, VENDOR_FIELD_MASKS, VENDOR_RESET_VALUES)
from tb.env import SmTest

WL = SECTORS_PER_WORDLINE


class KillTest(SmTest):
    watchdog_cycles = 3_000_000

    def expect_bitmap(self, command, bitmap):
        seen = command.completion.bitmap
        if seen != bitmap:
            self.env.fail(f"{command}: bitmap 0x{seen:016x}, expected 0x{bitmap:016x}")


@pyuvm.test()
class RegisterPortBackpressure(KillTest):
    """Read data and write responses held by the host until it takes them."""

    # The master's response sinks are paused while a held access drives
    # RREADY or BREADY itself, so that they do not raise it. A paused sink
    # still writes ready low in the cycle after valid rises, so every held
    # access waits at least one cycle before it raises ready.
    async def held_read(self, address, expected, hold):
        env = self.env
        tb = env.tb
        sink = env.regs.master.read_if.r_channel
        sink.pause = True
        tb.s_axil_araddr.value = address
        tb.s_axil_arvalid.value = 1
        tb.s_axil_rready.value = 0
        for _ in range(200):
            await RisingEdge(tb.clk)
            if tb.s_axil_arready.value == 1:
                break
        else:
            env.fail(f"read of 0x{address:04x}: address not taken")
        tb.s_axil_arvalid.value = 0
        for _ in range(200):
            if tb.s_axil_rvalid.value == 1:
                break
            await RisingEdge(tb.clk)
        else:
            env.fail(f"read of 0x{address:04x}: no read data")

        # RVALID AND RDATA HOLD WHILE RREADY IS LOW
        first = int(tb.s_axil_rdata.value)
        for cycle in range(hold):
            await RisingEdge(tb.clk)
            if tb.s_axil_rvalid.value != 1:
                env.fail(f"read of 0x{address:04x}: RVALID fell {cycle + 1} cycles into the hold, before RREADY")
            if int(tb.s_axil_rdata.value) != first:
                env.fail(f"read of 0x{address:04x}: RDATA changed while RVALID waited for RREADY")
        if first != expected:
            env.fail(f"read of 0x{address:04x} returned 0x{first:08x}, expected 0x{expected:08x}")
        tb.s_axil_rready.value = 1
        await RisingEdge(tb.clk)
        tb.s_axil_rready.value = 0
        await RisingEdge(tb.clk)
        if tb.s_axil_rvalid.value == 1:
            env.fail(f"read of 0x{address:04x}: RVALID still high after the handshake")
        sink.pause = False
        await env.regs.forget_raw()

    async def held_write(self, address, value, hold):
        env = self.env
        tb = env.tb
        sink = env.regs.master.write_if.b_channel
        sink.pause = True
        tb.s_axil_awaddr.value = address
        tb.s_axil_awvalid.value = 1
        tb.s_axil_wdata.value = value
        tb.s_axil_wstrb.value = 0xF
        tb.s_axil_wvalid.value = 1
        tb.s_axil_bready.value = 0
        address_taken = data_taken = False
        for _ in range(200):
            await RisingEdge(tb.clk)
            if tb.s_axil_awready.value == 1:
                address_taken = True
                tb.s_axil_awvalid.value = 0
            if tb.s_axil_wready.value == 1:
                data_taken = True
                tb.s_axil_wvalid.value = 0
            if address_taken and data_taken:
                break
        else:
            env.fail(f"write of 0x{address:04x}: address or data not taken")
        tb.s_axil_awvalid.value = 0
        tb.s_axil_wvalid.value = 0
        for _ in range(200):
            if tb.s_axil_bvalid.value == 1:
                break
            await RisingEdge(tb.clk)
        else:
            env.fail(f"write of 0x{address:04x}: no write response")

        # BVALID HOLDS WHILE BREADY IS LOW
        for cycle in range(hold):
            await RisingEdge(tb.clk)
            if tb.s_axil_bvalid.value != 1:
                env.fail(f"write of 0x{address:04x}: BVALID fell {cycle + 1} cycles into the hold, before BREADY")
        tb.s_axil_bready.value = 1
        await RisingEdge(tb.clk)
        tb.s_axil_bready.value = 0
        await RisingEdge(tb.clk)
        if tb.s_axil_bvalid.value == 1:
            env.fail(f"write of 0x{address:04x}: BVALID still high after the handshake")
        sink.pause = False
        await env.regs.forget_raw()

    async def body(self):
        env = self.env
        await env.reset()
        vendor = sorted(VENDOR_FIELD_MASKS.items())

        # SINGLE ACCESSES HELD FOR A FEW CYCLES
        for hold, (address, mask) in zip(itertools.cycle((1, 3, 8)), vendor):
            await self.held_read(address, VENDOR_RESET_VALUES[address], hold)
            value = 0x5A5A5A5A ^ address
            await self.held_write(address, value, hold)
            await self.held_read(address, value & mask, hold + 2)
            await self.held_write(address, VENDOR_RESET_VALUES[address], 1)

        # BACK-TO-BACK ACCESSES WITH A PAUSING HOST
        env.regs.master.read_if.r_channel.set_pause_generator(itertools.cycle((1, 1, 0, 1, 0, 0, 0)))
        env.regs.master.write_if.b_channel.set_pause_generator(itertools.cycle((1, 0, 1, 1, 0)))
        expected = {}
        for number in range(8):
            address = REG_RETRY_OFFSET + 4 * number
            expected[address] = (0x31 * (number + 1)) & 0xFF
            await env.regs.write(address, expected[address])
        await env.regs.write(REG_AQA, 0x00AB00CD)
        await env.regs.write(REG_ASQ, 0x77654000)
        expected[REG_AQA] = 0x00AB00CD
        expected[REG_ASQ] = 0x77654000
        for address, value in sorted(expected.items()) * 2:
            seen = await env.regs.read(address)
            if seen != value:
                env.fail(f"register 0x{address:04x} reads 0x{seen:08x} under read backpressure, "
                         f"expected 0x{value:08x}")

        # READS AND WRITES IN FLIGHT TOGETHER
        # Reads of one half of the offsets go out while the other half is
        # written, so every read has a single right answer.
        for round_number in range(6):
            if round_number == 3:
                env.regs.master.read_if.r_channel.clear_pause_generator()
                env.regs.master.write_if.b_channel.clear_pause_generator()
            low, high = (0, 4) if round_number % 2 else (4, 0)
            writes = []
            for number in range(4):
                address = REG_RETRY_OFFSET + 4 * (low + number)
                expected[address] = (expected[address] + 0x17 * (round_number + 1)) & 0xFF
                writes.append(cocotb.start_soon(env.regs.write(address, expected[address])))
            reads = {REG_RETRY_OFFSET + 4 * (high + number): None for number in range(4)}
            for address in reads:
                reads[address] = cocotb.start_soon(env.regs.read(address))
            for task in writes:
                await task
            for address, task in reads.items():
                seen = await task
                if seen != expected[address]:
                    env.fail(f"register 0x{address:04x} reads 0x{seen:08x} while other registers are written, "
                             f"expected 0x{expected[address]:08x}")
        await env.finish(chan_busy=False, reusable=False)


@pyuvm.test()
class ProgramFailureDropsLaterWordLines(KillTest):
    """Word lines reserved behind a failed one are never programmed and all their entries fail."""

    # About 72,000 cycles alone, rebuild included
    watchdog_cycles = 400_000

    async def body(self):
        env = self.env
        build = env.build
        target = (3 % build.channels, build.dies - 1, 60)
        index = env.index(*target)
        block, plane = target[2] // 2, target[2] % 2
        await env.start(pairs=2)
        env.nand.die(*target[:2]).program_failures.add((block, plane, 1))
        programs = len(env.scoreboard.programs)

        # WORD LINES 0 AND 1 IN ONE COMMAND, 2 AND 3 IN THE NEXT
        # The status of the later word lines follows the failure that dropped
        # them, so only their bitmap and the die are checked here.
        first = await env.write(env.lbas(*target, 0, 2 * WL), env.payload(2 * WL), wait=False)
        later = await env.write(env.lbas(*target, 2 * WL, 2 * WL), env.payload(2 * WL), wait=False,
                                predict=False)
        await env.host.wait_all([first, later])
        env.expect_status(first, ST_WRITE_FAULT)
        self.expect_bitmap(first, ((1 << WL) - 1) << WL)
        self.expect_bitmap(later, (1 << (2 * WL)) - 1)
        if env.model.chunk(index).state != CHUNK_OFFLINE:
            env.fail("model did not take the chunk offline")

        # ONLY WORD LINES 0 AND 1 REACHED THE DIE
        seen = [(wordline, passed) for channel, lun, program_block, program_plane, wordline, passed, _
                in env.scoreboard.programs[programs:]
                if (channel, lun, program_block, program_plane) == (*target[:2], block, plane)]
        if seen != [(0, True), (1, False)]:
            env.fail(f"programs of the chunk on the die were {seen}, expected word line 0 passing and 1 failing")
        await env.check_chunks([index])

        # THE OFFLINE CHUNK STILL SERVES WORD LINE 0
        command = await env.read(env.lbas(*target, 0, WL))
        self.expect_bitmap(command, 0)
        await env.finish(reusable=False)


@pyuvm.test()
class DramBackpressure(KillTest):
    """Writes and reads through a buffer memory that is slow to take addresses and data."""

    async def body(self):
        env = self.env
        build = env.build
        await env.start(pairs=2)
        env.dram_axi.set_backpressure(ar=0.5, aw=0.4, w=0.25, r_gap=0.3)

        # WORD LINES ON SEVERAL UNITS AT ONCE
        units = [(channel, lun) for lun in range(build.dies) for channel in range(build.channels)][:6]
        targets = [(channel, lun, 10 + number) for number, (channel, lun) in enumerate(units)]
        commands = []
        for number, target in enumerate(targets):
            lbas = env.lbas(*target, 0, 2 * WL)
            commands.append(await env.write(lbas, env.payload(2 * WL, "slow"), sqid=1 + number % 2, wait=False))
        await env.host.wait_all(commands)
        for command in commands:
            env.expect_status(command, ST_SUCCESS)

        # FOUR WORD LINES IN ONE CHUNK, SO THE FIRST IS READ FROM NAND
        deep = targets[0][:2] + (50,)
        for wordline in range(4):
            command = await env.write(env.lbas(*deep, wordline * WL, WL), env.payload(WL, "deep"))
            env.expect_status(command, ST_SUCCESS)

        # READ BACK FROM THE BUFFER AND FROM NAND
        reads = [await env.read(env.lbas(*target, 0, 2 * WL), sqid=2, wait=False) for target in targets]
        reads.append(await env.read(env.lbas(*deep, 0, 4 * WL), sqid=1, wait=False))
        await env.host.wait_all(reads)
        for command in reads:
            self.expect_bitmap(command, 0)
        await env.check_chunks([env.index(*target) for target in targets + [deep]])
        env.dram_axi.set_backpressure()
        await env.finish(reusable=False)


@pyuvm.test()
class HostBackpressure(KillTest):
    """Many short commands completing together while the host memory is slow to take writes."""

    async def body(self):
        env = self.env
        build = env.build
        await env.start(pairs=4)
        units = [(channel, lun) for lun in range(build.dies) for channel in range(build.channels)]
        targets = [(channel, lun, 45) for channel, lun in units[:8]]
        for target in targets:
            command = await env.write(env.lbas(*target, 0, WL), env.payload(WL, "host"))
            env.expect_status(command, ST_SUCCESS)

        # ONE-SECTOR READS FROM EVERY QUEUE WITH A SLOW HOST PORT
        env.host_axi.set_backpressure(ar=0.6, aw=0.15, w=0.2, r_gap=0.2)
        reads = []
        for number in range(96):
            channel, lun, chunk = targets[number % len(targets)]
            lba = build.lba(channel, lun, chunk, number % WL)
            reads.append(await env.read([lba], sqid=1 + number % 4, wait=False))
        await env.host.wait_all(reads)
        for command in reads:
            self.expect_bitmap(command, 0)

        # READS PAST WP COMPLETE AT THEIR CHECK, MANY AT ONCE
        # They move no data, so their completions arrive faster than a slow
        # host port takes the entries.
        env.host_axi.set_backpressure(ar=0.6, aw=0.05, w=0.1)
        unwritten = []
        for number in range(120):
            channel, lun, chunk = targets[number % len(targets)]
            lba = build.lba(channel, lun, chunk, WL + number % WL)
            unwritten.append(await env.read([lba], sqid=1 + number % 4, wait=False))
        await env.host.wait_all(unwritten)
        for command in unwritten:
            env.expect_status(command, ST_UNWRITTEN)
            self.expect_bitmap(command, 1)
        env.host_axi.set_backpressure()
        await env.check_chunks([env.index(*target) for target in targets])
        await env.finish(reusable=False)


@pyuvm.test()
class ProgramBehindQueuedReads(KillTest):
    """A ready program that queued reads of its die go ahead of is still programmed."""

    async def body(self):
        env = self.env
        build = env.build
        channel, lun = 6 % build.channels, 1 % build.dies
        source = (channel, lun, 55)
        target = (channel, lun, 59)
        block, plane = target[2] // 2, target[2] % 2
        await env.start(pairs=2)
        await env.write_vendor({REG_READ_GUARD: 8})

        # WORD LINES TO READ FROM NAND
        writes = [await env.write(env.lbas(*source, wordline * WL, WL), env.payload(WL, "source"), wait=False)
                  for wordline in range(4)]
        await env.host.wait_all(writes)
        for command in writes:
            env.expect_status(command, ST_SUCCESS)

        # READS QUEUED AHEAD OF A WRITE TO THE SAME DIE
        # The write's data is in the buffer long before the reads have
        # finished, so its program waits ready at the head while reads go.
        programs = len(env.scoreboard.programs)
        reads = [await env.read(env.lbas(*source, 0, WL), wait=False) for _ in range(8)]
        write = await env.write(env.lbas(*target, 0, WL), env.payload(WL, "target"), sqid=2, wait=False)
        await env.host.wait_all(reads + [write])
        for command in reads:
            self.expect_bitmap(command, 0)
        env.expect_status(write, ST_SUCCESS)
        self.expect_bitmap(write, 0)

        # THE WORD LINE REACHED THE DIE AND PASSED
        seen = [(wordline, passed) for program_channel, program_lun, program_block, program_plane, wordline, passed, _
                in env.scoreboard.programs[programs:]
                if (program_channel, program_lun, program_block, program_plane) == (channel, lun, block, plane)]
        if seen != [(0, True)]:
            env.fail(f"programs of the written chunk were {seen}, expected word line 0 passing")

        # READ BACK
        command = await env.read(env.lbas(*target, 0, WL))
        self.expect_bitmap(command, 0)
        await env.check_chunks([env.index(*source), env.index(*target)])
        await env.write_vendor({REG_READ_GUARD: 4})
        await env.finish(reusable=False)
