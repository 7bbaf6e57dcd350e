from .config import (ST_CQ_INVALID, ST_INVALID_FIELD, ST_INVALID_QDELETE, ST_INVALID_VECTOR, ST_QID_INVALID,
                     ST_QSIZE_INVALID, ST_SUCCESS)

MAX_QSIZE = 1023                    # zero based
SQE_SIZE_LOG2 = 6
CQE_SIZE_LOG2 = 4


class QueueRules:
    """Status of the queue commands, with the checks in the order the specification gives."""

    def __init__(self, io_queues, iosqes=SQE_SIZE_LOG2, iocqes=CQE_SIZE_LOG2):
        self.io_queues = io_queues
        self.vectors = io_queues + 1
        self.iosqes = iosqes
        self.iocqes = iocqes
        self.cqs = set()
        self.sqs = {}                   # SQ ID to its CQ ID

    def _bad_id(self, qid):
        return qid == 0 or qid > self.io_queues

    @staticmethod
    def _bad_size(size):
        return size == 0 or size > MAX_QSIZE

    def create_cq(self, qid, size, vector, contiguous=1):
        """Size is the zero-based field. The vector is checked whether or not interrupts are enabled."""
        if not contiguous or self.iocqes != CQE_SIZE_LOG2:
            return ST_INVALID_FIELD
        if self._bad_id(qid) or qid in self.cqs:
            return ST_QID_INVALID
        if self._bad_size(size):
            return ST_QSIZE_INVALID
        if vector >= self.vectors:
            return ST_INVALID_VECTOR
        self.cqs.add(qid)
        return ST_SUCCESS

    def create_sq(self, qid, size, cqid, contiguous=1):
        if not contiguous or self.iosqes != SQE_SIZE_LOG2:
            return ST_INVALID_FIELD
        if self._bad_id(qid) or qid in self.sqs:
            return ST_QID_INVALID
        if self._bad_size(size):
            return ST_QSIZE_INVALID
        if cqid == 0 or cqid not in self.cqs:
            return ST_CQ_INVALID
        self.sqs[qid] = cqid
        return ST_SUCCESS

    def delete_sq(self, qid):
        if self._bad_id(qid) or qid not in self.sqs:
            return ST_QID_INVALID
        del self.sqs[qid]
        return ST_SUCCESS

    def delete_cq(self, qid):
        if self._bad_id(qid) or qid not in self.cqs:
            return ST_QID_INVALID
        if qid in self.sqs.values():
            return ST_INVALID_QDELETE
        self.cqs.discard(qid)
        return ST_SUCCESS
