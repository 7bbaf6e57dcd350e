from . import bch
from .config import (CODEWORD_BYTES, CODEWORD_DATA_BYTES, MARK_COLUMN, PAGES_PER_WORDLINE, SECTORS_PER_PAGE,
                     SECTORS_PER_WORDLINE, SECTOR_RAW_BYTES, WORDLINES_PER_BLOCK)

PADDING_COLUMN = MARK_COLUMN + 2
SIGNATURE = b"RECD"
BITMAP_BYTES = 128
GENERATION_BYTE = BITMAP_BYTES + len(SIGNATURE)
MASK_BYTE = GENERATION_BYTE + 4
MASK_BYTES = 16
ZERO_CODEWORD = bch.encode_codeword(bytes(CODEWORD_DATA_BYTES))
# A record page latches its first codeword and the two mark words only.
RECORD_DATA_WORDS = CODEWORD_BYTES // 2 + 2


def mark_set(content, column):
    if content is None:
        return False
    mark = content[column] | (content[column + 1] << 8)
    return 16 - bin(mark).count("1") >= 8


def is_padding(content):
    return mark_set(content, PADDING_COLUMN)


def newer(first, second):
    return 1 <= (first - second) % 256 <= 127


def bit_set(data, first, count):
    return frozenset(8 * index + bit for index in range(count) for bit in range(8) if data[first + index] >> bit & 1)


def parse(data):
    """Chunk numbers, generation and retired units held by a record codeword, or None."""
    if bytes(data[BITMAP_BYTES:GENERATION_BYTE]) != SIGNATURE:
        return None
    return bit_set(data, 0, BITMAP_BYTES), data[GENERATION_BYTE], bit_set(data, MASK_BYTE, MASK_BYTES)


def last_programmed(die, block, plane):
    programmed = [mark_set(die.page_content(block, plane, PAGES_PER_WORDLINE * wordline), MARK_COLUMN)
                  for wordline in range(WORDLINES_PER_BLOCK)]
    return (programmed.index(False) if False in programmed else WORDLINES_PER_BLOCK) - 1


def media_copies(die):
    """Every valid record copy that the rebuild reads from the two record blocks of a die."""
    record_block = die.blocks - 1
    copies = []
    for plane in (0, 1):
        if (record_block, plane) in die.bad_blocks:
            continue
        last = last_programmed(die, record_block, plane)
        # Only the last record program can have been cut short, so the word
        # line below it stands in when it does not decode.
        for wordline in (last, last - 1):
            if wordline < 0:
                break
            content = die.page_content(record_block, plane, PAGES_PER_WORDLINE * wordline)
            raw = bytes(content[:CODEWORD_BYTES])
            if bch.is_codeword(raw):
                parsed = parse(raw[:CODEWORD_DATA_BYTES])
                if parsed is not None:
                    copies.append(parsed)
                break
    return copies


def media_record(die):
    """The record that the rebuild must take from the two record blocks of a die."""
    best = None
    for bits, generation, _ in media_copies(die):
        if best is None or newer(generation, best[1]):
            best = (bits, generation)
    return set() if best is None else set(best[0])


def media_retired(die):
    """Units retired by the masks of every valid copy of a die."""
    units = set()
    for _, _, mask in media_copies(die):
        units |= mask
    return units


class MediaPrograms:
    """Checks programs that carry no host data: record writes and padding."""

    def __init__(self, env):
        self.env = env
        self.records = []     # (unit, bits, generation, cycle, passed)
        self.masks = []       # (unit, retired die mask, cycle)
        self.paddings = []    # (chunk index, word line, passed, cycle)

    def check(self, die, block, plane, wordline, datas, passed, cycle):
        """True when the program was a record write or padding, after checking it."""
        padding = [is_padding(content) for content in datas]
        if block == self.env.build.record_block:
            if any(padding):
                self.env.fail(f"{die.name}: record program of word line {wordline} plane {plane} with the "
                              f"padding mark")
            self._check_record(die, plane, wordline, datas, passed, cycle)
            return True
        if not any(padding):
            return False
        if not all(padding):
            self.env.fail(f"{die.name}: word line {wordline} of block {block} plane {plane} has the padding mark "
                          f"on some pages only")
        for page, content in enumerate(datas):
            for slot in range(SECTORS_PER_PAGE):
                for codeword in range(4):
                    column = slot * SECTOR_RAW_BYTES + codeword * CODEWORD_BYTES
                    if bytes(content[column:column + CODEWORD_BYTES]) != ZERO_CODEWORD:
                        self.env.fail(f"{die.name}: padding page {3 * wordline + page} of block {block} plane "
                                      f"{plane} holds other than zero data with its parity")
        index = (die.channel * self.env.build.dies + die.lun) * self.env.build.chunks + 2 * block + plane
        chunk = self.env.model.chunk(index)
        first = chunk.wp // SECTORS_PER_WORDLINE
        if chunk.pending or not first <= wordline <= min(first + 2, WORDLINES_PER_BLOCK - 1):
            self.env.fail(f"{die.name}: padding program of chunk {index} word line {wordline}, "
                          f"with {chunk.describe()}")
        expected = self.env.model.padding_expected
        if expected and (index, wordline) not in expected:
            self.env.fail(f"{die.name}: padding program of chunk {index} word line {wordline}, which the shutdown "
                          f"did not ask for (expected {sorted(expected)[:8]})")
        if self.env.model.unit_of(index) in self.env.model.offline_units:
            self.env.fail(f"{die.name}: padding program of chunk {index} word line {wordline} after the die's busy "
                          f"timeout")
        # A padding program that the die stays busy on ends as timed out.
        passed = passed and not self.env.model.die_lost(chunk)
        expected.discard((index, wordline))
        self.paddings.append((index, wordline, passed, cycle))
        self.env.model.padding_ended(index, wordline, passed)
        return True

    def _check_record(self, die, plane, wordline, datas, passed, cycle):
        env = self.env
        unit = die.channel * env.build.dies + die.lun
        copies = set()
        for page, content in enumerate(datas):
            number = PAGES_PER_WORDLINE * wordline + page
            raw = bytes(content[:CODEWORD_BYTES])
            if not bch.is_codeword(raw):
                env.fail(f"{die.name}: record page {number} has parity that differs from the reference encoder")
            parsed = parse(raw[:CODEWORD_DATA_BYTES])
            if parsed is None or any(raw[GENERATION_BYTE + 1:MASK_BYTE]) or any(
                    raw[MASK_BYTE + MASK_BYTES:CODEWORD_DATA_BYTES]):
                env.fail(f"{die.name}: record page {number} does not hold the record layout in its first codeword")
            copies.add(parsed)
            if any(byte != 0xFF for byte in content[CODEWORD_BYTES:MARK_COLUMN]):
                env.fail(f"{die.name}: record page {number} is not erased past its first codeword")
            if not mark_set(content, MARK_COLUMN):
                env.fail(f"{die.name}: record page {number} programmed without the mark")
            words = die.data_words.get((env.build.record_block, plane, number))
            if words != RECORD_DATA_WORDS:
                env.fail(f"{die.name}: record page {number} latched {words} data words, expected "
                         f"{RECORD_DATA_WORDS} (its first codeword and the marks)")
        if len(copies) != 1:
            env.fail(f"{die.name}: the three pages of record word line {wordline} differ")
        bits, generation, mask = copies.pop()
        allowed = env.model.recorded.get(unit, set())
        if not bits <= allowed:
            env.fail(f"{die.name}: record holds chunks {sorted(bits - allowed)}, which never went offline at run "
                     f"time")
        previous = [record for record in self.records if record[0] == unit]
        # A failed record program is written again in the other block with
        # the same bitmap, as the same record.
        retry = previous and not previous[-1][4] and (bits, generation) == previous[-1][1:3]
        if previous and not retry and generation != (previous[-1][2] + 1) % 256:
            env.fail(f"{die.name}: record generation {generation} follows {previous[-1][2]}")
        self._check_mask(die, unit, mask)
        self.records.append((unit, bits, generation, cycle, passed))
        self.masks.append((unit, mask, cycle))

    def _check_mask(self, die, unit, mask):
        env = self.env
        model = env.model
        if unit in model.offline_units:
            env.fail(f"{die.name}: record program reached the die after its busy timeout")
        # A die whose op is stuck can time out before the model hears of it,
        # during the rebuild too, so it may already be in the mask. The mask
        # never loses a unit, because every write carries the whole mask.
        held = {other.channel * env.build.dies + other.lun for other in env.nand.all_dies()
                if other.stuck_kinds or any(trigger.fired for trigger in other.stuck_triggers)}
        allowed = model.retired | model.stuck_units | held
        floor = model.mask_floor
        if not mask <= allowed:
            env.fail(f"{die.name}: record mask holds units {sorted(mask - allowed)}, which never timed out")
        if not floor <= mask:
            env.fail(f"{die.name}: record mask lacks retired units {sorted(floor - mask)}")
        if unit in mask:
            env.fail(f"{die.name}: record mask holds the die that the record is written to")
        model.mask_floor = floor | mask

    def last_record(self, unit):
        records = [record for record in self.records if record[0] == unit]
        return set(records[-1][1]) if records else None
