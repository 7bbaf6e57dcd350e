import collections

from cocotb.triggers import Timer

from .config import CLOCK_PERIOD_PS, ST_UNWRITTEN

QPRIO_URGENT = 0
QPRIO_HIGH = 1
QPRIO_MEDIUM = 2
QPRIO_LOW = 3
CLASS_NAMES = {QPRIO_URGENT: "urgent", QPRIO_HIGH: "high", QPRIO_MEDIUM: "medium", QPRIO_LOW: "low"}
MAX_GRANT = 4


def arbitration_dword(burst, low, medium, high):
    return burst | (low << 8) | (medium << 16) | (high << 24)


class WeightedRounds:
    """Splits SQE reads into weighted round robin rounds and checks them against the class weights.

    A round serves the high, medium and low classes in that order, weight + 1
    entries each, so a read from a class ahead of the class of the read
    before it starts the next round.
    """

    def __init__(self, priorities, counts, weights, burst):
        self.priorities = priorities            # SQ ID to QPRIO
        self.counts = counts                    # SQ ID to commands placed
        self.quota = {priority: weights[priority] + 1 for priority in set(priorities.values())}
        self.grant_limit = min(MAX_GRANT, 1 << burst)
        self.members = collections.defaultdict(list)
        for sqid, priority in sorted(priorities.items()):
            self.members[priority].append(sqid)
        self.rounds = []
        self.checked = 0
        self.errors = []

    def _left(self, remaining):
        return {priority: sum(remaining[sqid] for sqid in sqids) for priority, sqids in self.members.items()}

    @staticmethod
    def _text(entries):
        return " ".join(f"{CLASS_NAMES[priority]} {count}" for priority, count in sorted(entries.items()))

    def split(self, reads):
        """Reads are (SQ ID, entries) in the order the host accepted them."""
        remaining = dict(self.counts)
        current = []
        previous = None
        for sqid, count in reads:
            priority = self.priorities[sqid]
            if count > self.grant_limit:
                self.errors.append(f"one read of SQ {sqid} fetched {count} entries, a grant takes at most "
                                   f"{self.grant_limit}")
            if previous is not None and priority < previous:
                self.rounds.append((current, self._left(remaining)))
                current = []
            current.append((sqid, count))
            remaining[sqid] -= count
            previous = priority
        # The last round never counts, since its classes ran out of work.
        self.rounds.append((current, None))

    def check(self):
        # Skip the first round, which may have started before every doorbell was rung.
        span = []
        for index, (reads, left) in enumerate(self.rounds[1:], 1):
            if left is None or min(left.values()) == 0:
                break
            entries = collections.Counter()
            for sqid, count in reads:
                entries[self.priorities[sqid]] += count
            if entries != self.quota:
                self.errors.append(f"round {index}: {self._text(entries)} entries, expected {self._text(self.quota)}")
            span += reads
            self.checked += 1
        self._check_round_robin(span)
        return self.errors

    def _check_round_robin(self, span):
        # Every run of as many grants as the class has queues takes each queue once, while all of them have work.
        remaining = dict(self.counts)
        for sqid, count in self.rounds[0][0]:
            remaining[sqid] -= count
        grants = collections.defaultdict(list)
        for sqid, count in span:
            priority = self.priorities[sqid]
            if all(remaining[member] > 0 for member in self.members[priority]):
                grants[priority].append(sqid)
            remaining[sqid] -= count
        for priority, order in grants.items():
            width = len(self.members[priority])
            if width < 2:
                continue
            for start in range(len(order) - width + 1):
                window = order[start:start + width]
                if len(set(window)) != width:
                    self.errors.append(f"{CLASS_NAMES[priority]} class granted SQs {window} in a row, expected "
                                       f"round robin over SQs {self.members[priority]}")
                    break

    def order(self):
        """SQ of every fetched entry, one group a read and rounds apart, for the log."""
        return " | ".join(" ".join(f"{sqid}" * count for sqid, count in reads) for reads, _ in self.rounds)


async def fetch_behind_held_reads(env, lbas, hold_cycles=300):
    """Place one-entry reads of unwritten sectors in every SQ and ring them while ARREADY is low.

    lbas maps each SQ ID to the LBAs of its commands. Returns the commands
    and the SQE reads of the run as (SQ ID, entries).
    """
    host = env.host
    axi = env.host_axi

    # HOLD THE READ ADDRESS CHANNEL
    # The agent stops driving its ready outputs while idle, so it is woken
    # here to drop ARREADY before the first doorbell.
    axi.set_backpressure(ar=0.0)
    axi.quiet = False
    await Timer(20 * CLOCK_PERIOD_PS, unit="ps")
    if axi.driven_ready & 1:
        env.fail("test setup: ARREADY still high after the read channel was held")

    start = len(host.fetch_log)
    commands = []
    for sqid, addresses in lbas.items():
        for lba in addresses:
            commands.append(await env.read([lba], sqid=sqid, ring=False, wait=False))
    for sqid in lbas:
        await host.ring(sqid)
    await Timer(hold_cycles * CLOCK_PERIOD_PS, unit="ps")
    if len(host.fetch_log) != start:
        env.fail("test setup: an SQE read was accepted while ARREADY was held low")

    # RELEASE AND COLLECT
    axi.set_backpressure()
    await host.wait_all(commands)
    reads = [(sqid, count) for _, sqid, _, count, _ in host.fetch_log[start:]]
    others = sorted({sqid for sqid, _ in reads} - set(lbas))
    if others:
        env.fail(f"SQE reads of SQs {others}, which had no commands placed")
    check_one_completion(env, commands, reads)
    return commands, reads


def check_one_completion(env, commands, reads):
    """Every SQE fetched once, and every command completed once with Unwritten."""
    fetched = collections.Counter()
    for sqid, count in reads:
        fetched[sqid] += count
    placed = collections.Counter(command.sqid for command in commands)
    if fetched != placed:
        env.fail(f"SQE entries fetched per SQ {dict(fetched)}, placed {dict(placed)}")
    completions = collections.Counter(id(command) for command in env.host.completed)
    for command in commands:
        if completions[id(command)] != 1:
            env.fail(f"{command}: {completions[id(command)]} completions")
        env.expect_status(command, ST_UNWRITTEN)
