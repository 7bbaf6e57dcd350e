import random

import pyuvm

from tb.config import OPC_CREATE_CQ, OPC_CREATE_SQ, OPC_DELETE_CQ, OPC_DELETE_SQ, ST_SUCCESS, status_name
from tb.env import SmTest
from tb.queue_rules import QueueRules

QUEUE_BYTES = 16 * 1024             # room for the largest valid queue of either kind


class QueueErrorTest(SmTest):
    watchdog_cycles = 3_000_000

    def base(self, kind, qid, size):
        """One region per queue kind and ID, since only created queues use theirs and an ID has one at a time."""
        key = (kind, qid)
        if key not in self.bases:
            self.bases[key] = self.env.host.alloc(size)
        return self.bases[key]

    async def issue(self, what, opcode, dwords, expected):
        command = await self.env.host.admin(opcode, dwords)
        if command.status != expected:
            self.env.fail(f"{what}: {status_name(command.status)}, expected {status_name(expected)}")
        return command

    async def create_cq(self, qid, size, vector, contiguous=1, interrupts=1):
        base = self.base("cq", qid, QUEUE_BYTES)
        dwords = {6: base & 0xFFFFFFFF, 7: base >> 32, 10: qid | (size << 16),
                  11: contiguous | (interrupts << 1) | (vector << 16)}
        expected = self.rules.create_cq(qid, size, vector, contiguous)
        await self.issue(f"create CQ {qid} size field {size} vector {vector} PC {contiguous} IEN {interrupts}",
                         OPC_CREATE_CQ, dwords, expected)
        return expected

    async def create_sq(self, qid, size, cqid, contiguous=1):
        base = self.base("sq", qid, QUEUE_BYTES * 4)
        dwords = {6: base & 0xFFFFFFFF, 7: base >> 32, 10: qid | (size << 16), 11: contiguous | (cqid << 16)}
        expected = self.rules.create_sq(qid, size, cqid, contiguous)
        await self.issue(f"create SQ {qid} size field {size} CQ {cqid} PC {contiguous}", OPC_CREATE_SQ, dwords,
                         expected)
        return expected

    async def delete_sq(self, qid):
        await self.issue(f"delete SQ {qid}", OPC_DELETE_SQ, {10: qid}, self.rules.delete_sq(qid))

    async def delete_cq(self, qid):
        await self.issue(f"delete CQ {qid}", OPC_DELETE_CQ, {10: qid}, self.rules.delete_cq(qid))


@pyuvm.test()
class CreateErrorOrder(QueueErrorTest):
    """Every mix of a bad queue ID, size, vector and PC on create, in a random order with deletes between."""

    async def body(self):
        env = self.env
        last = env.build.io_queues
        rng = random.Random(env.seed + 11)
        self.rules = QueueRules(last)
        self.bases = {}
        await env.start(pairs=0)

        # The IDs and vectors just past the last one wrap to valid ones in the
        # width the design keeps, so they are in every list.
        qids = [0, 1, last, last + 1, last + 2, 0xFFFF]
        sizes = [0, 1, 15, 1023, 1024, 0xFFFF]
        vectors = [0, 1, last, last + 1, last + 2, 0xFFFF]

        # CREATE CQ
        cases = [(qid, size, vector, 1) for qid in qids for size in sizes for vector in vectors]
        cases += [(rng.choice(qids), rng.choice(sizes), rng.choice(vectors), 0) for _ in range(12)]
        rng.shuffle(cases)
        for qid, size, vector, contiguous in cases:
            status = await self.create_cq(qid, size, vector, contiguous, interrupts=rng.randrange(2))
            if status == ST_SUCCESS and rng.randrange(2):
                await self.delete_cq(qid)

        # CREATE SQ
        for qid in range(1, last + 1):
            if qid not in self.rules.cqs and rng.randrange(2):
                await self.create_cq(qid, 15, qid % (last + 1))
        cqids = [0, 1, last, last + 1, last + 2, 0xFFFF]
        cases = [(qid, size, cqid, 1) for qid in qids for size in sizes for cqid in cqids]
        cases += [(rng.choice(qids), rng.choice(sizes), rng.choice(cqids), 0) for _ in range(12)]
        rng.shuffle(cases)
        for qid, size, cqid, contiguous in cases:
            status = await self.create_sq(qid, size, cqid, contiguous)
            if status == ST_SUCCESS and rng.randrange(3) == 0:
                await self.delete_sq(qid)

        # DELETE
        everyone = sorted(set(qids) | set(range(1, last + 1)))
        for qid in everyone:
            await self.delete_cq(qid)
            await self.delete_sq(qid)
        for qid in everyone:
            await self.delete_cq(qid)
        if self.rules.cqs or self.rules.sqs:
            env.fail(f"test setup: queues left after the deletes: CQs {sorted(self.rules.cqs)}, "
                     f"SQs {sorted(self.rules.sqs)}")

        # EVERY QUEUE PAIR STILL WORKS
        await env.host.create_pairs(last, 16)
        await env.finish()
