Saltmarsh-OCSSD microarchitecture
=================================

The controller is one clock domain at 575 MHz. Eleven units sit behind the
host register port, the host memory port, the DRAM port and one NAND bus per
channel. Each unit owns its state, and units talk only through valid/ready
messages whose types are declared in ``sm_pkg``. Every message has a bound
checker for its handshake.

Units
-----

==========  =============  ===================================================
Unit        Instances      Owns
==========  =============  ===================================================
sm_regs     1              register file, MSI-X table and PBA, enable and
                           shutdown sequencing, doorbell events
sm_queue    1              queue contexts, SQ fetch arbitration, CQ posting,
                           tag and CQ-entry credits, MSI-X requests
sm_admin    1              admin command processor, Identify, geometry and
                           chunk log pages, features
sm_dma      1              host AXI4 master, PRP walker and per-tag page
                           tables, read landing buffer, write engine
sm_vector   1              command tags, LBA lists, admission, the check
                           pipeline, op formation and dispatch
sm_chunk    1              chunk table, window pool and reservation pointers,
                           open-chunk sets, media rebuild
sm_wbuf     1              DRAM AXI4 master, slot free list, reference counts,
                           windows with their rings, fill tracking
sm_sched    1              op table, per-die queues, read priority, erase
                           barrier
sm_chan     NUM_CHANNELS   NAND sequencer, die interleaving, codeword buffers,
                           busy counter
sm_bch      1              encoders and decoders
sm_recover  1              per-tag completion state, op completion handling,
                           retry state
==========  =============  ===================================================

Life of a command
-----------------

A doorbell write becomes an event for ``sm_queue``, which fetches SQEs in
bursts of up to four through ``sm_dma``. An I/O SQE is fetched only with a
free tag credit and a free, unpromised entry in its CQ. ``sm_vector`` takes
the SQE, allocates one of 128 tags, sends the command header to
``sm_recover``, hands the PRPs to ``sm_dma`` and fetches the LBA list.

The command then waits at admission for op credits for all its entries and,
for a write, one buffer slot per entry. Writes are admitted in fetch order
among themselves. Reads and resets have their own admission queue, so a write
waiting for slots never holds them back.

Past admission, entries enter the check pipeline at one a cycle:

1. The LBA is decoded and range checked.
2. ``sm_chunk`` checks the entry against the chunk table in its
   read-modify-write pipeline and answers in order with a status and the
   chunk's WP and window. Reservation pointer updates, window allocation and
   the reset-pending mark are made in the same pipeline, so back-to-back
   entries of one chunk see each other.
3. A read that passed and whose chunk has a window looks up the sector in
   ``sm_wbuf``. A hit takes a reference on the slot in the same pipeline that
   drops references. A miss means the sector is safe in NAND.
4. Dispatch emits exactly one outcome per entry: a NAND read op (consecutive
   entries in one page merged), a buffer read, a word-line reservation with
   its program op and host fills, an erase op, or an error.

Because dispatch is in order and single, the ops of one die reach
``sm_sched`` in check order, programs included, before their data arrives.

``sm_recover`` counts four completion units per entry. A NAND read entry
completes codeword by codeword when ``sm_dma`` reports each decoded codeword
acknowledged on the host port, or when ``sm_bch`` reports it uncorrectable
after the last retry. A buffer read completes when its 4 KiB is acknowledged.
A write entry completes when its word line's program passes. A reset
completes when its erase ends. When the count reaches zero, ``sm_recover``
asks ``sm_queue`` for the CQE, and the tag returns when the CQE write is
acknowledged.

Chunk table and windows
-----------------------

The chunk table has one row per chunk (32,768 in the default build) in
single-port RAM banks: state, WP, wear index, window and the reset-pending
mark. Only ``sm_chunk`` writes it, through one pipeline that serializes
checks, completion events, window releases, admin reads and the rebuild.

A chunk being written holds a window, one of 128, at most four per parallel
unit. The window's reservation pointer lives in ``sm_chunk`` beside the
table. Its ring of slots, its WP copy and its safe pointer live in
``sm_wbuf``. A window is attached at the first write check of a free chunk
and released when the chunk is closed and its last word line is safe, when
the chunk's erase starts, or when an offline chunk is reset. ``sm_wbuf``
takes two attaches in back-to-back cycles, also while its window sequencer
is working through a pass, so write checks of new chunks never wait on it.

Every unit reports idle to ``sm_regs`` only when nothing it started is
outstanding. For ``sm_wbuf`` that includes every DRAM write burst still
waiting for its response.

Buffer
------

The DRAM holds 8,192 slots of 4 KiB. A slot's reference count holds one
residency reference from reservation until its word line is safe or fails,
one fill reference until its last DRAM write is acknowledged or its cancelled
fill has drained, and one per reader in flight. The counts sit in a 1R1W
register file owned by one read-modify-write pipeline with forwarding. A slot
returns to the free list only at zero.

Each reserved word line's 12 slots are recorded against its program op. When
the program passes they move into the window's ring, and the word line three
before it becomes safe. Safe word lines leave the ring and drop residency.

NAND side
---------

``sm_sched`` keeps every die op in one table of 1,024 entries with a free
list. Per die there is a read queue and a program/erase queue, both linked
lists in the table. The admission credits equal the table size, so the table
never overflows. Each channel is offered the next eligible op of every idle
die. Reads go first. A program is eligible once its word line's data is
complete in DRAM, and an erase once every read of its die that entered before
it has been freed. An eligible program or erase goes after at most
READ_GUARD reads.

Multi-plane grouping works on the program/erase queue of a die, which keeps
its first two ops prefetched from the table instead of one. The second op is
checked against the head in registers: same kind, the other plane of the same
block, the same word line for a program, and its own readiness (fill notice,
failed word line marks, and for an erase an empty read count in both
buckets). When the head is offered and the registered match holds, the
channel gets the plane 0 op with its partner's id, both ops leave together and
``sm_sched_report`` sends two starts. The die's previous-program check tracks
both ids of a pair, and a failure of either sets the mark of its own chunk.

``sm_chan`` runs one op per die and interleaves dies on the bus, so one die's
array time overlaps another's transfer. A pair runs as one op of its die with
a plane bit in each bus request. Its page sequences alternate planes, and the
program buffers request the encoder in the same order, switching op id every
16 codewords, so the two word lines stay apart. The die splits the status
byte into one done per op, plane 0's first, so ``sm_recover`` and
``sm_chunk`` see two ordinary single-plane ends. Read data is cut into codewords in two
read buffers and handed to a decoder at 8 bytes a cycle. Program data is
requested from the encoder a codeword ahead into two program buffers.

``sm_bch`` has ceil(NUM_CHANNELS / 4) decoders and one encoder per eight
channels. A decoder has four stages of at most 140 cycles: syndromes,
Berlekamp-Massey, Chien search and the corrected output.

Errors and recovery
-------------------

Failed checks go straight to ``sm_recover`` as entry errors. The state that
the failure paths need is in place: offline chunk state, the reset-pending
mark, per-op fill tracking with cancellation, the retry level in every read op
and the per-plane fail flags in the op status. Program and erase failure,
busy timeouts, the retry ladder and host transfer unwinding are listed as
known gaps in the README.

Protocol models
---------------

Three Murphi models in ``model/`` are run by ``make model`` with rumur. They
are outside CI.

``sector_life.m``
  The life of a sector at message level for one chunk of three word lines
  and three slots: reservation, fill, program start, pass and fail, safety,
  buffer lookup, reference counts, reset with its erase barrier, the reset of
  an offline chunk and CC.EN cancel. Unexpected messages are assertions. It
  checks that no slot is free while referenced, that fill data only lands in
  a slot holding its fill reference, that every read returns the last
  accepted data, and that every reservation, fill and read ends. A word line
  is safe here after one later pass (three in the design). Copy is left out.
``chunk_pipeline.m``
  The chunk table check pipeline cycle by cycle for two chunks of two word
  lines, against an atomic table updated in issue order.
``count_pipeline.m``
  The slot reference-count pipeline cycle by cycle for two slots, against
  atomic counts. The fill reference is left out, because it passes the same
  stages as a drop.

What the models found, and what the design now does:

- On CC.EN cancel a program already on the die still passes and moves WP
  past a reservation pointer that had been put back to WP. The reservation
  pointer therefore returns to the first word line that never started.
- The RAMs return the old word when a row is read and written in the same
  cycle, so the modify stage must forward from two places: the row being
  written in this cycle and the row written one cycle earlier. Without the
  second forward the pipelines lose updates.
- A lookup that misses leaves a count of zero unchanged, and only a drop that
  takes a count to zero frees the slot. Freeing on any zero count frees a
  slot twice.

Budgets
-------

==========================================  ============================
Figure                                      Budget
==========================================  ============================
doorbell to first NAND command, idle read   150 cycles, host round trip
                                            excluded
channel data bus busy, random 4 KiB reads   at least 85%
decoder throughput                          at least 7 bytes a cycle
reads in flight for saturation              about 96, against 128 tags
pinned buffer                               at most 4,608 of 8,192 slots
==========================================  ============================
