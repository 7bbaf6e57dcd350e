from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from .config import (CHUNK_CLOSED, CHUNK_FREE, CHUNK_OFFLINE, CHUNK_OPEN, OPC_CHUNK_RESET, OPC_CREATE_CQ,
                     OPC_CREATE_SQ, OPC_DELETE_CQ, OPC_DELETE_SQ, OPC_GEOMETRY, OPC_GET_FEATURES, OPC_GET_LOG,
                     OPC_IDENTIFY, OPC_SET_FEATURES, OPC_VECTOR_READ, OPC_VECTOR_WRITE, ST_DATA_XFER_ERROR,
                     ST_INVALID_RESET, ST_LBA_OUT_OF_RANGE, ST_OFFLINE_CHUNK, ST_SUCCESS, ST_TOO_MANY_OPEN,
                     ST_UNRECOVERED_READ, ST_UNWRITTEN, ST_WRITE_FAULT, ST_WRITE_NEXT_UNIT)
from .config import OPC_VECTOR_COPY, ST_COPY_SOURCE_FAILED

IO_OPCODES = [OPC_CHUNK_RESET, OPC_VECTOR_WRITE, OPC_VECTOR_READ, OPC_VECTOR_COPY]
ADMIN_OPCODES = [OPC_DELETE_SQ, OPC_CREATE_SQ, OPC_GET_LOG, OPC_DELETE_CQ, OPC_CREATE_CQ, OPC_IDENTIFY,
                 OPC_SET_FEATURES, OPC_GET_FEATURES, OPC_GEOMETRY]
ENTRY_BINS = [(1, 1), (2, 11), (12, 12), (13, 23), (24, 24), (25, 63), (64, 64)]
IO_STATUSES = [ST_SUCCESS, ST_LBA_OUT_OF_RANGE, ST_DATA_XFER_ERROR, ST_WRITE_FAULT, ST_UNRECOVERED_READ,
               ST_OFFLINE_CHUNK, ST_INVALID_RESET, ST_WRITE_NEXT_UNIT, ST_TOO_MANY_OPEN, ST_UNWRITTEN,
               ST_COPY_SOURCE_FAILED]
STATES = [CHUNK_FREE, CHUNK_OPEN, CHUNK_CLOSED, CHUNK_OFFLINE]
TRANSITIONS = [(CHUNK_FREE, CHUNK_OPEN), (CHUNK_FREE, CHUNK_CLOSED), (CHUNK_OPEN, CHUNK_CLOSED),
               (CHUNK_OPEN, CHUNK_OFFLINE), (CHUNK_FREE, CHUNK_OFFLINE), (CHUNK_OPEN, CHUNK_FREE),
               (CHUNK_CLOSED, CHUNK_FREE), (CHUNK_CLOSED, CHUNK_OFFLINE)]


def _in_range(value, span):
    return span[0] <= value <= span[1]


@CoverPoint("top.io.opcode", xf=lambda command: command.opcode, bins=IO_OPCODES)
@CoverPoint("top.io.entries", xf=lambda command: command.entries, bins=ENTRY_BINS, rel=_in_range)
@CoverPoint("top.io.status", xf=lambda command: command.status, bins=IO_STATUSES)
@CoverCross("top.io.opcode_x_entries", items=["top.io.opcode", "top.io.entries"])
def sample_io(command):
    pass


@CoverPoint("top.admin.opcode", xf=lambda command: command.opcode, bins=ADMIN_OPCODES)
def sample_admin(command):
    pass


@CoverPoint("top.chunk.transition", xf=lambda pair: pair, bins=TRANSITIONS)
def sample_transition(pair):
    pass


@CoverPoint("top.read.source", xf=lambda source: source, bins=["buffer", "nand"])
def sample_source(source):
    pass


@CoverPoint("top.read.flagged", xf=lambda codewords: min(codewords, 2), bins=[1, 2])
def sample_flagged(codewords):
    pass


def export(path):
    coverage_db.export_to_xml(filename=str(path))
