import dataclasses

from .config import (CODEWORDS_PER_SECTOR, SECTORS_PER_WORDLINE, ST_COPY_SOURCE_FAILED, ST_LBA_OUT_OF_RANGE,
                     ST_SUCCESS, ST_UNRECOVERED_READ, ST_UNWRITTEN, ST_WRITE_FAULT)


@dataclasses.dataclass
class CopyEntry:
    """Source i and destination i of a copy, which share bitmap bit i.

    chunk, sector and wordline name the destination, so the write model
    applies the completion to the destination chunks unchanged.
    """
    index: int
    lba: int
    target: int
    source_chunk: int = None
    source_sector: int = 0
    chunk: int = None
    sector: int = 0
    allowed: frozenset = frozenset()
    source_allowed: frozenset = frozenset()
    data: bytes = None
    source: str = None
    bad_codewords: tuple = ()
    wordline: int = None


class CopyModel:
    """Copy prediction, mixed into the model beside reads and writes."""

    def copy_entries(self, sources, destinations):
        if destinations is None or len(destinations) != len(sources):
            raise ValueError("a copy needs one destination per source")
        return [CopyEntry(index, source, target) for index, (source, target) in enumerate(zip(sources, destinations))]

    def _predict_copy(self, expectation):
        entries = expectation.entries
        for entry in entries:
            entry.source_chunk, entry.source_sector = self.decode(entry.lba)
            entry.chunk, entry.sector = self.decode(entry.target)
        runs = self._destination_runs(entries)
        starts = {run[0].index: run for run in runs}

        # SOURCE I, THEN DESTINATION I, IN INDEX ORDER
        reserved = {}
        for entry in entries:
            self._check_copy_source(entry)
            run = starts.get(entry.index)
            if run is None:
                continue
            if run[0].chunk is None:
                for member in run:
                    member.allowed = frozenset({ST_LBA_OUT_OF_RANGE})
                continue
            chunk = self.chunk(run[0].chunk)
            statuses = self._check_run(chunk, run[0].sector, len(run))
            if statuses != {ST_SUCCESS}:
                for member in run:
                    member.allowed = frozenset(statuses)
                continue
            chunk.busy_commands += 1
            chunk.rp += len(run)
            for member in run:
                member.wordline = member.sector // SECTORS_PER_WORDLINE
                reserved.setdefault(chunk.index, []).append(member)

        # SOURCE FAILURES DROP WORD LINES
        for index, members in reserved.items():
            self._settle_destinations(self.chunk(index), members)
        return expectation

    def _destination_runs(self, entries):
        runs = []
        position = 0
        while position < len(entries):
            entry = entries[position]
            if entry.chunk is None:
                runs.append([entry])
                position += 1
                continue
            end = position + 1
            while end < len(entries) and entries[end].chunk == entry.chunk \
                    and entries[end].sector == entries[end - 1].sector + 1:
                end += 1
            runs.append(entries[position:end])
            position = end
        return runs

    def _check_copy_source(self, entry):
        """The outcome a read of the source would have, and its data."""
        if entry.source_chunk is None:
            entry.source_allowed = frozenset({ST_LBA_OUT_OF_RANGE})
            return
        chunk = self.chunk(entry.source_chunk)
        sector = entry.source_sector
        if chunk.reset_pending or sector >= chunk.rp and sector >= chunk.wp:
            entry.source_allowed = frozenset({ST_UNWRITTEN})
            return
        if sector >= chunk.wp:
            entry.source_allowed = frozenset({ST_UNWRITTEN, ST_SUCCESS})
            entry.data = chunk.pending.get(sector)
            return
        if sector in chunk.unreadable:
            entry.source_allowed = frozenset({ST_UNRECOVERED_READ})
            entry.bad_codewords = tuple(range(CODEWORDS_PER_SECTOR))
            return
        entry.data = self.stored_data(chunk, sector)
        entry.source = self._source(chunk, sector)
        bad = () if entry.source == "buffer" else self._read_outcome(chunk, sector)
        entry.bad_codewords = bad
        entry.source_allowed = frozenset({ST_UNRECOVERED_READ}) if bad else frozenset({ST_SUCCESS})

    def _settle_destinations(self, chunk, members):
        """Outcome of every reserved destination of one chunk, in word-line order."""
        die, block, plane = self.die_of(chunk.index)
        first_sure = None       # first word line that a source failure surely drops
        first_maybe = None      # first word line that one may drop
        for member in members:
            failures = member.source_allowed - {ST_SUCCESS}
            if failures and ST_SUCCESS not in member.source_allowed and first_sure is None:
                first_sure = member.wordline
            if failures and first_maybe is None:
                first_maybe = member.wordline
        first_fault = None
        for member in members:
            if first_sure is not None and member.wordline >= first_sure:
                break
            if (block, plane, member.wordline) in die.program_failures or "program" in die.stuck_kinds:
                first_fault = member.wordline
                break

        for member in members:
            own = member.source_allowed - {ST_SUCCESS}
            wordline = member.wordline
            if first_sure is not None and wordline >= first_sure:
                allowed = own if own and ST_SUCCESS not in member.source_allowed else own | {ST_COPY_SOURCE_FAILED}
            elif first_fault is not None and wordline >= first_fault:
                allowed = {ST_WRITE_FAULT} | own
            else:
                allowed = set(member.source_allowed)
                if first_maybe is not None and wordline >= first_maybe:
                    allowed.add(ST_COPY_SOURCE_FAILED)
            member.allowed = frozenset(allowed)

            # A word line that surely drops must never reach the die, so its
            # data stays out of the sectors a program may carry.
            if (first_sure is None or wordline < first_sure) and member.data is not None:
                chunk.pending[member.sector] = member.data
