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
     - ``top_copy::CopySourceUncorrectable`` (retries exhausted on one
       source of 36), ``top_copy::CopyCommandErrors`` (sources that fail
       their check), ``top_copy_paths::CopySourceUncorrectable`` and
       ``top_copy_paths::CopySourceUnwritten``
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
     - ``top_review::ResetBehindQueuedReads`` (guard 1),
       ``top_copy::CopyWithinOneDie`` (copy within one die, guard 1)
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
       and returns unused credits after the check.
     - ``top_copy_load::CopyOpCredits`` (85 copies of 12 sources on one
       die)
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
     - Shutdown pads each open chunk until its data is safe, and the rebuild
       excludes padding word lines from WP.
     - ``top_record::ShutdownPaddingAcrossReset``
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
     - Run-time offline chunks are recorded in block 511 of their die and
       applied at the rebuild.
     - ``top_record::OfflineRecordAcrossReset``
   * - S6
     - medium
     - With a full CQ, CSTS.RDY fell only after CAP.TO had expired.
     - DRAIN_LIMIT (233 ms) plus the longest timeout fits well inside CAP.TO
       (1 s).
     - ``top_review::DisableWithFullCompletionQueue``

Offline record and padding
--------------------------

The rules of the offline record and of the shutdown padding were reviewed in
the same way once they were specified.

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - P1
     - medium-high
     - A die that timed out took no more ops, so the record of its own
       timeout never reached it and its chunks came back after ``rst_n``.
     - Record ops are still sent to a die after its timeout, after a poll
       finds it ready. A die that stays busy is not recorded, which the
       specification states.
     - ``top_record::OfflineRecordAcrossReset``
   * - P2
     - medium
     - After a program failure, the unsafe word lines of the offline chunk
       were still only in DRAM when SHST reported complete.
     - Stated as a limit. No program may go to a failed block.
     - none (a stated limit)
   * - P3
     - medium
     - Padding that reached word line 63 was counted as data after
       ``rst_n``, because the padding check ran only below WP 768.
     - The rebuild reads the padding marks of the last programmed word lines
       also when none is erased.
     - ``top_record::ShutdownPaddingAcrossReset``
   * - P4
     - medium-high
     - A record program cut by ``rst_n`` left an undecodable last word line,
       and the rebuild lost every earlier record of the die.
     - The rebuild decodes the word line below an undecodable last one.
     - none yet
   * - P5
     - medium
     - The padding walk released the window before the padding passed, so a
       failed padding program left unsafe sectors to be read from NAND.
     - The window is released when the chunk's last padding word line
       passes, and kept when one fails.
     - none yet
   * - P6
     - low
     - With one usable record block, a ``rst_n`` between its erase in place
       and the program lost the die's record.
     - Stated as a limit.
     - none (a stated limit)

Protocol models
---------------

The Murphi models of ``model/`` found three faults in the amended plan
before the RTL was written, and a fourth in the reservation pointer rule of
the failure paths.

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
   * - M4
     - high
     - Word lines 0 and 1 of a chunk reserved, then word line 0 dropped. RP
       went back to 0 while word line 1 was still reserved, so a new write
       reserved word line 1 a second time.
     - After a drop the chunk drains: writes fail with Write Next Unit until
       every word line reserved before the drop has ended, and RP then
       equals WP.
     - ``model/chunk_pipeline.m``, ``top_fail_drops::TransferErrorLateDrops``

Failure paths
-------------

The rules of busy timeouts, drop causes and the drain after a drop were
reviewed in the same way once specified.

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
     - Failed word line marks were cleared only by a later program at or
       below them or by an erase. Chunks that failed and were never written
       or reset again held all four marks of their die, so a fifth failure
       let a later word line be programmed above a dropped one.
     - The chunk table frees a chunk's mark when its drain ends.
     - ``top_fail_drops::TransferErrorDropsOnFiveChunks``
   * - P2
     - high
     - A reset queued behind a program of its chunk could reach the die as
       soon as the die was idle, before the program failure was marked, and
       the passed erase brought the offline chunk back as free.
     - An erase waits for the die's previous program to report, and an
       erase of a chunk that failed a program is not sent. The reset fails
       with Invalid Reset.
     - none yet
   * - P3
     - medium-high
     - A die still busy after ``rst_n`` left its chunks closed and full after
       the rebuild.
     - The poll after ``rst_n`` is timed, the die goes offline and its
       chunks are rebuilt as offline.
     - none yet
   * - P4
     - medium
     - A die could keep a retry read offset across ``rst_n``, so the rebuild
       read it at the wrong level.
     - The first op after ``rst_n`` sets the read offset of its die to 0.
     - none yet
   * - P5
     - low
     - The cause of a dropped word line depended on whether host data or a
       program status of an earlier word line arrived first.
     - A program is dropped only after the die's previous program has
       reported, so it takes the cause of the lowest failed word line below
       it.
     - ``top_fail_drops::ProgramFailureLateDrops`` (program failure cause
       only)

A case where the drain or the offline flag seemed to start between the
entries of one word line is not a fault, because a write run is checked as
a whole at its first entry.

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
   * - T1
     - high
     - A reset queued behind a program of its chunk could leave paired with
       the other plane's erase before the program failure was marked, so the
       failed block was erased.
     - Two erases pair only when neither chunk holds a failed word line
       mark, and each waits for the die's previous program (P2).
     - ``top_plane_fail::ResetsBehindFailedPair``
   * - T2
     - low
     - ``rst_n`` between the two halves of a pair left the die with one
       plane's part, and its outcome was not specified.
     - A die drops an unfinished two-plane sequence on any other command,
       so the word line stays erased on both planes.
     - ``top_plane::ResetInsidePair``
