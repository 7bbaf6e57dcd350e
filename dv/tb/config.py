import dataclasses
import math

import cocotb

# MEDIA GEOMETRY
CHUNKS_PER_PU = 1024
PLANES = 2
BLOCKS_PER_PLANE = CHUNKS_PER_PU // PLANES
WORDLINES_PER_BLOCK = 64
PAGES_PER_WORDLINE = 3
SECTORS_PER_PAGE = 4
SECTORS_PER_WORDLINE = PAGES_PER_WORDLINE * SECTORS_PER_PAGE
SECTORS_PER_CHUNK = WORDLINES_PER_BLOCK * SECTORS_PER_WORDLINE
PAGES_PER_BLOCK = WORDLINES_PER_BLOCK * PAGES_PER_WORDLINE
CODEWORDS_PER_SECTOR = 4
CODEWORD_DATA_BYTES = 1024
CODEWORD_PARITY_BYTES = 70
CODEWORD_BYTES = CODEWORD_DATA_BYTES + CODEWORD_PARITY_BYTES
SECTOR_BYTES = 4096
SECTOR_RAW_BYTES = CODEWORDS_PER_SECTOR * CODEWORD_BYTES
PAGE_BYTES = 18432
MARK_COLUMN = SECTORS_PER_PAGE * SECTOR_RAW_BYTES
PAGE_PROGRAM_BYTES = MARK_COLUMN + 4
MARKER_COLUMN = PAGE_BYTES - 2
MAX_OPEN_PER_PU = 4
MAX_OPEN_TOTAL = 128
MAX_ENTRIES = 64
NUM_TAGS = 128
HOST_PAGE = 4096

# REGISTERS
REG_CAP = 0x0000
REG_VS = 0x0008
REG_INTMS = 0x000C
REG_INTMC = 0x0010
REG_CC = 0x0014
REG_CSTS = 0x001C
REG_AQA = 0x0024
REG_ASQ = 0x0028
REG_ACQ = 0x0030
REG_DOORBELL = 0x1000
REG_MSIX_TABLE = 0x2000
REG_MSIX_PBA = 0x3000
REG_READ_GUARD = 0x4000
REG_POLL_DELAY_READ = 0x4004
REG_POLL_DELAY_PROG = 0x4008
REG_POLL_DELAY_ERASE = 0x400C
REG_POLL_INTERVAL = 0x4010
REG_TIMEOUT_READ = 0x4014
REG_TIMEOUT_PROG = 0x4018
REG_TIMEOUT_ERASE = 0x401C
REG_ERASED_LIMIT = 0x4020
REG_RETRY_LEVELS = 0x4024
REG_DRAIN_LIMIT = 0x4028
REG_RETRY_OFFSET = 0x4040
REG_CHAN_BUSY = 0x4100
REG_PAIRED_PROGRAMS = 0x4180
REG_PAIRED_ERASES = 0x4184

VENDOR_RESET_VALUES = {
    REG_READ_GUARD: 4,
    REG_POLL_DELAY_READ: 1600,
    REG_POLL_DELAY_PROG: 8000,
    REG_POLL_DELAY_ERASE: 16000,
    REG_POLL_INTERVAL: 64,
    REG_TIMEOUT_READ: 0xFFFFFF,
    REG_TIMEOUT_PROG: 0xFFFFFF,
    REG_TIMEOUT_ERASE: 0xFFFFFF,
    REG_ERASED_LIMIT: 16,
    REG_RETRY_LEVELS: 0,
    REG_DRAIN_LIMIT: 0x08000000,
}

VENDOR_FIELD_MASKS = {
    REG_READ_GUARD: 0xF,
    REG_POLL_DELAY_READ: 0xFFFF,
    REG_POLL_DELAY_PROG: 0xFFFF,
    REG_POLL_DELAY_ERASE: 0xFFFF,
    REG_POLL_INTERVAL: 0xFFFF,
    REG_TIMEOUT_READ: 0xFFFFFF,
    REG_TIMEOUT_PROG: 0xFFFFFF,
    REG_TIMEOUT_ERASE: 0xFFFFFF,
    REG_ERASED_LIMIT: 0xFF,
    REG_RETRY_LEVELS: 0xF,
    REG_DRAIN_LIMIT: 0xFFFFFFFF,
}

# STATUS (type in bits 10:8, code in bits 7:0)
ST_SUCCESS = 0x000
ST_INVALID_OPCODE = 0x001
ST_INVALID_FIELD = 0x002
ST_DATA_XFER_ERROR = 0x004
ST_ABORT_SQ_DELETED = 0x008
ST_INVALID_NS = 0x00B
ST_LBA_OUT_OF_RANGE = 0x080
ST_CQ_INVALID = 0x100
ST_QID_INVALID = 0x101
ST_QSIZE_INVALID = 0x102
ST_INVALID_VECTOR = 0x108
ST_FEATURE_NOT_SAVEABLE = 0x10D
ST_INVALID_QDELETE = 0x10C
ST_WRITE_FAULT = 0x280
ST_UNRECOVERED_READ = 0x281
ST_OFFLINE_CHUNK = 0x2C0
ST_INVALID_RESET = 0x2C1
ST_WRITE_NEXT_UNIT = 0x2F0
ST_TOO_MANY_OPEN = 0x2F1
ST_UNWRITTEN = 0x2F2
ST_COPY_SOURCE_FAILED = 0x2F3

STATUS_NAMES = {
    value: name
    for name, value in globals().items()
    if name.startswith("ST_") and isinstance(value, int)
}

# OPCODES
OPC_DELETE_SQ = 0x00
OPC_CREATE_SQ = 0x01
OPC_GET_LOG = 0x02
OPC_DELETE_CQ = 0x04
OPC_CREATE_CQ = 0x05
OPC_IDENTIFY = 0x06
OPC_ABORT = 0x08
OPC_SET_FEATURES = 0x09
OPC_GET_FEATURES = 0x0A
OPC_AER = 0x0C
OPC_GEOMETRY = 0xE2
OPC_CHUNK_RESET = 0x90
OPC_VECTOR_WRITE = 0x91
OPC_VECTOR_READ = 0x92
OPC_VECTOR_COPY = 0x93

LID_CHUNK_INFO = 0xCA
FID_ARBITRATION = 0x01
FID_NUMBER_OF_QUEUES = 0x07

# CHUNK STATES AS THE LOG REPORTS THEM
CHUNK_FREE = 0x01
CHUNK_CLOSED = 0x02
CHUNK_OPEN = 0x04
CHUNK_OFFLINE = 0x08
CHUNK_STATE_NAMES = {CHUNK_FREE: "free", CHUNK_CLOSED: "closed", CHUNK_OPEN: "open", CHUNK_OFFLINE: "offline"}

# ONFI COMMANDS
NAND_READ_1 = 0x00
NAND_READ_2 = 0x30
NAND_CHANGE_COLUMN_1 = 0x06
NAND_CHANGE_COLUMN_2 = 0xE0
NAND_PROGRAM_1 = 0x80
NAND_CHANGE_WRITE_COLUMN = 0x85
NAND_PROGRAM_PAGE_NEXT = 0x1A
NAND_PROGRAM_PLANE_NEXT = 0x11
NAND_PROGRAM_2 = 0x10
NAND_ERASE_1 = 0x60
NAND_ERASE_2 = 0xD0
NAND_STATUS_ENHANCED = 0x78
NAND_SET_FEATURES = 0xEF
NAND_FEATURE_READ_OFFSET = 0x89

CLOCK_PERIOD_PS = 1740


def status_name(status):
    return STATUS_NAMES.get(status, f"0x{status:03x}")


def field_bits(count):
    return max(1, math.ceil(math.log2(count))) if count > 1 else 1


@dataclasses.dataclass(frozen=True)
class Build:
    channels: int = 8
    dies: int = 4
    io_queues: int = 16
    chunks: int = CHUNKS_PER_PU

    @property
    def blocks(self):
        return self.chunks // PLANES

    @property
    def record_block(self):
        return self.blocks - 1

    @property
    def record_chunks(self):
        return (2 * self.record_block, 2 * self.record_block + 1)

    @property
    def chunk_bits(self):
        return field_bits(self.chunks)

    @property
    def queues(self):
        return self.io_queues + 1

    @property
    def units(self):
        return self.channels * self.dies

    @property
    def group_bits(self):
        return field_bits(self.channels)

    @property
    def pu_bits(self):
        return field_bits(self.dies)

    @property
    def chunk_offset(self):
        return 10

    @property
    def pu_offset(self):
        return self.chunk_offset + self.chunk_bits

    @property
    def group_offset(self):
        return self.pu_offset + self.pu_bits

    @property
    def lba_bits(self):
        return self.group_offset + self.group_bits

    @property
    def total_chunks(self):
        return self.units * self.chunks

    def lba(self, group, pu, chunk, sector=0):
        # A chunk number past the field would land in the pu field.
        if not 0 <= chunk < self.chunks:
            raise ValueError(f"chunk {chunk} of a build with {self.chunks} chunks per parallel unit")
        return (group << self.group_offset) | (pu << self.pu_offset) | (chunk << self.chunk_offset) | sector

    def split_lba(self, lba):
        sector = lba & 0x3FF
        chunk = (lba >> self.chunk_offset) & ((1 << self.chunk_bits) - 1)
        pu = (lba >> self.pu_offset) & ((1 << self.pu_bits) - 1)
        group = (lba >> self.group_offset) & ((1 << self.group_bits) - 1)
        upper = lba >> self.lba_bits
        return group, pu, chunk, sector, upper

    def chunk_index(self, group, pu, chunk):
        return (group * self.dies + pu) * self.chunks + chunk

    def chunk_address(self, index):
        unit, chunk = divmod(index, self.chunks)
        group, pu = divmod(unit, self.dies)
        return group, pu, chunk


def build_from_plusargs():
    plusargs = cocotb.plusargs if hasattr(cocotb, "plusargs") else {}

    def number(name, default):
        value = plusargs.get(name)
        return int(value) if value not in (None, True) else default

    return Build(
        channels=number("channels", 8),
        dies=number("dies", 4),
        io_queues=number("io_queues", 16),
        chunks=number("chunks", CHUNKS_PER_PU),
    )
