Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. Each finding below is a case that fails on the
plan as first written, with the fix now in the design and the test or run
that covers it. A second review of the amended plan added S1 to S6, and a
review of the rules for the failure paths, the offline record and shutdown
padding, vector copy and multi-plane grouping added S7 to S22.

Where the covering column says *none yet* or *not yet covered*, no test exercises the case in the
current build. Tests are named ``suite::test`` as ``make test`` runs them.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - R1
     - high
     - WP moved when a program started. A read of a sector in that word line
       was then served from the buffer, and the program failed, so the read
       returned data the write reported as failed.
     - WP moves only when a word line's program passes. Reads at or above WP
       report Unwritten.
     - ``top_media::ProgramFailure`` (the failure and later reads of the
       failed word line); reads in flight during the failure are not
       covered yet
   * - R2
     - high
     - A failure path dropped a slot's residency while host data was still
       landing in it. The slot was reused and the late beats corrupted the
       next write.
     - Each slot holds a fill reference until its last DRAM write is
       acknowledged or its cancelled transfer has drained. Failure paths drop
       only residency.
     - ``wbuf::random_interleavings`` (fills, cancels and drops on few
       slots); the top-level case of a failure during a later fill is not
       covered yet
   * - R3
     - high
     - A copy whose source stayed uncorrectable left its destination word
       line unfilled, and the program blocked its die forever.
     - A copy source failure fails the destination word line and every later
       reserved one in the chunk. A program whose word line failed is dropped
       from the queue.
     - none yet (copy is not built)
   * - R4
     - high
     - Reference counts were updated by a multi-cycle path racing safety
       releases on the same slot, so a read could reference a freed slot.
     - One read-modify-write pipeline with forwarding owns the counts in a
       1R1W register file. Lookups and drops pass through it in order.
     - ``model/count_pipeline.m``, ``wbuf::lookup_meets_safety_drop``,
       the ``sm_wbuf_ref`` and ``sm_wbuf_win`` proofs
   * - R5
     - high
     - A closed chunk never released its buffer window, so after four full
       chunks every write to the unit failed with Too Many Open Chunks.
     - A window is released once its chunk is closed and its last word line
       is safe.
     - ``top_chunks::FillFiveChunksOfOneUnit``
   * - R6
     - high
     - With a low read guard, an ineligible erase or copy program at the head
       of a die's queue stopped its reads and hung the die.
     - Only eligible programs and erases count against the guard, whose
       minimum is one.
     - ``top_review::ResetBehindQueuedReads`` (guard 1); the copy case is
       not covered yet
   * - R7
     - medium-high
     - The in-order check stalled on a full die queue, a full ring or a short
       free list, so one stuck die starved all 32 units.
     - Admission holds op credits and slots before the check. Die queues are
       linked lists in one table, and the check never stalls on a per-chunk
       or per-die condition.
     - none yet (the program-failure throughput test is not built)
   * - R8
     - medium
     - Berlekamp-Massey ran 2t = 80 iterations, 160 cycles, below the decoder
       throughput target.
     - The simplified inversionless form for binary codes, 40 iterations of at
       most two cycles.
     - ``bch::throughput_back_to_back``
   * - R9
     - medium
     - The Chien search corrected data as it streamed out, before the decoder
       knew the codeword was uncorrectable.
     - A fourth stage streams the codeword out after the verdict. An
       uncorrectable codeword's data never leaves the decoder.
     - ``bch::uncorrectable_beyond_t``,
       ``top_media::BitErrorsAboveLimit``
   * - R10
     - medium
     - Two decoders and one encoder did not scale past 13 channels.
     - Decoders scale as ceil(NUM_CHANNELS / 4), encoders as one per eight
       channels.
     - ``top_max::BuildSmoke`` (16 channels, smoke only)
   * - R11
     - medium
     - CC.EN cleared with a full CQ and a host that stopped consuming left
       CSTS.RDY high forever.
     - Completions with no room after DRAIN_LIMIT are dropped and counted,
       and RDY falls once the dies are idle.
     - ``top_review::DisableWithFullCompletionQueue``
   * - R12
     - medium
     - Tags returned after the MSI-X write, so a masked vector held every tag
       and stopped fetch.
     - Tags return when the CQE write is acknowledged. Interrupt state is
       kept per vector.
     - ``top_queues::MsixMasking`` (tags return while the vector is
       masked); coalescing is not built
   * - R13
     - medium
     - After ``rst_n`` the chunk table was rebuilt from factory markers only,
       so written chunks came back free.
     - The rebuild reads the media: marker, first word line, then a binary
       search for WP (amended by S2).
     - ``top_bringup::EnableScanBadBlocks``,
       ``top_review::RebuildUnreadableWordLine``,
       ``top_host::ResetMidTraffic``
   * - R14
     - low
     - A reset of an offline chunk releases its window, so its acknowledged
       unsafe sectors are read from NAND afterwards and may come back flagged.
     - Kept. The host asked for the release and a flagged read is a defined
       outcome.
     - ``top_media::ProgramFailure`` (reset of the offline chunk, then
       reads)

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - S1
     - high
     - 85 copies of 12 entries are admitted on 1,020 credits but create 1,105
       die ops, overflowing the op table.
     - A copy takes one credit per entry plus one per destination word line,
       and returns unused credits after the check. Specified, not built.
     - none yet (copy is not built)
   * - S2
     - high
     - The rebuild took an undecodable word line for a torn program, cut the
       chunk there and took it offline, hiding acknowledged data behind it
       and losing the block.
     - The search uses the programmed mark, so an undecodable word line
       counts as programmed. When the last programmed word line does not
       decode the chunk is closed, so it can be reset.
     - ``top_review::RebuildUnreadableWordLine``
   * - S3
     - high
     - A normal shutdown reported complete while acknowledged unsafe word
       lines existed only in DRAM.
     - Shutdown pads each open chunk until its data is safe. Specified, not
       built.
     - none yet (padding is not built)
   * - S4
     - high
     - One full CQ with many commands in flight took every tag and stopped
       every other queue.
     - An I/O SQE is fetched only after reserving an entry in its CQ,
       counting commands in flight from every SQ sharing that CQ.
     - ``top_review::FullCompletionQueueOtherQueueMoves``
   * - S5
     - medium
     - Chunks taken offline at run time came back after ``rst_n``, because
       the controller never writes the factory marker.
     - Run-time offline chunks are recorded in a reserved block per die and
       applied at the rebuild. Specified, not built.
     - none yet (the offline record is not built)
   * - S6
     - medium
     - With a full CQ, CSTS.RDY fell only after CAP.TO had expired.
     - DRAIN_LIMIT (233 ms) plus the longest timeout fits well inside CAP.TO
       (1 s).
     - ``top_review::DisableWithFullCompletionQueue``

Failure paths, copy and multi-plane
-----------------------------------

These rows come from a review of the new rules against the requirements,
worked through concrete cases on one chunk or one die, with failures,
CC.EN and ``rst_n`` in mid-operation.

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - S7
     - high
     - A die holds four failed word line marks, and a mark is freed only
       by a later program at or below it or by an erase. Marks of chunks
       that are never written again (a free chunk after a dropped first
       word line, an offline chunk) fill the die, and the next drop
       loses its mark or stalls the die.
     - sm_chunk tells sm_sched when a chunk's drain ends, and the die
       frees the chunk's mark.
     - ``top_fail_drops::TransferErrorDropsOnFiveChunks``
   * - S8
     - low
     - As the rule was first written, the drain after a dropped word
       line, or the offline flag of a timed-out die, could start between
       two entries of one 12-entry run.
       The first entries reserve the word line and the rest fail, so its
       program waits for fills that are never requested.
     - None needed in the design. A run is checked once, at its first
       entry, and the other entries take its verdict. The specification
       now says so.
     - no failing case to cover
   * - S9
     - high
     - A reset queued behind a program of the same chunk that fails. The
       erase waits only for reads, so it can reach the die, alone or
       paired, before the chunk is offline, and a passing erase frees a
       block that just failed a program.
     - An erase waits for the die's previous program to report. The
       erase of a chunk whose mark has the program failure cause never
       reaches the die and ends with Invalid Reset, and such erases are
       never paired.
     - not yet covered
   * - S10
     - medium-high
     - A die busy after ``rst_n`` is polled without a limit, so the
       rebuild never ends and CSTS.RDY never rises for any die.
     - The poll after rst_n was already timed. A die that times out
       there now goes offline, and its chunks are rebuilt offline.
     - not yet covered
   * - S11
     - medium
     - A retry's read offset stays set on a die across ``rst_n`` (a
       timeout in the restore, or ``rst_n`` between set and restore), so
       the rebuild reads that die at the wrong offset.
     - After rst_n each die's read offset is set to 0 before its first
       own cycles.
     - not yet covered
   * - S12
     - high
     - A copy source in the buffer takes its reader reference before its
       destination fails the check. The source is then never read, so
       the reference is never dropped and the slot leaks.
     - A destination that fails after its source hit the buffer sends a
       drop of the source's reader reference to sm_wbuf.
     - ``wbuf::copies_into_reserved_slots``,
       ``top_copy_paths::CopySourceUnwritten``
   * - S13
     - high
     - Consecutive NAND sources in one page merge into one read op, and
       a later destination of the merged group fails its check. Its
       source's codewords land in a slot returned at the check.
     - Copy sources are never merged. A NAND source becomes its own read
       op, sent only after its destination passed.
     - not yet covered
   * - S14
     - medium
     - A retry pass writes a copy source codeword again after the
       destination slot counted as filled and dropped its fill
       reference. A drop of the word line then frees the slot under the
       late write.
     - The copy writer writes each codeword of an entry once and drains
       repeats, and the codeword that completes a slot is its last
       write.
     - not yet covered
   * - S15
     - low
     - ``rst_n`` between the two halves of a two-plane program or erase
       leaves the die with an unfinished sequence whose outcome is not
       specified.
     - A die drops an unfinished two-plane sequence on any other
       command, so the word line stays erased on both planes.
     - ``top_plane::ResetInsidePair``
   * - S16
     - low
     - A transfer error and a program failure meet on one chunk. Which
       cause later dropped word lines report depends on host latency
       against tPROG.
     - A dropped word line takes the cause of the lowest failed word
       line of its chunk, and a head program is dropped only after the
       die's previous program reported.
     - not yet covered
   * - S17
     - medium-high
     - The record of a die timeout must be written to the die that timed
       out, which takes no further NAND cycles, so those chunks came
       back after ``rst_n``.
     - Record ops are still sent to a die after its timeout. A die that
       stays busy times out the record op, and its chunks come back from
       their probes (a stated limit).
     - not yet covered
   * - S18
     - medium
     - A normal shutdown after a program failure reports SHST complete
       while the offline chunk's unsafe sectors are safe only in DRAM.
       An offline chunk cannot be padded.
     - None in the design. The specification states the limit.
     - not yet covered
   * - S19
     - medium
     - Padding that reaches word line 63 leaves no erased word line, so
       the rebuild skipped its padding check and counted the padding as
       data up to WP 768.
     - The rebuild reads the padding marks of the last programmed word
       lines also when none is erased.
     - ``top_record::ShutdownPaddingAcrossReset`` (padding up to word
       line 63)
   * - S20
     - medium-high
     - ``rst_n`` cutting a record program made the last record word line
       undecodable, and the rebuild, reading only that word line, lost
       every earlier record of the die.
     - The rebuild decodes the word line below an undecodable last
       record word line.
     - not yet covered
   * - S21
     - medium
     - The padding walk released a chunk's window before its padding
       passed, so a failing padding program left acknowledged unsafe
       sectors without their buffered copy.
     - The window is released only when the last padding word line
       passes, and a failed padding program keeps it.
     - not yet covered
   * - S22
     - low
     - With one usable record block, a full block is erased and written
       again in place, and ``rst_n`` between the two loses the die's
       record.
     - None. The specification states the limit.
     - not yet covered

Protocol models
---------------

The Murphi models of ``model/`` found three faults in the amended plan
before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - M1
     - high
     - CC.EN cleared while a program was on the die. The reservation pointer
       went back to WP, then the program passed and WP moved past RP.
     - RP returns to the first word line that never started.
     - ``top_review::DisableDuringFirstProgram``
   * - M2
     - high
     - A row read in the cycle after it was written came back old, because
       the RAM returns the old word on a same-cycle write, and the update was
       lost.
     - The modify stage forwards from the row written now and the row written
       one cycle earlier.
     - ``model/chunk_pipeline.m``, ``model/count_pipeline.m``, the
       ``sm_wbuf_ref`` proof
   * - M3
     - medium
     - A lookup that missed on a slot with count zero freed the slot again.
     - Only a drop that takes a count to zero frees the slot.
     - ``model/count_pipeline.m``, the ``sm_wbuf_ref`` proof
