Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. Each finding below is a case that fails on the
plan as first written, with the fix now in the design and the test or run
that covers it. A second review of the amended plan added S1 to S6, and a
review of the rules for the failure paths, the offline record and shutdown
padding, vector copy and multi-plane grouping added S7 to S22. S23 was
found later by reasoning through a busy timeout after ``rst_n``. A review of
the window release and mark free paths in the RTL added W1 and W2. A
timing repair in the RTL was worked through the same way and added T1,
the routed decoder's missed clock added T2, and the routed BCH shell's
missed clock added T3. The port registers of ``sm_queue`` and ``sm_vector``
and the loading of the register slice's skid entry added T4 to T6. The
four-state runs on the macro models after those changes added T7 and T8.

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
       failed word line), ``top_fail::ProgramFailureReadsInFlight`` (reads
       checked before and during the failure)
   * - R2
     - high
     - A failure path dropped a slot's residency while host data was still
       landing in it. The slot was reused and the late beats corrupted the
       next write.
     - Each slot holds a fill reference until its last DRAM write is
       acknowledged or its cancelled transfer has drained. Failure paths drop
       only residency.
     - ``wbuf::random_interleavings`` (fills, cancels and drops on few
       slots), ``top_fail_drops::ProgramFailureLateDrops`` and
       ``top_fail_drops::TransferErrorLateDrops`` (a failure while a later
       write's data is held back)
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
     - ``top_fail_load::ProgramFailureUnderLoad`` (a known failure: the
       offline record write costs the failing die's channel up to 6.9%),
       and the ``top_fail_die`` tests (other dies keep working while one is
       stuck busy)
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
       masked), ``top_irq_mask::TagsNotHeldByCoalescing`` (256 commands
       under a threshold of 256, on a queue deeper than the threshold and on
       one of 16 entries)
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
     - ``top_copy_credit::CopyOpCredits`` (85 copies of 12 sources on the
       first die of each channel)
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

Failure paths, record, copy and multi-plane
-------------------------------------------

The rules of the failure paths, the offline record and shutdown padding,
vector copy and multi-plane grouping were reviewed in the same way once
they were specified, by working concrete cases on one chunk or one die
with failures, CC.EN and ``rst_n`` in mid-operation.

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
     - A die holds four failed word line marks, and a mark was freed
       only by a later program at or below it or by an erase. Marks of
       chunks never written again (a free chunk after a dropped first
       word line, an offline chunk) filled the die, and the next drop
       lost its mark or stalled the die.
     - sm_chunk tells sm_sched when a chunk's drain ends, and the die
       frees the chunk's mark.
     - ``top_fail_drops::TransferErrorDropsOnFiveChunks``
   * - S8
     - low
     - As the rule was first written, the drain after a dropped word
       line, or the offline flag of a timed-out die, could start between
       two entries of one 12-entry run, leaving a program that waits for
       fills never requested.
     - None needed in the design. A run is checked once, at its first
       entry, and the other entries take its verdict. The specification
       now says so.
     - no failing case to cover
   * - S9
     - high
     - A reset queued behind a program of the same chunk that fails. The
       erase waited only for reads, so it could reach the die, alone or
       paired, before the failure was marked, and the passing erase
       brought the offline chunk back as free.
     - An erase waits for the die's previous program to report. The
       erase of a chunk whose mark has the program failure cause never
       reaches the die and ends with Invalid Reset, and such erases are
       never paired.
     - ``top_fail_drops::ResetBehindProgramFailure``,
       ``top_plane_fail::ResetsBehindFailedPair`` (the paired case)
   * - S10
     - medium-high
     - A die still busy after ``rst_n`` had its chunks rebuilt closed
       and full.
     - The poll after ``rst_n`` is timed. A die that times out there
       goes offline, and its chunks are rebuilt offline.
     - ``top_fail_reset::ResetWithStuckDieAndStaleOffset``
   * - S11
     - medium
     - A retry's read offset stayed set on a die across ``rst_n`` (a
       timeout in the restore, or ``rst_n`` between set and restore), so
       the rebuild read that die at the wrong offset.
     - The first op of each die after ``rst_n`` sets its read offset to
       0.
     - ``top_fail_reset::ResetWithStuckDieAndStaleOffset``
   * - S12
     - high
     - A copy source in the buffer took its reader reference before its
       destination failed the check. The source was then never read, so
       the reference was never dropped and the slot leaked.
     - A destination that fails after its source hit the buffer sends a
       drop of the source's reader reference to sm_wbuf.
     - ``wbuf::copies_into_reserved_slots``,
       ``top_copy_paths::CopySourceUnwritten``
   * - S13
     - high
     - Consecutive NAND sources in one page merged into one read op, and
       a later destination of the group failed its check, so its
       source's codewords landed in a slot returned at the check.
     - Copy sources are never merged. A NAND source becomes its own read
       op, sent only after its destination passed.
     - not yet covered
   * - S14
     - medium
     - A retry pass wrote a copy source codeword again after the
       destination slot counted as filled and dropped its fill
       reference. A drop of the word line then freed the slot under the
       late write.
     - The copy writer writes each codeword of an entry once and drains
       repeats, and the codeword that completes a slot is its last
       write.
     - not yet covered
   * - S15
     - low
     - ``rst_n`` between the two halves of a two-plane program or erase
       left the die with an unfinished sequence whose outcome was not
       specified.
     - A die drops an unfinished two-plane sequence on any other
       command, so the word line stays erased on both planes.
     - ``top_plane::ResetInsidePair``
   * - S16
     - low
     - The cause of a dropped word line depended on whether host data or
       the program status of an earlier word line arrived first.
     - A program is dropped only after the die's previous program has
       reported, so it takes the cause of the lowest failed word line
       below it.
     - ``top_fail_drops::ProgramFailureLateDrops``,
       ``top_fail_drops::DropCauseOfLowestFailure``
   * - S17
     - medium-high
     - A die that timed out took no more ops, so the record of its own
       timeout never reached it and its chunks came back after
       ``rst_n``.
     - Record ops are still sent to a die after its timeout, once a poll
       finds it ready. A die that stays busy is not recorded, which the
       specification states.
     - ``top_record::OfflineRecordAcrossReset``
   * - S18
     - medium
     - After a program failure, the unsafe word lines of the offline
       chunk were still only in DRAM when SHST reported complete. An
       offline chunk cannot be padded.
     - None in the design, since no program may go to a failed block.
       The specification states the limit.
     - none (a stated limit)
   * - S19
     - medium
     - Padding that reached word line 63 was counted as data after
       ``rst_n``, because the padding check ran only below WP 768.
     - The rebuild reads the padding marks of the last programmed word
       lines also when none is erased.
     - ``top_record::ShutdownPaddingAcrossReset``
   * - S20
     - medium-high
     - A record program cut by ``rst_n`` left an undecodable last word
       line, and the rebuild lost every earlier record of the die.
     - The rebuild decodes the word line below an undecodable last one.
     - ``top_record_faults::RecordProgramCutByReset``
   * - S21
     - medium
     - The padding walk released the window before the padding passed,
       so a failed padding program left acknowledged unsafe sectors to
       be read from NAND.
     - The window is released when the chunk's last padding word line
       passes, and kept when one fails.
     - ``top_record_faults::PaddingProgramFailure``
   * - S22
     - low
     - With one usable record block, ``rst_n`` between its erase in
       place and the program lost the die's record.
     - None. The specification states the limit.
     - none (a stated limit)
   * - S23
     - high
     - A die timed out after ``rst_n`` with open chunks that the rebuild
       had found and that took no write since. The walk went only through
       the chunks holding a window, so these showed offline but got no
       notification entry and no record bit, and came back open after the
       next ``rst_n``.
     - The walk sends every row of the die through the table pipeline once
       the rebuild has ended, and an event never leaves a row of an offline
       die open.
     - ``top_notes::RebuiltOpenChunksOfTimedOutDie``, and the walk
       assertions of the chunk table checker

Window reuse and the mark free
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - W1
     - high
     - The reset of an offline chunk released its window while word lines of
       the chunk reserved before the failure still waited in the die queue
       for their host data. The window could then be attached to a new chunk
       of the unit, and a late pass of an old program would have moved its
       slots into the new chunk's ring and moved its safe pointer. No
       top-level case was found in which such a program passes, because the
       die queue drops the later word lines of a failed chunk, but the
       window did not depend on that.
     - Every buffer event carries its op's chunk. A pass moves slots into
       the ring, and an erase start releases the window, only when that
       chunk still holds the window. Any other pass only drops residency.
     - ``wbuf::late_ends_after_window_reuse`` (a pass before and after the
       new attach, a failure and an erase start of the old chunk),
       ``top_fail_drops::OfflineResetWindowReuse``
   * - W2
     - medium
     - The mark free from sm_chunk reached the die queues within three
       cycles and relied on a new failure of the same chunk taking longer.
       With one more stage on either side a free could clear the mark of a
       failure after the drain, and a later word line reserved before that
       failure would have been programmed above it.
     - The mark free is a valid/ready message that sm_sched answers once the
       mark is gone, and the chunk keeps draining until the answer has come
       back, so no word line is reserved while the free is on its way.
     - ``top_fail_drops::TransferErrorLateDrops``,
       ``top_fail_drops::TransferErrorDropsOnFiveChunks`` (drains that end
       and chunks written again), the ordering assertion in the sm_sched
       checker, ``model/chunk_pipeline.m``

Timing repairs
--------------

``sm_chan`` now sets up each bus sequence in its first command cycle instead
of at the grant, and the change showed no fault in the cases of T1. T2 is a
timing fault of the decoder and T3 one of the ``sm_bch`` shell around the
decoder and encoder macros, both of which showed only after routing.

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - T1
     - none
     - The address, command bytes, word count and codeword transfer of a
       bus sequence are taken from the running die's op and request one
       cycle after its grant. Cases worked through: a die whose previous
       sequence ends in the cycle of another die's grant, the plane 1 part
       of a pair, the second word of a marker scan, and a retry read after
       its Set Features.
     - No change needed. A die changes its page, plane and scan step only
       when its own sequence ends, takes a new op only when idle, and is
       never granted in the cycle its sequence ends, so the first command
       cycle sees what was granted. The codeword transfer start moves one
       cycle later and still comes before the first read word.
     - ``top_io``, ``top_plane`` and ``top_fail_die`` (bus sequences
       against the die model), the sequence source assertion of the
       ``sm_chan`` checker
   * - T2
     - high
     - The routed ``sm_bch_dec`` missed setup at WC by 554.5 ps. Each of
       the 560 term bits of the Chien search fed 361 to 478 of the 896
       position sum bits, and on the worst path the inverters and buffers
       that carried a term bit across the die took 1,200 ps of the cycle.
     - Eight copies of the term registers, one for each group of 8
       positions, each loaded with the same next value and read only by its
       group's sums, kept apart in synthesis by the ``keep`` attribute.
       Pace and latency are unchanged.
     - the ``sm_bch_dec`` row of the layout table (``make pnr-unit
       UNIT=sm_bch_dec``: +140.0 ps setup at WC, sums +169.6 ps),
       ``bch`` and ``top_media`` for the unchanged decoding
   * - T3
     - high
     - The routed ``sm_bch`` shell, with the decoders and the encoder as
       hard macros, missed setup at WC by 307.6 ps on 208 endpoints. Every
       failing path crossed a macro pin and then a shell port or a second
       macro pin within the cycle (decoder ready to ``bch_chan_dec_ready``,
       decoder idle through the channel arbiter into a decoder's start,
       ``chan_bch_dec_valid`` into a decoder), while the port budget leaves
       each unit 70% of the cycle inside its pins.
     - Every signal into a macro leaves a shell register and every signal
       out of one ends in a shell register: two-entry register slices with
       a registered ready on every stream, a registered start and idle flag
       with the started decoder counted busy until its last beat is in its
       slice, and a reset release register. Each crossing adds one cycle and
       the restart of a decoder two, so a decoder takes a codeword every
       140 cycles in place of 138.
     - the ``sm_bch`` row of the layout table (``make pnr-unit
       UNIT=sm_bch`` on commit 7f656ce: +140.7 ps setup at WC), ``bch``
       (decoder rate 7.314 bytes a cycle) and the start and intake
       assertions of the sm_bch checker
   * - T4
     - medium
     - ``sm_queue`` missed setup in its layout by 180.3 ps at WC on three
       paths from an input port to an output port: the SQE response ready
       followed the command readies of ``sm_vector`` and ``sm_admin``, the
       fatal report followed the host port's error in the same cycle, and
       the MSI-X ready followed the message valid.
     - The last beat of an SQE waits while the SQE before it is held, the
       fatal report and the MSI-X ready come from registers, and a message
       waits in a register of its own and still goes ahead of a waiting
       CQE. CSTS.CFS and an MSI-X write each come a cycle later.
     - the ``sm_queue`` row of the layout table (``make pnr``),
       ``top_ports``, ``top_irq_quick`` (message bound), the new port
       register assertions of the sm_queue checker and the posting progress
       proof
   * - T5
     - high
     - Registering the SQE intake of ``sm_vector`` opened a window of one
       cycle in which an SQE waits in the intake register without a tag, so
       an SQ deletion arriving then would find no tag to mark and the
       command would run after its queue was deleted.
     - The deletion is kept with the SQE in the intake register and marks
       its tag when the SQE takes one, so the command completes with 0x008.
     - none yet aims at the window; ``top_cover::AbortAndDeletionWhileListsLoad``
       and ``top_ports`` pass through the registered intake
   * - T6
     - none
     - The register slice (``sm_skid``) now loads its skid entry in every
       cycle in which the entry is free, rather than on a push. Cases
       worked through: a push while the output stalls, a push in the cycle
       the output drains, and the first cycle after reset.
     - No change needed. The entry is read only while it is valid, it
       becomes valid only in a cycle that loads it, and it is free exactly
       when the registered ready is high, so the data it holds when valid is
       the pushed beat.
     - every top-level suite through the slices at the unit ports, the
       handshake checkers at those ports
   * - T7
     - low
     - The offer register of each die in ``sm_sched`` took the pair id of
       an offer without a partner from the empty partner slot, whose data
       register has no reset. In four states the first scan op after
       reset reached the channel with a clear pair valid beside an unknown
       id, which the handshake checker of the op port flags. No channel
       reads the id of a clear pair, so two-state runs showed nothing.
     - The pair id is zero unless the partner slot holds a matched
       partner (a mask by the flop that says so), so no logic level is
       added to the offer path.
     - ``top_bringup_macros`` and ``top_min_macros`` in ``make test``
       (every test failed before the mend)
   * - T8
     - low
     - A copy source entry that did no buffer lookup took the buffer slot
       of the last lookup, a register without reset. The first copy after
       reset whose sources fail their check sent ``sm_wbuf`` a cancel
       with an unknown source slot. ``sm_wbuf`` ignores the slot of a
       cancel, so only the handshake checker saw it, in four states.
     - The source slot is masked by the registered hit flag of the entry.
     - ``top_min_macros::CopyFirstFromUnwrittenSource`` (failed before
       the mend), ``top_copy_load`` on the macro models in four states
       (failed before the mend)

Protocol models
---------------

The Murphi models of ``model/`` found three faults in the amended plan
while the RTL was being written, and a fourth in the reservation pointer rule of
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
     - ``model/chunk_pipeline.m``, ``top_fail_drops::TransferErrorLateDrops``,
       ``top_fail_drops::TransferErrorDropsOnFiveChunks``

Short record write
------------------

The record write was changed to latch only the first codeword and the marks
of each page, after the program failure under full load missed its target.
The change was reviewed as the plan was, with a record write that meets a
read transfer on the same channel, ``rst_n`` in each part of the page
sequence, and a record op that is the first op of a die after its busy
timeout. A page sequence holds the bus from 80h to its last command, so no
other die's cycle comes between the 85h and the marks. A ``rst_n`` anywhere
before the final 10h leaves the word line erased, as it did with full
pages, so neither case needed a change.

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - P1
     - medium
     - A program failure under full load. The record write that follows it
       latched three full pages (26,262 data latch cycles and 48 encoder
       codewords), and the other dies of the failing die's channel lost
       6.9% to 7.2% of their throughput against the limit of 5%
       (``make test-top_fail_load``).
     - A record page latches codeword 0, moves with 85h to column 17,504 and
       latches the two mark words. The die keeps the other columns erased.
       The program buffers request three codewords for a record op.
     - ``top_fail_load::ProgramFailureUnderLoad``
   * - P2
     - high
     - A short record page without its marks. The rebuild's search over
       word lines then reads the record word line as erased, and the next
       record write programs it a second time.
     - The data input always ends with the programmed and padding marks. The
       testbench checks every record page for its codeword, its erased
       columns, its mark and its 549 data words.
     - ``top_record::OfflineRecordAcrossReset``,
       ``top_record_faults::RecordProgramCutByReset``
   * - P3
     - medium
     - A die that answers again after its busy timeout takes its record op
       with a poll and a Set Features first. Had the short form been keyed on
       the op alone, the two-word Set Features would have sent 85h in its
       data phase.
     - The short form is chosen only for a program sequence of a record op.
       The channel checker allows 85h only after the 547 words of a
       program's first codeword.
     - ``top_record::OfflineRecordAcrossReset``

Queue counts and interrupts
---------------------------

Synthesis warnings and a review of the queue and interrupt units found the
following weaknesses after the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - Q1
     - medium
     - With NUM_IO_QUEUES + 1 not a power of two (the default build of 17
       queues), a queue ID or vector of QID_W or VEC_W bits could address
       past the end of a context array, the PBA or a RAM wrapper, and
       synthesis is free to return any value there.
     - Context arrays are read through copies padded with zeros to the
       entries their index can address, the class arrays of the arbiter
       hold eight entries, and the base address RAMs and the MSI-X table
       are as deep as their address reaches.
     - ``make lint`` on the q3 build, ``top_q3::CreateErrorOrder``,
       ``top_bringup::AdminQueueErrors``
   * - Q2
     - low
     - With NUM_IO_QUEUES of 3, 7, 15, 31 or 63 every vector field value
       that fits VEC_W bits names a vector, so an out-of-range vector was
       rejected early. A Create I/O CQ with a bad queue ID or size and a
       bad vector reported Invalid Interrupt Vector first.
     - The command carries a flag for a vector out of range, and sm_queue
       checks it in the order the specification gives.
     - ``top_q3::CreateErrorOrder`` (every mix of bad ID, size, vector and
       PC in a build of three I/O queues)
   * - Q3
     - medium
     - ``sm_queue_irq`` could not see the MSI-X mask and took a request as
       sent when the MSI-X logic stayed busy after taking it. Whether a
       completion was covered by a waiting message then depended on host
       port timing, so message counts were not exact, and the function mask
       was not honoured at all.
     - The vector masks and the function mask reach ``sm_queue_irq``
       directly, which keeps the pending bits and an owed count per vector.
       Every completion is counted and owed messages are never merged.
     - ``top_irq::MaskMidTraffic``, ``top_irq::FunctionMask`` and the other
       ``test_irq_exact`` tests (exact counts of back-to-back completions),
       the ``sm_queue_irq`` proof (owed count, pending bit and mask rules)

Copy sources by page
--------------------

Grouping the NAND sources of a copy into one read op a page was worked
through the cases below before the RTL was changed: a source that fails to
decode, a source page whose sectors go to two destination chunks, a copy and
a reset of its source meeting, and CC.EN cleared in mid-copy. The reset and
disable cases needed no change. A reset checked between two sources of one
page flushes the pending read before its erase, as it does for a host read,
and the sources checked after it fail their check. A disable cancels the
grouped op as a whole, and each of its sources then takes the failure path
below.

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - C1
     - high
     - Entries 10 to 13 of a copy read one page, entries 0 to 11 fill a word
       line of one chunk and entries 12 to 23 one of another, and the sources
       of entries 11 and 12 stay uncorrectable. The op's outcome carried one
       failure notice, for its first entry, so the fill of the second chunk's
       word line was never cancelled and its program waited at the head of
       its die forever.
     - The outcome carries a mask of failed sectors with the decoded
       codewords of each, and ``sm_recover`` sends one notice per failed
       source to the copy writer.
     - ``top_copy_pages::CopyPageAcrossTwoChunks``

Rebuild and array reads
-----------------------

A known test failure showed two rules of the rebuild meeting on one chunk,
and synthesis warnings pointed at array reads that can pass the end of
their array in some builds.

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - B1
     - medium
     - A die stays busy from its first page read after ``rst_n``. Its two
       record chunks ended the rebuild offline with WP 768, as the rule for
       the chunks of a timed-out die gives, where the rule for the record
       chunks gives WP 0.
     - The record chunk rule comes first. The record chunks end offline with
       WP 0 on every die, and only the other chunks of a timed-out die whose
       probes had not finished get WP 768. The chunk table checker asserts
       both rules.
     - ``top_offline::RebuildTimeout``
   * - B2
     - low
     - Where an array's depth is not a power of two (the depth-3 FIFOs, the
       three write streams of the DRAM arbiter and of the buffer reads in
       the max build, the five or seven DMA reports, the one decoder of the
       copy writer in the min and q3 builds, and register files of 274,
       6,144 and 12,288 words), its
       index has codes past the last entry. The design never produces them,
       but synthesis may return any value there, so a proof against the
       netlist can fail.
     - The FIFO, arbiter, buffer read, copy writer and report reads map
       those codes to the last entry. No user of the register file wrapper may present an address
       at or past its depth, and a checker bound to every instance asserts
       this. The wrapper's flop model skips such a read and its macro row
       select maps it to the last row.
     - ``make elab`` and ``make lint`` on the default, reduced, min, max and
       q3 builds, ``make test-wbuf``, and ``top_io``, ``top_traffic`` and
       ``top_copy_paths`` on the reduced build

Die faults, pair counts and host reads
--------------------------------------

Tests and probes of the release found the following faults. They were not
found by a review of the plan, and the fixes were not reviewed by anyone
apart from their writers.

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - F1
     - medium
     - A normal shutdown pads three open chunks of one die, and the die
       stays busy on the first padding program until its limit. The
       channel still sent the other padding programs to the die after its
       timeout.
     - Padding programs of a die that has timed out end as timed out with
       no bus cycle, and their chunks go offline. (At the time only record
       writes and erases still reached such a die; since F7 no op does.)
     - ``top_record::ShutdownPaddingOnTimedOutDie``, the channel die
       checker
   * - F2
     - low
     - TIMEOUT_PROG lowered while a program is held busy. The new limit
       applied to the program already waiting, which then timed out.
     - Each die latches the limit of its op's kind when the op starts.
     - ``top_fail_die::BusyLimitWrittenDuringWait``
   * - F3
     - low
     - A two-plane program times out with another pair queued behind it.
       PAIRED_PROGRAMS counted both pairs, though the second failed
       without a bus cycle.
     - A channel reports the final confirm of each pair as it goes to the
       die, and the scheduler counts those reports.
     - ``top_cover::TwoPlaneTimeouts``, the scheduler and channel checkers
   * - F4
     - medium
     - A write behind a PRP list with one microsecond of host latency.
       Fills had 31 read IDs, since one was kept for list reads, and a
       read's ID came back only after its whole landing slot drained, so
       data moved at 13.36 bytes a cycle against the specified 13.7.
     - Fills may take the kept ID while no list or SQ read waits, and a
       fill takes each beat as it lands, so its ID frees two cycles after
       the last beat.
     - ``top_host_rates::PrpListMicrosecondRate`` (14.15 bytes a cycle),
       ``top_host::WriteDataErrorInsideBurst``
   * - F5
     - low
     - A destination cancel was shown on the slot copy write port while no
       copy data waited. When the write arbiter refused it and copy data
       then landed, the port showed the copy beat in its place, so a
       refused write changed its payload. The arbiter and the write FIFO
       act only on a taken beat, so no write was lost, but the port broke
       the handshake rule (seen as an assertion in ``top_copy_load``).
     - Once a cancel is shown and refused, ``sm_wbuf_copy`` keeps it on the
       port until it is taken and holds the copy data back meanwhile.
     - ``wbuf::cancels_among_slot_copies``,
       ``top_copy_load::RandomCopyTraffic``
   * - F6
     - low
     - POLL_INTERVAL, a POLL_DELAY register or a RETRY_OFFSET written while
       a long program or retry read runs. The channel read the registers
       at each poll and at the Set Features of the retry, so the op already
       on the die took the new value, against the rule that a vendor
       register applies from the next op.
     - Each die latches the poll delays, the poll interval and the retry
       offset with the busy limit when the op starts.
     - ``top_chan_limits::PollDelaysFromNextOp``,
       ``top_chan_limits::PollIntervalFromNextOp`` (both failed before the
       fix), ``top_chan_limits::RetryOffsetsFromNextOp`` (passed before it,
       since the window is not reached from the register port)
   * - F7
     - medium
     - A die stays busy for good and times out with bits to record. Record
       ops were still sent to it, so the one record writer waited the whole
       program limit (29 ms at the reset value) for each, and the record
       write of a program failure on another die, a disable and a normal
       shutdown all waited behind it.
     - No op of any kind reaches a die after its timeout, and the record
       writer never picks a timed-out die.
     - ``top_chan_limits::StuckDieHoldsNoRecordWrite`` (failed before the
       fix), the channel die and record checkers
   * - F8
     - medium
     - A die times out, then answers again, and ``rst_n`` follows. The die
       could not keep its own record, so the rebuild found the chunks that
       the timeout took offline open or free, and the timeout was hidden
       from the host.
     - Every record carries a mask of the retired dies, and a timeout gives
       each other die a record write. The rebuild ORs the masks of all
       valid copies and brings every chunk of a retired die back offline
       at WP 768 with a cause 4 entry.
     - ``top_chan_limits::TimedOutDieAnswersAfterReset`` (failed before
       the fix)
   * - F9
     - low
     - Builds with one die per channel (min, q3). Reads of the per-die
       tables in the channel and of the per-decoder status in the decoder
       merge used a one-bit index into one-entry tables, which synthesis
       flagged because simulation and the netlist may then differ.
     - The selects read copies padded to a power of two, and the design
       read check now reads every shipped build and fails on that warning.
       The same check then found such reads in the record gather and word
       lanes of the buffer record store, which were written the same way.
     - ``make elab`` on the default, reduced, min, max and q3 builds
   * - F10
     - medium
     - A busy timeout makes its notification entries over a walk of up to
       about 2,000 cycles. An entry added after the host's Get Log Page of
       0xD0 took its header, but before that read completed, raised its
       event while the type was still masked. The event was merged and
       dropped, so a host that reads the log at each event never learnt of
       the entry unless a later one followed.
     - A read of 0xD0 with RAE = 0 that ends behind the ring raises a new
       vendor specific event as it ends.
     - ``top_offline_more::EventAfterReadBehindRing``, which holds the write
       responses of the read's data while an erase failure adds an entry,
       and failed before the fix with the waiting request never completed.
       ``top_offline::NotificationsAtEachEvent`` passed before the fix too,
       because its reads did not meet that window.
   * - F11
     - medium
     - A die times out on a padding program during a normal shutdown. The
       ends of record and padding ops bypass ``sm_recover``, which alone set
       the die's offline flag in the chunk table, so the die was never
       retired. No other die took a record write carrying it in the mask,
       SHST still read 10, and after ``rst_n`` its padded chunk came back
       closed at WP 12.
     - A record or padding op that ends with timeout status sets the
       offline flag of its die as the end is taken, ahead of its pad end.
       The record unit reports busy until the new retirement has marked the
       other units pending, so SHST reads 10 only after their writes.
     - ``top_record::ShutdownPaddingOnTimedOutDie`` (failed before the fix)
   * - F12
     - medium
     - Set Features Arbitration gives HPW 200, and two high reads open a
       round of 201 high commands. CC.EN is cleared and set again, so every
       weight reads 0. The arbiter kept its credits and grant counts through
       the disable, so the next 12 high reads were all fetched before any of
       12 waiting low reads, where each round must hold one of each.
     - A disabled controller holds the arbiter's credits, grant counts and
       round-robin pointers at their reset values, and the first weighted
       grant after the enable starts a round.
     - ``top_min::WeightedRoundRobinAfterDisable`` (failed before the fix),
       the queue checker, the weighted round robin proof

LBA list store
--------------

A top-level test found the fault below in the one-port list store of
``sm_vector`` before the store was laid out.

.. list-table::
   :header-rows: 1
   :widths: 6 10 34 30 20

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - L1
     - high
     - A one-entry command took its LBA from the SQE while a list read was
       partly delivered. The single LBA was stored in the quad being
       gathered for that read, over one of its entries, and its own list was
       left unwritten (seen as an assertion of the list store checker in
       ``top_traffic``).
     - A single LBA enters only between list reads.
     - ``top_traffic::RandomTraffic``, the list store checker

Buffer record store
-------------------

The reservation records moved to a one-port RAM with three records to a
word. The unit testbench found the fault below in the first form of that
change. The fix was not reviewed by anyone apart from its writer.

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
     - The gather took the records of a word in sector order only and
       wrote the word on its third sector. A word line reserved backwards
       (sectors 11 down to 0) wrote each word from one new record and two
       stale ones, so a later ring move or residency drop would have named
       the wrong slots (seen as the gather order assertion).
     - The gather holds all 12 records of an op and writes a word once its
       three records are present, in any order.
     - ``wbuf::op_ids_reused_at_done``, ``wbuf::records_in_any_order``
