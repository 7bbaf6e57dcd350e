import cocotb

from wbuf_model import SECTORS_PER_WL, WL_PER_CHUNK
from wbuf_tb import (SLOT_BEATS, WEV_ERASE_START, WEV_PROGRAM_FAIL, WEV_PROGRAM_PASS, WEV_RESERVE_CANCEL, WbufTb)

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
    """Every slot leaves the free list once, in order, and returned slots come back."""
    tb = WbufTb(dut, seed=1)
    await tb.start()
    await tb.wait_init()
    assert list(tb.pool) == list(range(len(tb.pool)))
    await tb.cycles(2)
    assert int(dut.wbuf_vector_free_count.value) == 0

    returned = [tb.pool.popleft() for _ in range(5)]
    for slot in returned:
        tb.slot_return.queue.append({"slot": slot})
    await tb.wait_for(lambda: list(tb.pool)[-5:] == returned, what="returned slots")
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
