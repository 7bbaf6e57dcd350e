import collections
import dataclasses

from . import bch, coverage
from .config import (BLOCKS_PER_PLANE, CODEWORDS_PER_SECTOR, CODEWORD_BYTES, MARKER_COLUMN, MARK_COLUMN,
                     NAND_CHANGE_COLUMN_1, NAND_CHANGE_COLUMN_2, NAND_CHANGE_WRITE_COLUMN, NAND_ERASE_1, NAND_ERASE_2, NAND_FEATURE_READ_OFFSET,
                     NAND_PROGRAM_1, NAND_PROGRAM_2, NAND_PROGRAM_PAGE_NEXT, NAND_PROGRAM_PLANE_NEXT, NAND_READ_1,
                     NAND_READ_2, NAND_SET_FEATURES, NAND_STATUS_ENHANCED, PAGES_PER_BLOCK, PAGES_PER_WORDLINE,
                     PAGE_BYTES, PAGE_PROGRAM_BYTES, SECTORS_PER_PAGE, SECTOR_RAW_BYTES)
from .ticker import Port

FOREVER = 1 << 62
CORRECTABLE_BITS = 40
STATUS_FAIL = 0x01
STATUS_PLANE0_FAIL = 0x04
STATUS_PLANE1_FAIL = 0x08
STATUS_ARDY = 0x20
STATUS_RDY = 0x40
ERASED_PAGE = bytes([0xFF]) * PAGE_BYTES
STROBES = (1 << 26) | (1 << 27)
OUTPUT_ENABLE = 1 << 28


@dataclasses.dataclass
class StuckTrigger:
    """Busy for `cycles` (forever by default) on the next op of a kind that matches."""

    kind: str
    match: object = None
    cycles: int = None
    fired_cycle: int = None
    detail: object = None

    @property
    def fired(self):
        return self.fired_cycle is not None


@dataclasses.dataclass
class DieTiming:
    read: int = 100          # tR
    program: int = 400       # tPROG
    erase: int = 600         # tBERS
    feature: int = 8         # tFEAT


def codeword_column(sector, codeword):
    return SECTOR_RAW_BYTES * sector + CODEWORD_BYTES * codeword


@dataclasses.dataclass
class Operation:
    """One program or erase as the die started it, one target per plane."""
    kind: str
    cycle: int
    targets: tuple      # (block, plane, word line or None, passed)

    @property
    def paired(self):
        return len(self.targets) == 2


def decode_row(row):
    page = row & 0xFF
    plane = (row >> 8) & 1
    block = (row >> 9) & 0x1FF
    return block, plane, page, row >> 18


class Die:
    """One NAND die: page storage, array timing, status and failures."""

    def __init__(self, channel, lun, timing, rng, fail, events, blocks=BLOCKS_PER_PLANE):
        self.channel = channel
        self.lun = lun
        self.blocks = blocks
        self.timing = timing
        self.rng = rng
        self.fail = fail
        self.events = events
        self.pages = {}
        self.erased_blocks = set()
        self.image = None
        self.bad_blocks = set()
        self.program_failures = set()
        self.erase_failures = set()
        self.bit_errors = {}
        self.stuck_kinds = set()
        self.stuck_triggers = []
        self.torn_pages = set()
        self.tear_mode = "erased"
        self.hide_plane_flags = False
        self.operations = []
        self.data_words = {}    # (block, plane, page): words latched by its last program
        self.reset_counters()
        self.power_on()

    @property
    def name(self):
        return f"die {self.channel}.{self.lun}"

    def reset_counters(self):
        self.paired_programs = 0
        self.paired_erases = 0

    def power_on(self):
        self.busy_until = 0
        self.busy_kind = None
        self.in_progress = None
        self.status_fail = 0
        self.read_offset = 0
        self.registers = {0: None, 1: None}
        self.output = None
        self.column = 0
        self.state = "idle"
        self.address = []
        self.program_pages = []
        self.program_data = None
        self.program_row = None
        self.program_words = 0
        self.erase_rows = []
        self.feature_data = []

    # MEDIA
    def page_content(self, block, plane, page):
        content = self.pages.get((block, plane, page))
        if content is not None:
            return content
        if (block, plane) in self.erased_blocks:
            return None
        if self.image is not None:
            return self.image(self.channel, self.lun, block, plane, page)
        return None

    def page_bytes(self, block, plane, page):
        content = self.page_content(block, plane, page)
        if content is None:
            content = ERASED_PAGE
        if page == 0 and (block, plane) in self.bad_blocks:
            content = bytearray(content)
            content[MARKER_COLUMN] = 0x00
            content[MARKER_COLUMN + 1] = 0x00
        return content

    def wordline_programmed(self, block, plane, wordline):
        return self.page_content(block, plane, PAGES_PER_WORDLINE * wordline) is not None

    def errors_for(self, block, plane, page, codeword, offset):
        spec = self.bit_errors.get((block, plane, page, codeword))
        if spec is None:
            return ()
        if offset in spec:
            return spec[offset]
        return spec.get(None, ())

    def set_bit_errors(self, block, plane, page, codeword, positions, offset=None):
        self.bit_errors.setdefault((block, plane, page, codeword), {})[offset] = tuple(positions)

    def erase_media(self, block, plane):
        for page in range(PAGES_PER_BLOCK):
            self.pages.pop((block, plane, page), None)
            self.torn_pages.discard((block, plane, page))
        self.erased_blocks.add((block, plane))

    # STATUS
    def ready(self, cycle):
        return cycle >= self.busy_until

    def status(self, cycle):
        value = self.status_fail
        if self.ready(cycle):
            value |= STATUS_RDY | STATUS_ARDY
        return value

    def stick(self, kind, match=None, cycles=None):
        """Stay busy on the next read, program, erase or feature whose detail matches.

        The detail is (block, plane, page) for a read, (block, plane,
        word line) for a program, (block, plane) for an erase and the new
        offset for a feature.
        """
        trigger = StuckTrigger(kind, match, cycles)
        self.stuck_triggers.append(trigger)
        return trigger

    def armed(self, kind):
        return kind in self.stuck_kinds or any(trigger.kind == kind and not trigger.fired
                                               for trigger in self.stuck_triggers)

    def unstick(self, cycle):
        """The die answers again from this cycle on, its stuck op ended."""
        self.stuck_kinds.clear()
        self.stuck_triggers.clear()
        if self.busy_until > cycle:
            self.busy_until = cycle

    def _go_busy(self, cycle, kind, duration, detail=None, pair=False):
        self.busy_kind = kind
        if kind in self.stuck_kinds:
            self.busy_until = FOREVER
            coverage.sample_media_error(f"pair_{kind}" if pair else kind, "busy_timeout")
            return
        for trigger in self.stuck_triggers:
            if trigger.kind == kind and not trigger.fired and (trigger.match is None or trigger.match(detail)):
                trigger.fired_cycle = cycle
                trigger.detail = detail
                self.busy_until = FOREVER if trigger.cycles is None else cycle + trigger.cycles
                if trigger.cycles is None:
                    coverage.sample_media_error(f"pair_{kind}" if pair else kind, "busy_timeout")
                return
        self.busy_until = cycle + max(1, duration)

    def drop_sequence(self):
        """Forget a command sequence that a controller reset cut short."""
        if self.state not in ("idle", "data_out", "status_out"):
            self.state = "idle"
            self.address = []
            self.program_pages = []
            self.program_data = None
            self.erase_rows = []

    # POWER CUT
    def power_cut(self, cycle):
        if self.in_progress is not None and cycle < self.busy_until:
            kind, detail = self.in_progress
            if kind == "program":
                for (block, plane, page), data in detail:
                    if self.tear_mode == "erased":
                        self.pages.pop((block, plane, page), None)
                    elif self.tear_mode == "garbage":
                        torn = bytearray(self.rng.randbytes(PAGE_BYTES))
                        torn[MARK_COLUMN:MARK_COLUMN + 2] = b"\x00\x00"
                        torn[PAGE_PROGRAM_BYTES:] = bytes([0xFF]) * (PAGE_BYTES - PAGE_PROGRAM_BYTES)
                        self.pages[(block, plane, page)] = torn
                        self.torn_pages.add((block, plane, page))
                self.events.torn(self, detail, self.tear_mode)
            elif kind == "erase":
                for block, plane, saved, was_erased in detail:
                    if self.tear_mode != "complete":
                        self.pages.update(saved)
                        if not was_erased:
                            self.erased_blocks.discard((block, plane))
        self.power_on()

    # BUS CYCLES
    def command(self, cycle, byte):
        if not self.ready(cycle) and byte != NAND_STATUS_ENHANCED:
            self.fail(f"{self.name}: command 0x{byte:02x} while busy")
        self._check_inside_pair(byte)
        self.output = None
        if byte == NAND_READ_1:
            self._expect("read", 5)
        elif byte == NAND_READ_2:
            self._require("read", 5, byte)
            self._start_read(cycle)
        elif byte == NAND_CHANGE_COLUMN_1:
            self._expect("column", 5)
        elif byte == NAND_CHANGE_COLUMN_2:
            self._require("column", 5, byte)
            self._change_column()
        elif byte == NAND_PROGRAM_1:
            if self.state != "program_next":
                self.program_pages = []
            self._expect("program", 5, keep_pages=True)
        elif byte == NAND_CHANGE_WRITE_COLUMN:
            # Moves the column of a page's data input. The columns passed over
            # keep the erased value that 80h put in the page register.
            if self.state != "program_data":
                self.fail(f"{self.name}: 85h in state {self.state}, outside a program's data input")
                return
            self.state = "write_column"
            self.address_count = 2
            self.address = []
        elif byte in (NAND_PROGRAM_PAGE_NEXT, NAND_PROGRAM_PLANE_NEXT, NAND_PROGRAM_2):
            self._end_program_page(cycle, byte)
        elif byte == NAND_ERASE_1:
            first_half = self.state == "erase" and len(self.address) == 3
            rows = self.erase_rows + [self._row()] if first_half else []
            self._expect("erase", 3)
            self.erase_rows = rows
        elif byte == NAND_ERASE_2:
            self._require("erase", 3, byte)
            self._start_erase(cycle)
        elif byte == NAND_STATUS_ENHANCED:
            self._expect("status", 3)
        elif byte == NAND_SET_FEATURES:
            self._expect("feature", 1)
        else:
            self.fail(f"{self.name}: unknown command 0x{byte:02x}")

    def _check_inside_pair(self, byte):
        # Between the planes of a two-plane operation only the other plane's
        # part may follow, so a poll or another command there is an error.
        if self.state == "program_next" and byte != NAND_PROGRAM_1 and any(
                end == NAND_PROGRAM_PLANE_NEXT for _, _, end in self.program_pages):
            self.fail(f"{self.name}: command 0x{byte:02x} inside a two-plane program, expected 80h")
        if self.state == "erase" and len(self.address) == 3 and byte not in (NAND_ERASE_1, NAND_ERASE_2):
            self.fail(f"{self.name}: command 0x{byte:02x} after an erase row, expected 60h or D0h")

    def _expect(self, state, count, keep_pages=False):
        if not keep_pages and self.state in ("program_data", "program_next"):
            self.program_pages = []
        self.state = state
        self.address_count = count
        self.address = []

    def _require(self, state, count, byte):
        if self.state != state or len(self.address) != count:
            self.fail(f"{self.name}: 0x{byte:02x} after {self.state} with {len(self.address)} address cycles")

    def address_cycle(self, cycle, byte):
        if self.state not in ("read", "column", "write_column", "program", "erase", "status", "feature"):
            self.fail(f"{self.name}: address cycle in state {self.state}")
            return
        if len(self.address) >= self.address_count:
            self.fail(f"{self.name}: more than {self.address_count} address cycles after {self.state}")
            return
        if not self.ready(cycle) and self.state != "status":
            self.fail(f"{self.name}: address cycle while busy")
        self.address.append(byte)
        if len(self.address) == self.address_count:
            if self.state == "status":
                self.state = "status_out"
                self._check_status_row(cycle)
            elif self.state == "program":
                self._begin_program_page()
            elif self.state == "write_column":
                self._move_write_column()
            elif self.state == "feature":
                if byte != NAND_FEATURE_READ_OFFSET:
                    self.fail(f"{self.name}: feature address 0x{byte:02x}")
                self.state = "feature_data"
                self.feature_data = []

    def _check_status_row(self, cycle):
        # A pair is polled with its plane 0 row.
        operation = self.operations[-1] if self.operations else None
        if operation is None or not operation.paired or self.ready(cycle):
            return
        block, plane, _ = self._row_checked(self._row())
        # After the pair has timed out, the record op of the die polls with
        # its own row while the pair may still hold the die busy.
        if block == self.blocks - 1:
            return
        if (block, plane) != operation.targets[0][:2]:
            self.fail(f"{self.name}: status poll of block {block} plane {plane} while the pair of block "
                      f"{operation.targets[0][0]} is busy, expected its plane 0 row")

    def _row(self):
        return self.address[0] | (self.address[1] << 8) | (self.address[2] << 16)

    def _five(self):
        column = self.address[0] | (self.address[1] << 8)
        row = self.address[2] | (self.address[3] << 8) | (self.address[4] << 16)
        return column, row

    def _row_checked(self, row):
        block, plane, page, upper = decode_row(row)
        if upper or block >= self.blocks or page >= PAGES_PER_BLOCK:
            self.fail(f"{self.name}: row 0x{row:06x} out of range")
        return block, plane, page

    def _start_read(self, cycle):
        column, row = self._five()
        if column != 0:
            self.fail(f"{self.name}: page read with column {column}, expected 0")
        block, plane, page = self._row_checked(row)
        content = bytearray(self.page_bytes(block, plane, page))
        for sector in range(SECTORS_PER_PAGE):
            for codeword in range(CODEWORDS_PER_SECTOR):
                positions = self.errors_for(block, plane, page, sector * CODEWORDS_PER_SECTOR + codeword,
                                            self.read_offset)
                if positions:
                    bch.flip_bits(content, codeword_column(sector, codeword), positions)
                if len(positions) > CORRECTABLE_BITS:
                    coverage.sample_media_error("read", "uncorrectable")
        self.registers[plane] = (block, page, content)
        self.state = "idle"
        self.in_progress = None
        self._go_busy(cycle, "read", self.timing.read, (block, plane, page))
        self.events.page_read(self, block, plane, page, cycle)

    def _change_column(self):
        column, row = self._five()
        block, plane, page = self._row_checked(row)
        register = self.registers[plane]
        if register is None or register[0] != block or register[1] != page:
            self.fail(f"{self.name}: data out of block {block} plane {plane} page {page}, not read")
            self.state = "idle"
            return
        if column >= PAGE_BYTES:
            self.fail(f"{self.name}: column {column} past the page")
        self.output = register[2]
        self.column = column
        self.state = "data_out"
        self.events.transfer_start(self, block, plane, page, column)

    def _begin_program_page(self):
        column, row = self._five()
        if column != 0:
            self.fail(f"{self.name}: program with column {column}, expected 0")
        self.program_row = self._row_checked(row)
        self.events.program_page(self, *self.program_row)
        self.program_data = bytearray([0xFF]) * PAGE_BYTES
        self.column = 0
        self.program_words = 0
        self.state = "program_data"

    def _move_write_column(self):
        column = self.address[0] | (self.address[1] << 8)
        # The controller never latches a column twice or past the marks.
        if column < self.column or column >= PAGE_PROGRAM_BYTES or column % 2:
            self.fail(f"{self.name}: 85h to column {column} after data up to column {self.column}")
        self.column = column
        self.state = "program_data"

    def data_cycle(self, cycle, word):
        if self.state == "program_data":
            if not self.ready(cycle):
                self.fail(f"{self.name}: data cycle while busy")
            if self.column + 2 > PAGE_PROGRAM_BYTES:
                self.fail(f"{self.name}: data written at column {self.column}, past {PAGE_PROGRAM_BYTES - 1}")
                return
            self.program_data[self.column] = word & 0xFF
            self.program_data[self.column + 1] = word >> 8
            self.column += 2
            self.program_words += 1
        elif self.state == "feature_data":
            self.feature_data.append(word)
            if len(self.feature_data) == 2:
                self.read_offset = self.feature_data[0] & 0xFF
                self.state = "idle"
                self.in_progress = None
                self._go_busy(cycle, "feature", self.timing.feature, self.read_offset)
                self.events.feature(self, self.read_offset, cycle)
        else:
            self.fail(f"{self.name}: data cycle in state {self.state}")

    def _end_program_page(self, cycle, byte):
        if self.state != "program_data":
            self.fail(f"{self.name}: 0x{byte:02x} in state {self.state}")
            self.state = "idle"
            return
        if self.column != PAGE_PROGRAM_BYTES:
            self.fail(f"{self.name}: page program data input ends at column {self.column}, expected "
                      f"{PAGE_PROGRAM_BYTES} after the marks")
        self.data_words[self.program_row] = self.program_words
        self.program_pages.append((self.program_row, self.program_data, byte))
        self.program_data = None
        if byte != NAND_PROGRAM_2:
            self.state = "program_next"
            return
        self.state = "idle"
        self._commit_program(cycle)

    def _program_sequence_error(self, pages):
        """Why the page sequences of one program break the ONFI order, or None."""
        rows = [row for row, _, _ in pages]
        ends = [byte for _, _, byte in pages]
        planes = {plane for _, plane, _ in rows}
        first = rows[0][2]
        if len(planes) == 1:
            expected_ends = [NAND_PROGRAM_PAGE_NEXT] * (PAGES_PER_WORDLINE - 1) + [NAND_PROGRAM_2]
            if len(pages) == PAGES_PER_WORDLINE and ends != expected_ends:
                return f"single-plane program ended its pages with {[hex(byte) for byte in ends]}"
            return None
        block = rows[0][0]
        expected_rows = [(block, plane, first + index) for index in range(PAGES_PER_WORDLINE) for plane in (0, 1)]
        expected_ends = [NAND_PROGRAM_PLANE_NEXT, NAND_PROGRAM_PAGE_NEXT] * (PAGES_PER_WORDLINE - 1) \
            + [NAND_PROGRAM_PLANE_NEXT, NAND_PROGRAM_2]
        if first % PAGES_PER_WORDLINE or rows != expected_rows or ends != expected_ends:
            seen = [f"{block}/{plane}/{page}:{byte:02x}h" for (block, plane, page), byte in zip(rows, ends)]
            return f"two-plane program sent block/plane/page:end {seen}"
        return None

    def _commit_program(self, cycle):
        pages = self.program_pages
        self.program_pages = []
        error = self._program_sequence_error(pages)
        if error is not None:
            self.fail(f"{self.name}: {error}")
        by_plane = collections.defaultdict(list)
        for (block, plane, page), data, _ in pages:
            by_plane[plane].append((block, page, data))
        wordlines = []
        for plane, entries in sorted(by_plane.items()):
            blocks = {block for block, _, _ in entries}
            numbers = [page for _, page, _ in entries]
            first = numbers[0]
            if len(entries) != PAGES_PER_WORDLINE or len(blocks) != 1 or first % PAGES_PER_WORDLINE \
                    or numbers != [first, first + 1, first + 2]:
                self.fail(f"{self.name}: program of pages {numbers} in blocks {sorted(blocks)} plane {plane}, "
                          f"not the three pages of one word line")
                continue
            block = entries[0][0]
            wordline = first // PAGES_PER_WORDLINE
            if (block, plane) in self.bad_blocks:
                self.fail(f"{self.name}: program of factory bad block {block} plane {plane}")
            if self.wordline_programmed(block, plane, wordline):
                self.fail(f"{self.name}: program of word line {wordline} of block {block} plane {plane}, "
                          f"which is not erased")
            if wordline > 0 and not self.wordline_programmed(block, plane, wordline - 1):
                self.fail(f"{self.name}: program of word line {wordline} of block {block} plane {plane} "
                          f"before word line {wordline - 1}")
            wordlines.append((block, plane, wordline, [data for _, _, data in entries]))
        failed_planes = 0
        committed = []
        targets = []
        for block, plane, wordline, datas in wordlines:
            failed = (block, plane, wordline) in self.program_failures
            if failed:
                failed_planes |= STATUS_PLANE0_FAIL if plane == 0 else STATUS_PLANE1_FAIL
            else:
                for index, data in enumerate(datas):
                    key = (block, plane, PAGES_PER_WORDLINE * wordline + index)
                    self.pages[key] = data
                    committed.append((key, data))
            targets.append((block, plane, wordline, not failed))
            self.events.program(self, block, plane, wordline, datas, not failed, cycle)
        self._set_status(failed_planes)
        if failed_planes:
            coverage.sample_media_error("pair_program" if len(wordlines) == 2 else "program", "fail_status")
        detail = (wordlines[0][0], wordlines[0][1], wordlines[0][2]) if wordlines else None
        self._go_busy(cycle, "program", self.timing.program, detail, pair=len(wordlines) == 2)
        self.in_progress = ("program", committed)
        self._log_operation("program", cycle, targets)

    def _set_status(self, failed_planes):
        if not failed_planes:
            self.status_fail = 0
        elif self.hide_plane_flags:
            self.status_fail = STATUS_FAIL
        else:
            self.status_fail = STATUS_FAIL | failed_planes

    def _log_operation(self, kind, cycle, targets):
        operation = Operation(kind, cycle, tuple(targets))
        self.operations.append(operation)
        if operation.paired:
            if kind == "program":
                self.paired_programs += 1
            else:
                self.paired_erases += 1

    def _start_erase(self, cycle):
        rows = [self._row_checked(row) for row in self.erase_rows + [self._row()]]
        self.erase_rows = []
        self.state = "idle"
        for block, plane, page in rows:
            if page != 0:
                self.fail(f"{self.name}: erase row names page {page}, expected 0")
        if len(rows) > 2:
            self.fail(f"{self.name}: erase of {len(rows)} rows")
        if len(rows) == 2 and (rows[0][1] != 0 or rows[1][1] != 1 or rows[0][0] != rows[1][0]):
            self.fail(f"{self.name}: two-plane erase of block/plane {rows[0][:2]} then {rows[1][:2]}, "
                      f"expected plane 0 then plane 1 of one block")
        failed_planes = 0
        detail = []
        targets = []
        for block, plane, _ in rows:
            if (block, plane) in self.bad_blocks:
                self.fail(f"{self.name}: erase of factory bad block {block} plane {plane}")
            failed = (block, plane) in self.erase_failures
            saved = {}
            was_erased = (block, plane) in self.erased_blocks
            if failed:
                failed_planes |= STATUS_PLANE0_FAIL if plane == 0 else STATUS_PLANE1_FAIL
            else:
                for page_number in range(PAGES_PER_BLOCK):
                    content = self.page_content(block, plane, page_number)
                    if content is not None:
                        saved[(block, plane, page_number)] = content
                self.erase_media(block, plane)
            detail.append((block, plane, saved, was_erased))
            targets.append((block, plane, None, not failed))
        self._set_status(failed_planes)
        if failed_planes:
            coverage.sample_media_error("pair_erase" if len(rows) == 2 else "erase", "fail_status")
        self._go_busy(cycle, "erase", self.timing.erase, (rows[0][0], rows[0][1]) if rows else None,
                      pair=len(rows) == 2)
        self.in_progress = ("erase", detail)
        for block, plane, _, passed in targets:
            self.events.erase(self, block, plane, passed, cycle)
        self._log_operation("erase", cycle, targets)

    def read_word(self, cycle):
        """The word for a read cycle and whether it is page data."""
        if self.state == "status_out":
            value = self.status(cycle)
            return value | (value << 8), False
        if self.state == "data_out":
            if not self.ready(cycle):
                self.fail(f"{self.name}: data read while busy")
            column = self.column
            if column + 2 > PAGE_BYTES:
                self.fail(f"{self.name}: data read past the page at column {column}")
                return 0xFFFF, True
            self.column = column + 2
            output = self.output
            return output[column] | (output[column + 1] << 8), True
        self.fail(f"{self.name}: read cycle in state {self.state}")
        return 0xFFFF, False


class Pacing:
    """Which read cycles a channel answers: all, 7 in 10, or at random."""

    def __init__(self, mode="full", rng=None, probability=0.7):
        self.mode = mode
        self.rng = rng
        self.probability = probability
        self.credit = 0.0

    def answer(self):
        if self.mode == "full":
            return True
        if self.mode == "onfi800":
            self.credit += 0.7
            if self.credit >= 1.0 - 1e-9:
                self.credit -= 1.0
                return True
            return False
        return self.rng.random() < self.probability


class Channel:
    """Bus decoder, protocol checker and busy counter of one channel."""

    def __init__(self, tb, index, dies, fail, events):
        self.index = index
        self.dies = dies
        self.fail = fail
        self.events = events
        self.bus = Port(tb.nand_bus[index])
        self.drive = Port(tb.nand_drive[index])
        self.pacing = Pacing()
        self.selection = {}
        self.command_listeners = []
        self.reset_counters()

    def reset_counters(self):
        self.busy_cycles = 0
        self.burst = None          # ("program"|"read", die, last cycle)
        self.driven = 0
        self.answered_last = False
        self.latch_cycles = 0
        self.drive.force_put(0)

    def _end_burst(self):
        self.burst = None

    def _count(self, kind, die, cycle):
        burst = self.burst
        if burst is not None and burst[0] == kind and burst[1] is die:
            self.busy_cycles += cycle - burst[2]
        else:
            self.busy_cycles += 1
        self.burst = (kind, die, cycle)

    def selected(self, ce_n):
        low = self.selection.get(ce_n)
        if low is None:
            low = [die for die in self.dies if not (ce_n >> die.lun) & 1]
            self.selection[ce_n] = low
        return low

    def step(self, cycle, word):
        # word holds the values of cycle - 1
        if word & STROBES == STROBES:
            # no latch or read cycle: only the answer of the cycle before ends
            if self.answered_last and word & OUTPUT_ENABLE:
                self.fail(f"channel {self.index}: controller drives DQ in cycle {cycle - 1} while a die answers")
            if self.driven:
                self.answered_last = False
                self.driven = 0
                self.drive.put(0)
            return
        sampled = cycle - 1
        dq = word & 0xFFFF
        ce_n = (word >> 16) & 0xFF
        cle = (word >> 24) & 1
        ale = (word >> 25) & 1
        we_n = (word >> 26) & 1
        re_n = (word >> 27) & 1
        oe = (word >> 28) & 1
        answer = 0

        if self.answered_last and oe:
            self.fail(f"channel {self.index}: controller drives DQ in cycle {sampled} while a die answers")

        low = self.selected(ce_n)
        if not we_n and not re_n:
            self.fail(f"channel {self.index}: we_n and re_n low together in cycle {sampled}")
        if len(low) != 1:
            kind = "latch" if not we_n else "read"
            what = "no die selected" if not low else f"dies {[die.lun for die in low]} selected"
            self.fail(f"channel {self.index}: {kind} cycle with {what} in cycle {sampled}")
        die = low[0]
        if not we_n:
            if not oe:
                self.fail(f"channel {self.index}: latch cycle with dq_oe low in cycle {sampled}")
            if cle:
                if ale:
                    self.fail(f"channel {self.index}: cle and ale high together in cycle {sampled}")
                self.burst = None
                if self.command_listeners:
                    for listener in self.command_listeners:
                        listener(self, die, dq & 0xFF, sampled)
                die.command(sampled, dq & 0xFF)
            elif ale:
                self.burst = None
                die.address_cycle(sampled, dq & 0xFF)
            else:
                if die.state == "program_data":
                    self._count("program", die, sampled)
                die.data_cycle(sampled, dq)
        elif die.state == "data_out":
            if self.pacing.answer():
                value, data = die.read_word(sampled)
                answer = 0x10000 | value
                self._count("read", die, cycle)
        else:
            value, data = die.read_word(sampled)
            answer = 0x10000 | value
        self.answered_last = bool(answer)
        if answer or self.driven:
            self.drive.put(answer)
        self.driven = answer


class NandArray:
    """Every die of the build and the per-channel bus models."""

    def __init__(self, tb, build, timing, rng, fail, events):
        self.build = build
        self.tb = tb
        self.events = events
        self.active = Port(tb.nand_active)
        self.dies = [[Die(channel, lun, dataclasses.replace(timing), rng, fail, events, build.blocks)
                      for lun in range(build.dies)] for channel in range(build.channels)]
        self.channels = [Channel(tb, channel, self.dies[channel], fail, events) for channel in range(build.channels)]
        self.driving = 0
        self.active_get = self.active.raw.get_signal_val_long
        for channel in self.channels:
            channel.bus_get = channel.bus.raw.get_signal_val_long

    def die(self, channel, lun):
        return self.dies[channel][lun]

    def all_dies(self):
        for row in self.dies:
            yield from row

    def set_pacing(self, mode, rng=None, probability=0.7):
        for channel in self.channels:
            channel.pacing = Pacing(mode, rng, probability)

    def set_timing(self, **values):
        for die in self.all_dies():
            die.timing = dataclasses.replace(die.timing, **values)

    def busy(self):
        return self.driving != 0

    def deadline(self):
        return None

    def step(self, cycle):
        active = self.active_get() | self.driving
        if not active:
            return
        driving = 0
        for channel in self.channels:
            if active >> channel.index & 1:
                channel.step(cycle, channel.bus_get())
                if channel.driven:
                    driving |= 1 << channel.index
        self.driving = driving

    def power_cut(self, cycle):
        for die in self.all_dies():
            die.power_cut(cycle)

    def reset_counters(self):
        for channel in self.channels:
            channel.reset_counters()
        for die in self.all_dies():
            die.reset_counters()
        self.driving = 0

    def drop_sequences(self):
        for die in self.all_dies():
            die.drop_sequence()

    def paired_counts(self):
        programs = sum(die.paired_programs for die in self.all_dies())
        erases = sum(die.paired_erases for die in self.all_dies())
        return programs, erases
