Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. Each finding below is a case that fails on the
plan as first written, with the fix now in the design and the test or run
that covers it. A second review of the amended plan added S1 to S6.

Where the covering column says *none yet*, no test exercises the case in the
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

Multi-plane review
------------------

The pairing rule and the two-plane cycles were reviewed in the same way
before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - P1
     - high
     - A reset queued behind a program of the same chunk went to the die,
       alone or paired with the other plane's erase, before the program's
       failure was marked, and erased a block that had just failed.
     - An erase is ready only after the die's previous program has
       reported, and two erases pair only when neither chunk holds a failed
       word line.
     - none yet
   * - P2
     - low
     - ``rst_n`` between the two halves of a pair left the die with one
       plane's part, and its outcome was not specified.
     - A die drops an unfinished two-plane sequence on any other command,
       so the word line stays erased on both planes.
     - ``top_plane::ResetInsidePair``
