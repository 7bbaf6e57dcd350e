import collections
import random

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

from wbuf_model import SECTORS_PER_WL, WL_PER_CHUNK
from wbuf_tb import (CW_BEATS, SCOPY_CANCEL_DEST, SCOPY_COPY, SCOPY_DROP_SOURCE, SLOT_BEATS, WEV_ERASE_START,
                     WEV_PROGRAM_FAIL, WEV_PROGRAM_PASS, WEV_RESERVE_CANCEL, WbufTb)

# Each test stops with a failure if the simulation runs past its cycle budget.
WATCHDOG_UNIT = "us"


def chunk_id(die, chunk):
    return (die << 10) | chunk


async def program_word_lines(tb, window, ops, first_wl, count, full=False):
    """Reserve, fill and pass `count` word lines in order; return their slots."""
    slots = {}
    for step in range(count):
        op = ops.pop(0)
        wl = first_wl + step
        slots[wl] = tb.reserve_wl(op, window, wl)
        for slot in slots[wl]:
            if full:
                tb.fill(slot, list(range(SLOT_BEATS)))
            else:
                tb.short_fill(slot)
        assert not await tb.wait_fill(op)
        tb.send_event(WEV_PROGRAM_PASS, op, window)
    return slots


@cocotb.test(timeout_time=400, timeout_unit=WATCHDOG_UNIT)
async def free_list_after_reset(dut):
    """Every slot leaves the free list once, in order."""
    tb = WbufTb(dut, seed=1)
    await tb.start()
    await tb.wait_init()
    assert list(tb.pool) == list(range(len(tb.pool)))
    await tb.cycles(2)
    assert int(dut.wbuf_vector_free_count.value) == 0
    await tb.finish()


@cocotb.test(timeout_time=1500, timeout_unit=WATCHDOG_UNIT)
async def word_lines_become_safe(dut):
    """A chunk written to the end: ring hits, safety drops, readers across them, release at WP 768."""
    tb = WbufTb(dut, seed=2)
    await tb.start()
    await tb.wait_init()
    window, chunk = 5, chunk_id(3, 17)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    ops = list(range(100, 200))

    # the first word lines carry data, checked on the encoder path
    for wl in range(3):
        op = ops.pop(0)
        slots = tb.reserve_wl(op, window, wl)
        for slot in slots:
            tb.fill(slot, list(range(SLOT_BEATS)))
        assert not await tb.wait_fill(op)
        for index in (0, 5, 11):
            for cw in range(4):
                tb.enc_read(op, index, cw, slots[index])
        await tb.wait_for(lambda: not tb.enc_reads and tb.enc_rd.idle, what="encoder reads")
        tb.send_event(WEV_PROGRAM_PASS, op, window)
        await tb.cycles(80)
        for sector in range(0, 12 * (wl + 2), 5):
            tb.send_lookup(window, chunk, sector)
        tb.send_lookup(window, chunk ^ 1, 3)
        await tb.cycles(60)

    # readers keep their slots across the safety drop of their word line
    await tb.wait_for(lambda: not tb.lookups and tb.lookup.idle, what="lookups")
    tb.answers.clear()
    for sector in (0, 7, 13):
        tb.send_lookup(window, chunk, sector)
    await tb.wait_for(lambda: len(tb.answers) == 3, what="reader lookups")
    held = [answer["slot"] for answer in tb.answers if answer["hit"]]
    assert len(held) == 3, tb.answers

    for wl in range(3, WL_PER_CHUNK):
        op = ops.pop(0)
        for slot in tb.reserve_wl(op, window, wl):
            tb.short_fill(slot)
        assert not await tb.wait_fill(op)
        tb.send_event(WEV_PROGRAM_PASS, op, window)
        if wl % 7 == 0:
            tb.send_lookup(window, chunk, 12 * wl - 1)
    await tb.wait_for(lambda: window in tb.releases, what="window release at WP 768")
    await tb.cycles(500)
    for slot in held:
        tb.dma_rd.queue.append({"slot": slot, "ctx": 0})
    await tb.wait_for(lambda: not tb.dma_reads and tb.dma_rd.idle, what="buffer reads")
    for slot in held:
        tb.drop.queue.append({"slot": slot})
    await tb.finish()
    assert tb.model.hits > 0 and tb.model.misses > 0


@cocotb.test(timeout_time=3000, timeout_unit=WATCHDOG_UNIT)
async def lookup_meets_safety_drop(dut):
    """A lookup of a sector whose word line turns safe, at every offset around the pass that does it."""
    tb = WbufTb(dut, seed=3)
    await tb.start()
    await tb.wait_init()
    ops = list(range(300, 700))
    window = 9
    for round_number, offset in enumerate(range(-3, 30)):
        chunk = chunk_id(1, 100 + round_number)
        tb.attach.queue.append({"window": window, "chunk": chunk})
        await program_word_lines(tb, window, ops, 0, 3)
        op = ops.pop(0)
        for slot in tb.reserve_wl(op, window, 3):
            tb.short_fill(slot)
        assert not await tb.wait_fill(op)
        await tb.cycles(100)

        # word line 0 becomes safe when word line 3 passes
        sector = tb.rng.randrange(SECTORS_PER_WL)
        if offset < 0:
            tb.send_lookup(window, chunk, sector)
            await tb.cycles(-offset)
            tb.send_event(WEV_PROGRAM_PASS, op, window)
        else:
            tb.send_event(WEV_PROGRAM_PASS, op, window)
            await tb.cycles(offset)
            tb.send_lookup(window, chunk, sector)
        await tb.wait_for(lambda: not tb.lookups and tb.lookup.idle, what="lookup answer")
        await tb.cycles(tb.rng.randrange(1, 40))
        answer = tb.last_answer
        if answer["hit"]:
            tb.drop.queue.append({"slot": answer["slot"]})
        tb.send_event(WEV_ERASE_START, 0, window)
        await tb.wait_for(lambda: window in tb.releases, what="release after erase start")
        tb.releases.remove(window)
    await tb.finish()
    assert tb.model.hits > 0 and tb.model.misses > 0


@cocotb.test(timeout_time=3000, timeout_unit=WATCHDOG_UNIT)
async def buffer_and_encoder_reads(dut):
    """Slot reads and codeword reads side by side, with backpressure on every stream."""
    tb = WbufTb(dut, seed=4)
    await tb.start()
    tb.set_backpressure(ready_rate=0.6, dram_pause=0.3)
    await tb.wait_init()
    window, chunk = 20, chunk_id(7, 3)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    ops = list(range(10, 20))
    slots = await program_word_lines(tb, window, ops, 0, 1, full=True)

    op = ops.pop(0)
    next_slots = tb.reserve_wl(op, window, 1)
    for slot in next_slots:
        tb.fill(slot, list(range(SLOT_BEATS)))
    assert not await tb.wait_fill(op)
    for sector in range(SECTORS_PER_WL):
        tb.send_lookup(window, chunk, sector)
    await tb.wait_for(lambda: not tb.lookups and tb.lookup.idle, what="lookups")
    for index in range(SECTORS_PER_WL):
        tb.dma_rd.queue.append({"slot": slots[0][index], "ctx": index})
        tb.enc_read(op, index, index % 4, next_slots[index])
    await tb.wait_for(lambda: not tb.dma_reads and tb.dma_rd.idle and not tb.enc_reads and tb.enc_rd.idle,
                      limit=60000, what="reads")
    for slot in slots[0]:
        tb.drop.queue.append({"slot": slot})
    tb.send_event(WEV_PROGRAM_PASS, op, window)
    tb.send_event(WEV_ERASE_START, 0, window)
    await tb.finish()
    assert tb.dma_reads_done == SECTORS_PER_WL and tb.enc_reads_done == SECTORS_PER_WL


async def window_life(tb, window, rounds, ops, chunks):
    """A window written by the host over several chunks, with failures and resets."""
    rng = tb.rng
    for _ in range(rounds):
        chunk = chunks.pop(0)
        tb.attach.queue.append({"window": window, "chunk": chunk})
        tb.open[window] = chunk
        next_wl = rng.choice([0, 0, rng.randrange(44, 62)])
        reserved = []
        broken = False
        while not broken and (reserved or next_wl < WL_PER_CHUNK) and rng.random() > 0.01:
            while len(reserved) < 2 and next_wl < WL_PER_CHUNK:
                op = ops.pop(0)
                for slot in tb.reserve_wl(op, window, next_wl):
                    if rng.random() < 0.03:
                        tb.fill(slot, list(range(rng.randrange(0, 3))), cancel=True)
                    else:
                        tb.short_fill(slot)
                reserved.append((op, next_wl))
                next_wl += 1
            op, wl = reserved[0]
            if await tb.wait_fill(op):
                # the program is dropped, and every later reserved word line with it
                for later_op, _ in reserved:
                    tb.send_event(WEV_RESERVE_CANCEL, later_op, window)
                reserved.clear()
                next_wl = wl
                continue
            await tb.cycles(rng.randrange(0, 30))
            if rng.random() < 0.02:
                tb.send_event(WEV_PROGRAM_FAIL, op, window)
                for later_op, _ in reserved[1:]:
                    tb.send_event(WEV_RESERVE_CANCEL, later_op, window)
                reserved.clear()
                broken = True
                break
            tb.send_event(WEV_PROGRAM_PASS, op, window)
            reserved.pop(0)
            tb.passed[window] = wl + 1
        # word lines still reserved when the chunk stops are dropped once filled
        for later_op, _ in reserved:
            await tb.wait_fill(later_op)
            tb.send_event(WEV_RESERVE_CANCEL, later_op, window)
        tb.open.pop(window)
        if tb.passed.get(window) != WL_PER_CHUNK or broken:
            await tb.cycles(rng.randrange(0, 50))
            tb.send_event(WEV_ERASE_START, 0, window)
        await tb.wait_for(lambda: window in tb.releases, limit=50000, what=f"release of window {window}")
        tb.releases.remove(window)
        tb.passed.pop(window, None)


async def readers(tb, stop):
    """Lookups near each open window's write pointer, some followed by a buffer read."""
    rng = tb.rng
    held = []
    while not stop() or held:
        if tb.open and not stop() and rng.random() < 0.3:
            window = rng.choice(list(tb.open))
            chunk = tb.open[window] if rng.random() < 0.95 else tb.open[window] ^ 2
            top = 12 * tb.passed.get(window, 0)
            sector = max(0, min(767, top + rng.randrange(-50, 12)))
            tb.send_lookup(window, chunk, sector)
        while tb.answers:
            answer = tb.answers.popleft()
            if answer["hit"]:
                held.append((tb.cycle + rng.randrange(0, 200), answer["slot"]))
        for release_at, slot in list(held):
            if tb.cycle >= release_at:
                held.remove((release_at, slot))
                if rng.random() < 0.1:
                    tb.dma_rd.queue.append({"slot": slot, "ctx": 0})
                    await tb.wait_for(lambda: not tb.dma_reads and tb.dma_rd.idle, limit=5000, what="buffer read")
                tb.drop.queue.append({"slot": slot})
        await tb.cycles(rng.randrange(1, 8))


@cocotb.test(timeout_time=20000, timeout_unit=WATCHDOG_UNIT)
async def random_interleavings(dut):
    """Fills, cancels, passes, failures, resets, lookups and drops on a few windows at once."""
    tb = WbufTb(dut, seed=5)
    await tb.start()
    tb.set_backpressure(ready_rate=0.8, dram_pause=0.2)
    tb.dma_wr.rate = 0.7
    await tb.wait_init()
    ops = list(range(1, 1024))
    chunks = [chunk_id(die, chunk) for die in range(4) for chunk in range(40, 50)]
    tb.rng.shuffle(chunks)
    lives = [cocotb.start_soon(window_life(tb, window, 3, ops, chunks)) for window in (0, 1, 127)]
    done = []
    reader = cocotb.start_soon(readers(tb, lambda: len(done) == len(lives)))
    for life in lives:
        await life
        done.append(life)
    await reader
    await tb.finish()
    assert tb.model.hits > 20 and tb.model.frees > 500, (tb.model.hits, tb.model.frees)


@cocotb.test(timeout_time=1500, timeout_unit=WATCHDOG_UNIT)
async def read_stream_rates(dut):
    """Slot reads and codeword reads each keep the DRAM read channel nearly busy on their own."""
    tb = WbufTb(dut, seed=6)
    await tb.start()
    await tb.wait_init()
    window, chunk = 30, chunk_id(2, 200)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    ops = list(range(40, 50))
    slots = await program_word_lines(tb, window, ops, 0, 1, full=True)
    op = ops.pop(0)
    next_slots = tb.reserve_wl(op, window, 1)
    for slot in next_slots:
        tb.fill(slot, list(range(SLOT_BEATS)))
    assert not await tb.wait_fill(op)
    for sector in range(SECTORS_PER_WL):
        tb.send_lookup(window, chunk, sector)
    await tb.wait_for(lambda: not tb.lookups and tb.lookup.idle, what="lookups")

    # slot reads alone: 12 slots of 256 beats
    start = tb.cycle
    for slot in slots[0]:
        tb.dma_rd.queue.append({"slot": slot, "ctx": 0})
    await tb.wait_for(lambda: not tb.dma_reads and tb.dma_rd.idle, what="slot reads")
    slot_cycles = tb.cycle - start

    # codeword reads alone: 48 codewords of 64 beats
    start = tb.cycle
    for index in range(SECTORS_PER_WL):
        for cw in range(4):
            tb.enc_read(op, index, cw, next_slots[index])
    await tb.wait_for(lambda: not tb.enc_reads and tb.enc_rd.idle, what="codeword reads")
    codeword_cycles = tb.cycle - start

    for slot in slots[0]:
        tb.drop.queue.append({"slot": slot})
    tb.send_event(WEV_PROGRAM_PASS, op, window)
    tb.send_event(WEV_ERASE_START, 0, window)
    await tb.finish()
    slot_rate = SECTORS_PER_WL * SLOT_BEATS / slot_cycles
    codeword_rate = SECTORS_PER_WL * 4 * 64 / codeword_cycles
    dut._log.info("read beats per cycle: slots %.3f, codewords %.3f", slot_rate, codeword_rate)
    assert slot_rate > 0.9 and codeword_rate > 0.8, (slot_rate, codeword_rate)


@cocotb.test(timeout_time=3000, timeout_unit=WATCHDOG_UNIT)
async def records_in_any_order(dut):
    """Word lines reserved with their sectors shuffled, then codeword reads, passes, lookups and drops."""
    tb = WbufTb(dut, seed=11)
    await tb.start()
    tb.set_backpressure(ready_rate=0.7, dram_pause=0.2)
    await tb.wait_init()
    window, chunk = 30, chunk_id(3, 17)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    ops = list(range(200, 210))
    slots = {}
    for wl, op in enumerate(ops):
        slots[op] = tb.reserve_wl(op, window, wl, shuffle=True)
        for slot in slots[op]:
            tb.short_fill(slot)
    for wl, op in enumerate(ops):
        assert not await tb.wait_fill(op)
        # codeword reads of the op race the sequencer's moves of the one before
        for index in tb.rng.sample(range(SECTORS_PER_WL), 4):
            tb.enc_read(op, index, tb.rng.randrange(4), slots[op][index])
        tb.send_event(WEV_PROGRAM_PASS, op, window)
    await tb.wait_for(lambda: not tb.enc_reads and tb.enc_rd.idle, limit=60000, what="codeword reads")
    # the last three word lines are still in the ring, the earlier ones safe
    for sector in range(12 * (len(ops) - 3), 12 * len(ops)):
        tb.send_lookup(window, chunk, sector)
    hits = await drop_hits(tb, 36)
    tb.send_event(WEV_ERASE_START, 0, window)
    await tb.finish()
    assert hits == 36 and tb.enc_reads_done == 4 * len(ops)


async def drop_hits(tb, count):
    """Wait for `count` lookup answers and give back the references of the hits."""
    await tb.wait_for(lambda: len(tb.answers) >= count, what="lookup answers")
    hits = 0
    for _ in range(count):
        answer = tb.answers.popleft()
        if answer["hit"]:
            tb.drop.queue.append({"slot": answer["slot"]})
            hits += 1
    return hits


@cocotb.test(timeout_time=3000, timeout_unit=WATCHDOG_UNIT)
async def op_ids_reused_at_done(dut):
    """Two op ids take turns over a whole chunk, each reserved again as soon as its done notice is out."""
    tb = WbufTb(dut, seed=7)
    await tb.start()
    tb.set_backpressure(ready_rate=0.8, dram_pause=0.1)
    await tb.wait_init()
    window, chunk = 40, chunk_id(5, 300)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    events = collections.Counter()
    free = [600, 601]
    in_flight = collections.deque()
    cancelled = set()
    next_wl = 0
    hits = 0

    def reserve_free_ops():
        nonlocal next_wl
        while free and next_wl < WL_PER_CHUNK:
            op = free.pop(0)
            # every fifth word line fails its fill once and is reserved again
            cancel = (next_wl % 5 == 4) and next_wl not in cancelled
            # backwards, so the last record an event reads is the first one written again
            for slot in tb.reserve_wl(op, window, next_wl, reverse=True):
                if cancel:
                    tb.fill(slot, [0, 1], cancel=True)
                else:
                    tb.short_fill(slot)
            if cancel:
                cancelled.add(next_wl)
            in_flight.append((op, next_wl))
            next_wl += 1

    def send(kind, op):
        tb.send_event(kind, op, window)
        events[op] += 1

    reserve_free_ops()
    while in_flight:
        op, wl = in_flight.popleft()
        finished = [op]
        passed = not await tb.wait_fill(op)
        if passed:
            send(WEV_PROGRAM_PASS, op)
        else:
            send(WEV_RESERVE_CANCEL, op)
            for later_op, _ in in_flight:
                await tb.wait_fill(later_op)
                send(WEV_RESERVE_CANCEL, later_op)
                finished.append(later_op)
            in_flight.clear()
            next_wl = wl
        for done_op in finished:
            await tb.wait_done(done_op, events[done_op])
            free.append(done_op)
            reserve_free_ops()
        if passed and wl < WL_PER_CHUNK - 1:
            # the word line just passed is in the ring with the slots reserved for it
            for sector in tb.rng.sample(range(SECTORS_PER_WL), 3):
                tb.send_lookup(window, chunk, 12 * wl + sector)
            hits += await drop_hits(tb, 3)
    await tb.wait_for(lambda: window in tb.releases, what="window release at WP 768")
    await tb.finish()
    assert hits > 50 and len(cancelled) > 5, (hits, cancelled)


@cocotb.test(timeout_time=2500, timeout_unit=WATCHDOG_UNIT)
async def erase_after_release(dut):
    """An erase start behind the release at WP 768 does nothing, and a pass behind an erase start only drops."""
    tb = WbufTb(dut, seed=8)
    await tb.start()
    await tb.wait_init()
    window, chunk = 50, chunk_id(6, 500)
    ops = list(range(700, 800))
    tb.attach.queue.append({"window": window, "chunk": chunk})
    await program_word_lines(tb, window, ops, 0, WL_PER_CHUNK)
    await tb.wait_for(lambda: window in tb.releases, what="window release at WP 768")
    tb.releases.remove(window)
    tb.send_event(WEV_ERASE_START, 0, window)
    await tb.cycles(400)
    assert window not in tb.releases, "window released twice"

    # the window serves the next chunk, whose erase overtakes its last pass
    chunk = chunk_id(6, 501)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    await program_word_lines(tb, window, ops, 0, 3)
    op = ops.pop(0)
    for slot in tb.reserve_wl(op, window, 3):
        tb.short_fill(slot)
    assert not await tb.wait_fill(op)
    await tb.cycles(100)
    tb.send_event(WEV_ERASE_START, 0, window)
    tb.send_event(WEV_PROGRAM_PASS, op, window)
    await tb.wait_for(lambda: window in tb.releases, what="release after erase start")
    tb.releases.remove(window)
    await tb.wait_done(op)
    for sector in range(0, 48, 5):
        tb.send_lookup(window, chunk, sector)
    assert await drop_hits(tb, 10) == 0
    await tb.cycles(400)
    assert window not in tb.releases, "window released twice"
    await tb.finish()


@cocotb.test(timeout_time=2500, timeout_unit=WATCHDOG_UNIT)
async def release_requests(dut):
    """An attach to the chunk that holds the window releases it, whether it is empty or holds unsafe word lines."""
    tb = WbufTb(dut, seed=9)
    await tb.start()
    await tb.wait_init()
    ops = list(range(900, 950))

    # a free chunk whose first word line failed: the window holds nothing
    window, chunk = 60, chunk_id(0, 10)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    op = ops.pop(0)
    for slot in tb.reserve_wl(op, window, 0):
        tb.fill(slot, [0], cancel=True)
    assert await tb.wait_fill(op)
    tb.send_event(WEV_RESERVE_CANCEL, op, window)
    await tb.wait_done(op)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    await tb.wait_for(lambda: window in tb.releases, what="release of the empty window")
    tb.releases.remove(window)

    # an offline chunk: three unsafe word lines stay pinned until its reset
    window, chunk = 61, chunk_id(0, 11)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    await program_word_lines(tb, window, ops, 0, 5)
    op = ops.pop(0)
    for slot in tb.reserve_wl(op, window, 5):
        tb.short_fill(slot)
    assert not await tb.wait_fill(op)
    tb.send_event(WEV_PROGRAM_FAIL, op, window)
    await tb.wait_done(op)
    for sector in (24, 40, 59):
        tb.send_lookup(window, chunk, sector)
    assert await drop_hits(tb, 3) == 3
    tb.attach.queue.append({"window": window, "chunk": chunk})
    await tb.wait_for(lambda: window in tb.releases, what="release of the offline chunk's window")
    tb.releases.remove(window)
    for sector in (24, 40, 59):
        tb.send_lookup(window, chunk, sector)
    assert await drop_hits(tb, 3) == 0

    # the window then serves another chunk as usual
    chunk = chunk_id(1, 12)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    await program_word_lines(tb, window, ops, 0, 2)
    await tb.cycles(100)
    tb.send_lookup(window, chunk, 13)
    assert await drop_hits(tb, 1) == 1
    tb.send_event(WEV_ERASE_START, 0, window)
    await tb.wait_for(lambda: window in tb.releases, what="release after erase start")
    await tb.finish()



@cocotb.test(timeout_time=2500, timeout_unit=WATCHDOG_UNIT)
async def late_ends_after_window_reuse(dut):
    """Programs of an offline chunk end after its window was released and attached to another chunk."""
    tb = WbufTb(dut, seed=14)
    await tb.start()
    await tb.wait_init()
    ops = list(range(960, 1000))
    window, old = 62, chunk_id(3, 20)

    # THE OLD CHUNK HOLDS THREE UNSAFE WORD LINES AND THREE PROGRAMS STILL OPEN
    tb.attach.queue.append({"window": window, "chunk": old})
    await program_word_lines(tb, window, ops, 0, 5)
    late = []
    for wl in (5, 6, 7):
        op = ops.pop(0)
        for slot in tb.reserve_wl(op, window, wl):
            tb.short_fill(slot)
        assert not await tb.wait_fill(op)
        late.append(op)

    # THE RESET OF THE OFFLINE CHUNK RELEASES THE WINDOW
    tb.attach.queue.append({"window": window, "chunk": old})
    await tb.wait_for(lambda: window in tb.releases, what="release of the offline chunk's window")
    tb.releases.remove(window)

    # A PASS BEFORE THE NEW ATTACH, THEN A NEW CHUNK ON THE SAME WINDOW
    tb.send_event(WEV_PROGRAM_PASS, late[0], window, old)
    await tb.wait_done(late[0])
    new = chunk_id(3, 21)
    tb.attach.queue.append({"window": window, "chunk": new})
    slots = await program_word_lines(tb, window, ops, 0, 2)

    # A PASS, A FAILURE AND AN ERASE START OF THE OLD CHUNK AFTER IT
    tb.send_event(WEV_PROGRAM_PASS, late[1], window, old)
    tb.send_event(WEV_PROGRAM_FAIL, late[2], window, old)
    tb.send_event(WEV_ERASE_START, 0, window, old)
    await tb.wait_done(late[2])
    await tb.cycles(100)
    assert window not in tb.releases, "the old chunk's erase start released the new chunk's window"

    # THE NEW CHUNK'S RING AND SAFETY ARE ITS OWN
    for sector in range(0, 2 * SECTORS_PER_WL, 5):
        tb.send_lookup(window, new, sector)
    await tb.wait_for(lambda: len(tb.answers) >= 5, what="lookup answers")
    for sector in range(0, 2 * SECTORS_PER_WL, 5):
        answer = tb.answers.popleft()
        wl, index = divmod(sector, SECTORS_PER_WL)
        assert answer["hit"] and answer["slot"] == slots[wl][index], (sector, answer)
        tb.drop.queue.append({"slot": answer["slot"]})
    await program_word_lines(tb, window, ops, 2, 2)
    tb.send_event(WEV_ERASE_START, 0, window, new)
    await tb.wait_for(lambda: window in tb.releases, what="release after the new chunk's erase start")
    tb.releases.remove(window)
    await tb.finish()

async def watch_idle_with_writes(tb, failures):
    """Flag wbuf_regs_idle while a DRAM write burst is still without its response."""
    dut = tb.dut
    outstanding = 0
    history = collections.deque([0, 0], maxlen=2)
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        # idle is registered, so it answers for the state of two samples back
        if int(dut.wbuf_regs_idle.value) and history[0] and not failures:
            failures.append(f"cycle {tb.cycle}: idle with {history[0]} write bursts unanswered")
        if int(dut.m_dram_awvalid.value) and int(dut.m_dram_awready.value):
            outstanding += 1
        if int(dut.m_dram_bvalid.value) and int(dut.m_dram_bready.value):
            outstanding -= 1
        history.append(outstanding)


@cocotb.test(timeout_time=1500, timeout_unit=WATCHDOG_UNIT)
async def idle_waits_for_write_responses(dut):
    """Idle stays low while a write burst waits for its response, with responses held back for long runs."""
    tb = WbufTb(dut, seed=10)
    await tb.start()
    await tb.wait_init()
    failures = []
    watcher = cocotb.start_soon(watch_idle_with_writes(tb, failures))
    rng = random.Random(10)

    def response_pauses():
        while True:
            yield from [True] * rng.randrange(20, 80)
            yield False

    tb.ram.write_if.b_channel.set_pause_generator(response_pauses())
    window, chunk = 70, chunk_id(1, 100)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    ops = list(range(200, 210))
    await program_word_lines(tb, window, ops, 0, 2)
    op = ops.pop(0)
    for slot in tb.reserve_wl(op, window, 2):
        tb.fill(slot, list(range(tb.rng.randrange(1, 40))))
        await tb.wait_for(lambda: tb.dma_wr.idle, what="fill beats")
        await tb.cycles(tb.rng.randrange(0, 100))
    assert not await tb.wait_fill(op)
    tb.send_event(WEV_PROGRAM_PASS, op, window)
    tb.send_event(WEV_ERASE_START, 0, window)
    await tb.finish()
    watcher.cancel()
    assert not failures, failures[0]


@cocotb.test(timeout_time=1500, timeout_unit=WATCHDOG_UNIT)
async def attaches_back_to_back(dut):
    """Two window attaches in a row are taken at once, when the buffer is idle and behind a pass."""
    tb = WbufTb(dut, seed=11)
    await tb.start()
    await tb.wait_init()
    taken = []
    forward = tb.attach.on_accept

    def on_attach(cycle, item):
        taken.append(cycle)
        forward(cycle, item)

    tb.attach.on_accept = on_attach
    chunks = {80: chunk_id(2, 30), 81: chunk_id(2, 31), 82: chunk_id(3, 30), 83: chunk_id(3, 31)}
    ops = list(range(300, 320))

    # an idle buffer
    for window in (80, 81):
        tb.attach.queue.append({"window": window, "chunk": chunks[window]})
    await tb.wait_for(lambda: tb.attach.idle, what="attaches")
    assert taken[1] == taken[0] + 1, f"attaches taken in cycles {taken}"

    # behind a pass, while the sequencer moves the word line into the ring
    await program_word_lines(tb, 80, ops, 0, 1)
    op = ops.pop(0)
    for slot in tb.reserve_wl(op, 80, 1):
        tb.short_fill(slot)
    assert not await tb.wait_fill(op)
    taken.clear()
    tb.send_event(WEV_PROGRAM_PASS, op, 80)
    await tb.wait_for(lambda: tb.event.idle, what="pass event")
    for window in (82, 83):
        tb.attach.queue.append({"window": window, "chunk": chunks[window]})
    await tb.wait_for(lambda: tb.attach.idle, what="attaches behind the pass")
    assert taken[1] == taken[0] + 1, f"attaches taken in cycles {taken}"

    # every window serves its chunk afterwards
    for window in (81, 82, 83):
        await program_word_lines(tb, window, ops, 0, 1)
    await tb.cycles(400)
    for window in chunks:
        tb.send_lookup(window, chunks[window], 5)
    assert await drop_hits(tb, len(chunks)) == len(chunks)
    for window in chunks:
        tb.send_event(WEV_ERASE_START, 0, window)
    await tb.finish()


@cocotb.test(timeout_time=3000, timeout_unit=WATCHDOG_UNIT)
async def copies_into_reserved_slots(dut):
    """Copy destinations filled slot to slot and by codewords, a source drop, and a cancelled destination."""
    tb = WbufTb(dut, seed=12)
    await tb.start()
    tb.set_backpressure(ready_rate=0.7, dram_pause=0.2)
    await tb.wait_init()
    window, chunk = 30, chunk_id(2, 9)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    ops = list(range(40, 60))
    sources = (await program_word_lines(tb, window, ops, 0, 1, full=True))[0]
    await tb.cycles(200)

    # readers on four sectors of the unsafe word line 0
    tb.answers.clear()
    for sector in range(4):
        tb.send_lookup(window, chunk, sector)
    await tb.wait_for(lambda: len(tb.answers) == 4, what="source lookups")
    assert all(answer["hit"] for answer in tb.answers), tb.answers

    # word line 1: three slots copied inside the buffer, the rest by codewords in any order
    op = ops.pop(0)
    dests = tb.reserve_wl(op, window, 1)
    await tb.wait_for(lambda: not tb.awaiting_reserve, what="reservations")
    for index in range(3):
        tb.slot_copy.queue.append({"kind": SCOPY_COPY, "source": sources[index], "dest": dests[index]})
    tb.slot_copy.queue.append({"kind": SCOPY_DROP_SOURCE, "source": sources[3], "dest": 0})
    for slot in dests[3:]:
        order = list(range(4))
        tb.rng.shuffle(order)
        for position, cw in enumerate(order):
            for beat in range(CW_BEATS):
                last = position == 3 and beat == CW_BEATS - 1
                tb.copy_wr.queue.append({"slot": slot, "beat": cw * CW_BEATS + beat,
                                         "data": tb.rng.getrandbits(128), "last": int(last), "cancel": 0})
    assert not await tb.wait_fill(op)
    assert not tb.fill_copy_source[op]
    for index in range(SECTORS_PER_WL):
        tb.dma_rd.queue.append({"slot": dests[index], "ctx": 0})
    await tb.wait_for(lambda: not tb.dma_reads and tb.dma_rd.idle, limit=60000, what="destination reads")
    tb.send_event(WEV_PROGRAM_PASS, op, window)

    # word line 2: host fills and one destination whose source failed
    op = ops.pop(0)
    dests = tb.reserve_wl(op, window, 2)
    for slot in dests[:-1]:
        tb.fill(slot, list(range(SLOT_BEATS)))
    await tb.wait_for(lambda: not tb.awaiting_reserve, what="reservations")
    tb.slot_copy.queue.append({"kind": SCOPY_CANCEL_DEST, "source": 0, "dest": dests[-1]})
    assert await tb.wait_fill(op)
    assert tb.fill_copy_source[op]
    tb.send_event(WEV_RESERVE_CANCEL, op, window)

    tb.send_event(WEV_ERASE_START, 0, window)
    await tb.wait_for(lambda: window in tb.releases, what="release after erase start")
    await tb.finish()


@cocotb.test(timeout_time=6000, timeout_unit=WATCHDOG_UNIT)
async def cancels_among_slot_copies(dut):
    """Destination cancels taken while slot copy reads are in flight, with host fills and NAND copy data
    holding the write port."""
    tb = WbufTb(dut, seed=13)
    await tb.start()
    tb.set_backpressure(ready_rate=0.6, dram_pause=0.4)
    await tb.wait_init()
    window, chunk = 40, chunk_id(3, 12)
    tb.attach.queue.append({"window": window, "chunk": chunk})
    ops = list(range(60, 80))
    sources = (await program_word_lines(tb, window, ops, 0, 1, full=True))[0]
    await tb.cycles(200)

    for round_index in range(4):
        # a reader reference on each source a copy drops at its end
        tb.answers.clear()
        for sector in range(SECTORS_PER_WL // 2):
            tb.send_lookup(window, chunk, sector)
        await tb.wait_for(lambda: len(tb.answers) == SECTORS_PER_WL // 2, what="source lookups")
        assert all(answer["hit"] for answer in tb.answers), tb.answers

        # copies and cancels alternate on one word line, host fills and NAND copy beats on another
        op = ops.pop(0)
        dests = tb.reserve_wl(op, window, 1 + 2 * round_index)
        other_op = ops.pop(0)
        others = tb.reserve_wl(other_op, window, 2 + 2 * round_index)
        await tb.wait_for(lambda: not tb.awaiting_reserve, what="reservations")
        for slot in others[:SECTORS_PER_WL // 2]:
            tb.fill(slot, list(range(SLOT_BEATS)))
        for slot in others[SECTORS_PER_WL // 2:]:
            for beat in range(SLOT_BEATS):
                tb.copy_wr.queue.append({"slot": slot, "beat": beat, "data": tb.rng.getrandbits(128),
                                         "last": int(beat == SLOT_BEATS - 1), "cancel": 0})
        for index in range(SECTORS_PER_WL // 2):
            tb.slot_copy.queue.append({"kind": SCOPY_COPY, "source": sources[index], "dest": dests[2 * index]})
            tb.slot_copy.queue.append({"kind": SCOPY_CANCEL_DEST, "source": 0, "dest": dests[2 * index + 1]})
        assert await tb.wait_fill(op)
        assert not await tb.wait_fill(other_op)
        tb.send_event(WEV_RESERVE_CANCEL, op, window)
        tb.send_event(WEV_RESERVE_CANCEL, other_op, window)

    tb.send_event(WEV_ERASE_START, 0, window)
    await tb.wait_for(lambda: window in tb.releases, what="release after erase start")
    await tb.finish()
