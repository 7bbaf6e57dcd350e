from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

from .config import (CHUNK_CLOSED, CHUNK_FREE, CHUNK_OFFLINE, CHUNK_OPEN, OPC_ABORT, OPC_AER, OPC_CHUNK_RESET,
                     OPC_CREATE_CQ, OPC_CREATE_SQ, OPC_DELETE_CQ, OPC_DELETE_SQ, OPC_GEOMETRY, OPC_GET_FEATURES,
                     OPC_GET_LOG, OPC_IDENTIFY, OPC_SET_FEATURES, OPC_VECTOR_COPY, OPC_VECTOR_READ,
                     OPC_VECTOR_WRITE, ST_ABORT_SQ_DELETED, ST_COPY_SOURCE_FAILED, ST_CQ_INVALID, ST_DATA_XFER_ERROR,
                     ST_FEATURE_NOT_SAVEABLE, ST_INVALID_FIELD, ST_INVALID_NS, ST_INVALID_OPCODE,
                     ST_INVALID_QDELETE, ST_INVALID_RESET, ST_INVALID_VECTOR, ST_LBA_OUT_OF_RANGE,
                     ST_OFFLINE_CHUNK, ST_QID_INVALID, ST_QSIZE_INVALID, ST_SUCCESS, ST_TOO_MANY_OPEN,
                     ST_UNRECOVERED_READ, ST_UNWRITTEN, ST_WRITE_FAULT, ST_WRITE_NEXT_UNIT)

ST_ABORT_REQUESTED = 0x007
ST_AER_LIMIT = 0x105
ST_INVALID_LOG_PAGE = 0x109

IO_OPCODES = [OPC_CHUNK_RESET, OPC_VECTOR_WRITE, OPC_VECTOR_READ, OPC_VECTOR_COPY]
ADMIN_OPCODES = [OPC_DELETE_SQ, OPC_CREATE_SQ, OPC_GET_LOG, OPC_DELETE_CQ, OPC_CREATE_CQ, OPC_IDENTIFY,
                 OPC_SET_FEATURES, OPC_GET_FEATURES, OPC_GEOMETRY]
ENTRY_BINS = [(1, 1), (2, 11), (12, 12), (13, 23), (24, 24), (25, 63), (64, 64)]
IO_STATUSES = [ST_SUCCESS, ST_DATA_XFER_ERROR, ST_ABORT_REQUESTED, ST_ABORT_SQ_DELETED, ST_LBA_OUT_OF_RANGE,
               ST_WRITE_FAULT, ST_UNRECOVERED_READ, ST_OFFLINE_CHUNK, ST_INVALID_RESET, ST_WRITE_NEXT_UNIT,
               ST_TOO_MANY_OPEN, ST_UNWRITTEN, ST_COPY_SOURCE_FAILED]
STATES = [CHUNK_FREE, CHUNK_OPEN, CHUNK_CLOSED, CHUNK_OFFLINE]
# Free never goes straight to closed, because a command writes at most 64
# sectors and a chunk opens with its first word line.
TRANSITIONS = [(CHUNK_FREE, CHUNK_OPEN), (CHUNK_OPEN, CHUNK_CLOSED), (CHUNK_OPEN, CHUNK_OFFLINE),
               (CHUNK_FREE, CHUNK_OFFLINE), (CHUNK_OPEN, CHUNK_FREE), (CHUNK_CLOSED, CHUNK_FREE),
               (CHUNK_CLOSED, CHUNK_OFFLINE)]

# STATUS NAMES
STATUS_NAMES = {
    ST_SUCCESS: "success", ST_INVALID_OPCODE: "invalid_opcode", ST_INVALID_FIELD: "invalid_field",
    ST_DATA_XFER_ERROR: "transfer_error", ST_ABORT_REQUESTED: "abort_requested",
    ST_ABORT_SQ_DELETED: "sq_deleted", ST_INVALID_NS: "invalid_namespace", ST_LBA_OUT_OF_RANGE: "lba_range",
    ST_CQ_INVALID: "cq_invalid", ST_QID_INVALID: "qid_invalid", ST_QSIZE_INVALID: "qsize_invalid",
    ST_AER_LIMIT: "aer_limit", ST_INVALID_VECTOR: "invalid_vector", ST_INVALID_LOG_PAGE: "invalid_log_page",
    ST_INVALID_QDELETE: "invalid_qdelete", ST_FEATURE_NOT_SAVEABLE: "not_saveable", ST_WRITE_FAULT: "write_fault",
    ST_UNRECOVERED_READ: "unrecovered", ST_OFFLINE_CHUNK: "offline_chunk", ST_INVALID_RESET: "invalid_reset",
    ST_WRITE_NEXT_UNIT: "write_next_unit", ST_TOO_MANY_OPEN: "too_many_open", ST_UNWRITTEN: "unwritten",
    ST_COPY_SOURCE_FAILED: "copy_source_failed",
}
OPCODE_NAMES = {
    OPC_CHUNK_RESET: "reset", OPC_VECTOR_WRITE: "write", OPC_VECTOR_READ: "read", OPC_VECTOR_COPY: "copy",
    OPC_DELETE_SQ: "delete_sq", OPC_CREATE_SQ: "create_sq", OPC_GET_LOG: "get_log", OPC_DELETE_CQ: "delete_cq",
    OPC_CREATE_CQ: "create_cq", OPC_IDENTIFY: "identify", OPC_ABORT: "abort", OPC_SET_FEATURES: "set_features",
    OPC_GET_FEATURES: "get_features", OPC_AER: "aer", OPC_GEOMETRY: "geometry",
}

# Every status that the interface specification lets each command return.
# Every I/O command can also fail its command checks (invalid_field,
# invalid_namespace, transfer_error on a list) and be aborted.
IO_COMMON = ["success", "invalid_field", "invalid_namespace", "transfer_error", "abort_requested", "sq_deleted",
             "lba_range"]
IO_STATUS_BINS = (
    [f"read/{name}" for name in IO_COMMON + ["unrecovered", "unwritten"]]
    + [f"write/{name}" for name in IO_COMMON + ["write_fault", "offline_chunk", "write_next_unit", "too_many_open",
                                                 "copy_source_failed"]]
    + [f"reset/{name}" for name in IO_COMMON + ["write_fault", "invalid_reset"]]
    + [f"copy/{name}" for name in IO_COMMON + ["unrecovered", "unwritten", "write_fault", "offline_chunk",
                                                "write_next_unit", "too_many_open", "copy_source_failed"]]
    + ["other/invalid_opcode"])
ADMIN_STATUS_BINS = [
    "delete_sq/success", "delete_sq/qid_invalid",
    "create_sq/success", "create_sq/invalid_field", "create_sq/qid_invalid", "create_sq/qsize_invalid",
    "create_sq/cq_invalid",
    "delete_cq/success", "delete_cq/qid_invalid", "delete_cq/invalid_qdelete",
    "create_cq/success", "create_cq/invalid_field", "create_cq/qid_invalid", "create_cq/qsize_invalid",
    "create_cq/invalid_vector",
    "get_log/success", "get_log/invalid_field", "get_log/invalid_log_page",
    "identify/success", "identify/invalid_field", "identify/invalid_namespace",
    "set_features/success", "set_features/invalid_field", "set_features/not_saveable",
    "get_features/success", "get_features/invalid_field",
    "abort/success",
    "aer/success", "aer/sq_deleted", "aer/aer_limit",
    "geometry/success",
    "other/invalid_opcode",
]

# Die operations and the faults that the die models inject into them.
MEDIA_ERROR_BINS = [
    "read/uncorrectable", "read/busy_timeout", "feature/busy_timeout",
    "program/fail_status", "program/busy_timeout", "erase/fail_status", "erase/busy_timeout",
    "pair_program/fail_status", "pair_program/busy_timeout", "pair_erase/fail_status", "pair_erase/busy_timeout",
]
HOST_ERROR_BINS = ["slverr", "decerr"]
QUEUE_BINS = ["sq_full", "sq_wrap", "cq_full", "cq_wrap"]
RESET_BINS = ["cc_en", "shutdown_normal", "shutdown_abrupt", "rst_n"]
DROP_BINS = ["program_failure", "program_timeout", "transfer_error", "copy_source", "cc_en"]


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


def command_status(opcode, status):
    return f"{OPCODE_NAMES.get(opcode, 'other')}/{STATUS_NAMES.get(status, hex(status))}"


@CoverPoint("top.io.opcode_x_status", xf=lambda opcode, status: command_status(opcode, status),
            bins=IO_STATUS_BINS)
def sample_io_status(opcode, status):
    pass


@CoverPoint("top.admin.opcode_x_status", xf=lambda opcode, status: command_status(opcode, status),
            bins=ADMIN_STATUS_BINS)
def sample_admin_status(opcode, status):
    pass


@CoverPoint("top.media.op_x_error", xf=lambda kind, error: f"{kind}/{error}", bins=MEDIA_ERROR_BINS)
def sample_media_error(kind, error):
    pass


@CoverPoint("top.host.read_error", xf=lambda name: name, bins=HOST_ERROR_BINS)
def sample_host_error(name):
    pass


@CoverPoint("top.queue.event", xf=lambda event: event, bins=QUEUE_BINS)
def sample_queue(event):
    pass


@CoverPoint("top.reset.mid_traffic", xf=lambda kind: kind, bins=RESET_BINS)
def sample_reset(kind):
    pass


@CoverPoint("top.drop.cause", xf=lambda cause: cause, bins=DROP_BINS)
def sample_drop(cause):
    pass


def export(path):
    coverage_db.export_to_xml(filename=str(path))
