import pyuvm

from tb.config import (OPC_ABORT, OPC_GET_FEATURES, OPC_SET_FEATURES, REG_DOORBELL, REG_MSIX_PBA, REG_MSIX_TABLE,
                       ST_INVALID_FIELD, ST_SUCCESS, ST_UNWRITTEN, status_name)
from tb.env import SmTest
from tb.irq import FID_INTERRUPT_VECTOR_CONFIG, cycles
from tb.logs import LID_ERROR
from tb.ticker import cycle_now

SETTLE = 2_000
PAST = 4                 # queue IDs and vectors tried past the last one
ENTRY_BYTES = 16
MSIX_DATA = 0x5A00       # the host's message data of vector 0


@pyuvm.test()
class AddressesPastTheLastQueue(SmTest):
    """Doorbells, MSI-X entries, Aborts and vector features of the IDs just past the last queue change nothing.

    In a build whose queue count is not a power of two these IDs fit the
    index of the queue and vector arrays, so a write that wrapped would
    reach queue or vector 0 to 3.
    """

    watchdog_cycles = 3_000_000

    async def body(self):
        env = self.env
        build = env.build
        host = env.host
        regs = env.regs
        last = build.io_queues
        vectors = last + 1
        await env.start()
        table = {vector: [await regs.read(REG_MSIX_TABLE + ENTRY_BYTES * vector + 4 * word) for word in range(4)]
                 for vector in range(vectors)}
        for vector, words in table.items():
            if words[2] != MSIX_DATA + vector or words[3] & 1:
                env.fail(f"test setup: MSI-X entry {vector} reads {[hex(word) for word in words]}")
        errors = await self.error_count()

        # DOORBELLS OF QUEUE IDS PAST THE LAST
        # Each value would be a new tail, or a head past the posted entries,
        # of the queue that a wrapped index would reach.
        fetches = len(host.fetch_log)
        for qid in range(last + 1, last + 1 + PAST):
            alias = qid % vectors
            sq = host.sqs[alias]
            cq = host.cqs[alias]
            await regs.write(REG_DOORBELL + 8 * qid, (sq.tail + 1) % sq.size)
            await regs.write(REG_DOORBELL + 8 * qid + 4, (cq.head + cq.size // 2) % cq.size)
        await cycles(SETTLE)
        if host.fetch_log[fetches:]:
            env.fail(f"submission entries fetched after doorbell writes past the last queue: "
                     f"{[entry[:4] for entry in host.fetch_log[fetches:]]}")
        if await self.error_count() != errors:
            env.fail("a doorbell write past the last queue took an error log entry")
        for qid in range(last + 1, last + 1 + PAST):
            self.expect_register(f"doorbell of SQ {qid}", await regs.read(REG_DOORBELL + 8 * qid), 0)

        # MSI-X ENTRIES PAST THE LAST VECTOR
        for vector in range(vectors, vectors + PAST):
            for word in range(4):
                await regs.write(REG_MSIX_TABLE + ENTRY_BYTES * vector + 4 * word, 0xFFFFFFFF if word == 3 else
                                 0x1234_5670 + word)
        for vector in range(vectors, vectors + PAST):
            for word in range(4):
                address = REG_MSIX_TABLE + ENTRY_BYTES * vector + 4 * word
                self.expect_register(f"MSI-X entry {vector} word {word}", await regs.read(address), 0)
        for vector, words in table.items():
            seen = [await regs.read(REG_MSIX_TABLE + ENTRY_BYTES * vector + 4 * word) for word in range(4)]
            if seen != words:
                env.fail(f"MSI-X entry {vector} reads {[hex(word) for word in seen]} after writes past the last "
                         f"vector, expected {[hex(word) for word in words]}")
        self.expect_register("PBA", await regs.read(REG_MSIX_PBA), 0)

        # ABORTS AND VECTOR FEATURES PAST THE LAST
        for qid in range(last + 1, last + 1 + PAST):
            command = await host.admin(OPC_ABORT, {10: qid})
            self.expect_status(command, ST_SUCCESS, f"Abort with SQID {qid}")
            if command.completion.dw0 & 1 != 1:
                env.fail(f"Abort with SQID {qid} reports a command aborted")
        for vector in range(vectors, vectors + PAST):
            command = await host.admin(OPC_GET_FEATURES, {10: FID_INTERRUPT_VECTOR_CONFIG, 11: vector})
            self.expect_status(command, ST_INVALID_FIELD, f"Get Features 0x09 of IV {vector}")
            command = await host.admin(OPC_SET_FEATURES, {10: FID_INTERRUPT_VECTOR_CONFIG, 11: vector | 1 << 16})
            self.expect_status(command, ST_INVALID_FIELD, f"Set Features 0x09 of IV {vector}")
        for vector in range(1, vectors):
            command = await host.admin(OPC_GET_FEATURES, {10: FID_INTERRUPT_VECTOR_CONFIG, 11: vector})
            self.expect_status(command, ST_SUCCESS, f"Get Features 0x09 of IV {vector}")
            if command.completion.dw0 != vector:
                env.fail(f"Get Features 0x09 of IV {vector}: DW0 0x{command.completion.dw0:x}, expected "
                         f"0x{vector:x} (CD 0)")

        # EVERY QUEUE AND VECTOR STILL WORKS
        start = cycle_now()
        commands = [await env.read([build.lba(qid % build.channels, 0, 20 + qid, 0)], sqid=qid, wait=False)
                    for qid in range(1, last + 1)]
        await host.wait_all(commands)
        for command in commands:
            env.expect_status(command, ST_UNWRITTEN)
        await cycles(SETTLE)
        for qid in range(1, last + 1):
            if not any(vector == qid and accept >= start for vector, accept, _ in host.msi_messages):
                env.fail(f"no MSI-X message on vector {qid} for the read on SQ {qid}")
        await env.finish()

    async def error_count(self):
        command, data = await self.env.host.get_log(LID_ERROR, 0, 64)
        self.expect_status(command, ST_SUCCESS, "Get Log Page 0x01")
        return int.from_bytes(data[:8], "little")

    def expect_status(self, command, status, what):
        if command.status != status:
            self.env.fail(f"{what}: {status_name(command.status)}, expected {status_name(status)}")

    def expect_register(self, what, seen, expected):
        if seen != expected:
            self.env.fail(f"{what} reads 0x{seen:x}, expected 0x{expected:x}")
