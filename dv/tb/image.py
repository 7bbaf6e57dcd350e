import functools
import random

from . import bch
from .config import (CODEWORD_BYTES, MARK_COLUMN, PAGES_PER_WORDLINE, PAGE_BYTES, SECTORS_PER_PAGE,
                     SECTORS_PER_WORDLINE, SECTOR_RAW_BYTES)


def sector_pattern(*key):
    """4 KiB of data that depends only on the key."""
    return random.Random(repr(key)).randbytes(4096)


class MediaImage:
    """Pages written before the test, as a factory image would hold them.

    Each chunk of the image holds its first word lines, programmed as the
    controller would program them, with BCH parity from the reference
    encoder. Pages are built when a die first reads them.
    """

    def __init__(self, seed):
        self.seed = seed
        self.wordlines = {}
        self.erased_sectors = set()

    def add_chunk(self, channel, lun, chunk, wordlines):
        self.wordlines[(channel, lun, chunk)] = wordlines

    def chunks_of(self, channel, lun):
        return [chunk for (group, pu, chunk) in self.wordlines if group == channel and pu == lun]

    def sector_data(self, channel, lun, chunk, sector):
        if sector >= SECTORS_PER_WORDLINE * self.wordlines.get((channel, lun, chunk), 0):
            return None
        return sector_pattern(self.seed, channel, lun, chunk, sector)

    def __call__(self, channel, lun, block, plane, page):
        chunk = 2 * block + plane
        wordlines = self.wordlines.get((channel, lun, chunk), 0)
        if page >= PAGES_PER_WORDLINE * wordlines:
            return None
        return self._page(channel, lun, chunk, page)

    @functools.lru_cache(maxsize=512)
    def _page(self, channel, lun, chunk, page):
        content = bytearray([0xFF]) * PAGE_BYTES
        wordline, index = divmod(page, PAGES_PER_WORDLINE)
        for slot in range(SECTORS_PER_PAGE):
            sector = wordline * SECTORS_PER_WORDLINE + index * SECTORS_PER_PAGE + slot
            if (channel, lun, chunk, sector) in self.erased_sectors:
                continue
            raw = bch.encode_sector(self.sector_data(channel, lun, chunk, sector))
            content[slot * SECTOR_RAW_BYTES:(slot + 1) * SECTOR_RAW_BYTES] = raw
        content[MARK_COLUMN:MARK_COLUMN + 2] = b"\x00\x00"
        return bytes(content)


assert SECTOR_RAW_BYTES == 4 * CODEWORD_BYTES
