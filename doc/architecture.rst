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
sm_regs     1              register file, MSI-X table and masks, enable and
                           shutdown sequencing, doorbell events
sm_queue    1              queue contexts, SQ fetch arbitration, CQ posting,
                           tag and CQ-entry credits, MSI-X requests and
                           pending bits
sm_admin    1              admin command processor, Identify, geometry and
                           log pages, features, Abort, event requests
sm_dma      1              host AXI4 master, PRP walker and per-tag page
                           tables, read landing buffer, write engine
sm_vector   1              command tags, LBA lists, admission, the check
                           pipeline, op formation and dispatch
sm_chunk    1              chunk table, window pool and reservation pointers,
                           offline walk, media rebuild, notification ring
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

Each CQE request carries a statistics record for the SMART log through the
same queue: the command kind from its opcode, its entry count and a media
error flag. The flag is set by any update that flags an entry with Write
Fault or Unrecovered Read Error, whatever status the CQE ends with. The
record goes to ``sm_admin_log`` in the cycle after ``sm_queue`` takes the
CQE, so the counters see exactly one record per I/O completion and none for
admin commands.

LBA list store
~~~~~~~~~~~~~~

``sm_vector`` keeps the LBA lists of all 128 tags, a source list and a copy
destination list each, in ``sm_vector_list``. Every entry is stored as the
LBA with an out-of-range flag (26 bits in the default build). The store is
one one-port RAM of 4,096 words behind ``sm_ram_sp``, and a word (a quad)
holds four consecutive entries of one list, at address {destination list,
tag, entry / 4}. The layout build tiles it from six ``fakeram7_2048x39``.

List data arrives from the host read port as 16-byte beats of two entries.
The entries of one read are gathered into a quad, which is queued for the RAM
when its last slot is filled or the read ends. The macros have no write mask,
so a quad is always written whole, and the slots past a list's last entry
hold stale data that is never read. A list of more than 32 entries comes in
two 256-byte reads, and when it starts in the upper half of a beat both reads
carry the beat of entries 31 and 32. Each read therefore stores only the
entries of its own half (0 to 31 or 32 to 63), which are whole quads, so no
quad is written by both. A single LBA taken from the SQE is stored as a
read of one entry, and only between list reads, because the store gathers
the entries of one read at a time.

The walk reads a quad once, in the first cycle in which the quad's first
entry is next to issue, and takes the next three entries from a read buffer.
The read is formed from the walk's registers alone, which keeps the ready of
the check port off the RAM's pins. Without a stall the read falls in the
cycle that issues the entry, and the word reaches the decode stage in the
next cycle, as with a 1R1W array, so the walk keeps its rate of one entry a
cycle. There are two buffers, one for source and one for destination lists,
because a copy issues the source and the destination of each entry in turn.
A quad read while the walk is stalled waits in an ahead register of its side
and moves into the buffer when its first entry issues, since the entry before
it may still be waiting on the buffer. A macro's read data is not held, so
the RAM word is used or copied in the cycle after the read only.

The port is shared by a fixed rule:

- a read of the walk always has the port;
- the oldest queued quad is written in every cycle without a read;
- a read of a quad that is still queued takes the youngest queued copy
  instead of the RAM word.

A tag is admitted, and its list read, only after the last beat of its list
has been gathered and queued, so a read never meets a quad still being
gathered. The write queue holds eight quads. Beats arrive through a
two-entry slice, and a beat leaves the slice only while the queue has room
for the two quads it may add behind those of the beat taken a cycle earlier.
Otherwise the slice fills and the list client of the host port waits. The
room flag is registered, and the port's ready is the slice's flop. Other
clients of the host read port are served meanwhile.

=====================  ==========================================  ==========================================
Requester              Peak demand                                 Worst added latency
=====================  ==========================================  ==========================================
walk reads             one quad a cycle, at most two cycles        none
                       running, on average one in four cycles
                       for a long command and two in three for
                       one-entry copies
list writes            two quads from one beat (a quad completed   a quad waits at most two cycles at the
                       and the partial last quad of a read), one   head of the queue, and a beat waits at
                       quad per two beats on a long list           most seven cycles in the input slice
=====================  ==========================================  ==========================================

No requester waits without bound. The walk needs a load cycle before each
command, and only a copy reads two quads in adjacent cycles (its source and
destination at a quad boundary), so the walk never reads in three cycles
running. The head of the queue is therefore written within two cycles. When
the queue lacks room, no beat enters, so no quad is added and the queue drains
to six quads within seven cycles. The bound checker of ``sm_vector_list``
asserts both bounds, that the queue never overflows, that every entry read
returns the word last stored for it, and that a read never meets a quad
being gathered.

The write runs of each list (256 x 64 bits) stay on the 1R1W wrapper,
because they tile into two ``fakeregfile_128x64``. They are written once
per list and read once per admitted command. So are the 512 queued host
fills of dispatch (512 x 26 bits), which tile into 16 ``fakeregfile_32x46``.

Chunk table and windows
-----------------------

The chunk table has one row per chunk (32,768 in the default build) in
single-port RAM banks: state, WP, wear index, window and the reset-pending
mark. Only ``sm_chunk`` writes it, through one pipeline that serializes
checks, completion events, window releases, admin reads and the rebuild.

The pipeline takes one request a cycle through four stages:

- S0 picks the request and reads its row from the bank of its unit.
- S1 selects that bank's output and works out the run length and word line
  end that E needs.
- E updates the row (``sm_chunk_update``). The row comes from the request in
  W or the one written a cycle earlier when they name the same chunk.
- W writes the row back and answers.

A read in S0 waits a cycle when W writes the same bank. Each bank
(``sm_chunk_table``) keeps its own copy of the row and address that W
writes, loaded from E together with the W registers. We added these copies
because one row register driving the data pins of all 32 banks missed the
clock by about 1 ns in synthesis.

A chunk being written holds a window, one of 128, at most four per parallel
unit. The window's reservation pointer lives in ``sm_chunk`` beside the
table. Its ring of slots, its WP copy and its safe pointer live in
``sm_wbuf``. A window is attached at the first write check of a free chunk
and released when the chunk is closed and its last word line is safe, when
the chunk's erase starts, or when an offline chunk is reset. ``sm_wbuf``
takes two attaches in back-to-back cycles, also while its window sequencer
is working through a pass, so write checks of new chunks never wait on it.

Window reuse
~~~~~~~~~~~~

Most releases come when no op of the chunk can still reach the window. A
closed chunk's last word line has passed, an erase leaves its queue only
after every earlier program of its die has reported, and a free chunk gives
its window back only once every reserved word line has ended. The reset of
an offline chunk is the exception. Word lines reserved before the failure
can still wait in the die queue for their host data, while the window goes
back to the pool at once and can be attached to another chunk of the unit.

Every buffer event therefore carries the chunk of its op, and the chunk that
a window holds serves as the window's generation. The window sequencer
compares the two when it reads the window state for a pass or an erase
start:

- a pass whose chunk holds the window moves its 12 slots into the ring;
- a pass whose chunk no longer holds it (the window is free or serves another
  chunk) only drops the residency of its slots, like a failed word line, and
  leaves the window as it is;
- an erase start releases the window only when its chunk holds it.

Failures and drops never touch a window, because they only drop the
residency of the op's own slots, which the reservation records keep apart
from the ring. The chunk number is enough of a generation, because a chunk
whose window went back with ops still open is offline, or lies on an offline
die, and takes no write before ``rst_n``, so it is never attached again
while those ops drain. The bound checker of ``sm_wbuf`` asserts that no pass
or ring move reaches a window that its op's chunk does not hold.

We worked these cases through the rule, for an offline chunk reset while
its later programs wait at the head of a busy die's queue:

- An old program ends before the new attach. A pass finds the window free and
  drops residency. A failure or a drop drops residency, and the row's pending
  count falls as usual.
- An old program ends after the new attach. A pass finds another chunk and
  drops residency, so the new chunk's ring, WP copy and safe pointer are
  untouched. In the chunk table the pass moves the old chunk's WP, and reads
  below it go to NAND because the chunk holds no window. A failure or a drop
  is handled as before the attach. The new chunk's programs queue behind the
  old ones on the die and start once those have left.
- CC.EN is cleared meanwhile. Old programs still in the queue are dropped
  once their fills have ended, as every queued program is, and one already
  on the die passes or fails as above.
- ``rst_n`` clears the windows, the op table and every queue, so no old op
  survives it.

Every unit reports idle to ``sm_regs`` only when nothing it started is
outstanding. For ``sm_wbuf`` that includes every DRAM write burst still
waiting for its response.

Host reads
----------

``sm_dma_rd`` owns the 32 read IDs of the host port, each with a 256-byte
landing slot. Four clients share them: SQ fetch, LBA lists, PRP lists and
fills. The landing buffer gives out one beat a cycle, and every client gets
its data back in its own request order.

- One ID is kept for PRP list reads. SQ fetches and LBA list reads can hold
  IDs whose data waits on a command that needs its list walked, and the kept
  ID lets that walk go on.
- A fill may take the kept ID too while no SQ fetch or LBA list read is
  waiting, because fill data always drains into the buffer. Kept from the
  fills as well, it would leave them 31 reads in flight, too few for 13.7
  bytes a cycle at one microsecond of host latency.
- A fill takes each beat as soon as it has landed, and its ID goes back to
  the pool as the last beat leaves the landing buffer, two cycles after that
  beat arrived. The next read on the ID goes out two cycles later. The other
  clients take a read only once all of it has landed, so that every beat of
  a failed read reaches them with the error set.

PRP table and copy rows
-----------------------

``sm_dma`` keeps two tables of one row per tag and entry (8,192 rows). The
platform's RAMs have one port and no write mask, so both sit behind the
one-port wrapper, and the layout build tiles each from ``fakeram7_2048x39``.
Page 0 of every tag (128 x 52) stays in a 1R1W register file of its own,
read beside the page table and written at setup.

The PRP page table holds pages 1 to 64 of a tag two to a word (4,096 words
of 104 bits). The list parser moves one page a cycle and keeps an even page
in its walk until the odd page that completes the word arrives, so a whole
word is written and no half is lost. The last page of a list, and the even
page left by a failed list, is written alone with a copy of itself in the
other half, which is never looked up. Words go through a queue of two, and
the parser waits only while the queue is full. A lookup whose word is still
queued takes it from the queue, the newest first.

The copy writer handles one event at a time. It reads the row at the pick
of a codeword or a source failure, registers the word a cycle later and
writes the row back in ``ST_DECIDE``. A destination record is written at a
pick that takes nothing else. The sequence itself keeps reads and writes in
separate cycles, and a read always follows the last write of its row.

==============  ====================  ===========================  ============================  ==================
Array           Peak demand           Port rule                    Worst added latency           Bound on waiting
==============  ====================  ===========================  ============================  ==================
PRP page table  one lookup a cycle    when a lookup and a queued   one cycle for a lookup (its   a lookup that loses
(``u_table``)   (fill and decoded     write meet, the write goes   answer three cycles after     follows a write, so
                data, round robin),   unless the port wrote in     the request instead of two),  it wins the next
                one word written per  the cycle before             one cycle for a queued write  cycle, and a write
                two pages parsed                                                                 that loses wins the
                                                                                                 next
copy rows       one read and one      no sharing: at most one      none                          no requester meets
(``u_rows``)    write per codeword    access a cycle by the                                      another on the port
                (64 beats) or source  sequence
                failure, one record
                write a cycle
==============  ====================  ===========================  ============================  ==================

Lookups come at most once per host burst of 16 beats for each requester,
so the one-cycle loss does not show in the host rates: write data behind a
PRP list still moves at 15.52 bytes a cycle with prompt host reads and
14.15 with 560 cycles of read latency (``make test-top_host_rates``). A list
walk writes
one word every other cycle, against at least one free cycle in two from the
port rule, so the parser keeps its rate of one page a cycle. The bound
checkers assert the port rule, both one-cycle bounds and the queue's room,
and compare every looked-up base with a shadow copy of the pages written.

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

Buffer memories
~~~~~~~~~~~~~~~

Every array of ``sm_wbuf`` over 4,096 bits but one tiles into at most 16
register files, several of them with 4 or 8 words to a macro word, so they
keep their one read and one write a cycle. The reservation records (12,288
slots of 13 bits) would need 24 register files, so they sit on the one-port
wrapper as 4,096 words of three records (39 bits), which is two
``fakeram7_2048x39`` in the layout build.

===============================  ==============  ========  ============  =============
Array                            Entries         Macros    Peak a cycle  Port
===============================  ==============  ========  ============  =============
``u_win.u_opslot``               12,288 x 13     2 RAM     1 W, 2 R      one-port rule
``u_win.u_ring_ram``             6,144 x 13      12 RF     1 R, 1 W      1R1W
``u_win.u_header_ram``           1,024 x 6       1 RF      1 R, 1 W      1R1W
``u_ref.u_count_ram``            8,192 x 14      16 RF     1 R, 1 W      1R1W
``u_free_list``                  8,192 x 13      16 RF     1 R, 1 W      1R1W
``u_fill.u_slot_op_ram``         8,192 x 10      16 RF     1 R, 1 W      1R1W
``u_fill.u_count_ram``           1,024 x 6       1 RF      1 R, 1 W      1R1W
``u_rd`` slot data FIFO          128 x 128       2 RF      1 R, 1 W      1R1W
``u_rd`` encoder data FIFO       64 x 128        2 RF      1 R, 1 W      1R1W
===============================  ==============  ========  ============  =============

The record store (``sm_wbuf_opslot``) has three users. Reservations write
at most one record a cycle, and the 12 records of an op arrive together, in
any sector order. The window sequencer reads the 12 records of an op in
sector order, at most one a cycle, for a ring move or a residency drop. The
encoder path reads one record per codeword it fetches. The port is shared as
follows:

- Records wait in a gather register of one op until the three records of
  their word are present. The record that completes a word writes the whole
  word in its own cycle, so writes never wait. The RAM has no write mask,
  and the gather is what spares a read of the old word.
- The sequencer reads the port only for a word that is not in its
  read-ahead register, which is once per three records. It waits while its
  read meets a write.
- The encoder takes any cycle with neither a write nor a sequencer read.
- A read of a record still in the gather register is answered from there,
  and a write of the word held in the read-ahead register updates it. A read
  therefore returns every record written before its own cycle.

Records in sector order complete a word every third record, so a sequencer
read then waits at most one cycle and an encoder read at most two. In the
worst order, eight records leave all four words of an op one record short,
and the next four records write in four cycles in a row. A sequencer read
waits at most those four cycles, and an encoder read at most five, the
sequencer's read included. The next op's first write comes at least three
records later, so no requester waits without bound. A pass or drop of 12
slots takes at most 16 cycles instead of 12 with records in order, and an
encoder slot lookup at most five cycles more. The bound checker asserts the
gather's one-op rule, both wait bounds, and a shadow of every record against
each read answer. The ordering of lookups and drops in the window pipeline
is unchanged, because a waiting sequencer step holds back the lookups behind
it, as it did before.

Copies
------

A copy moves data from source sectors to destination word lines without the
host port. We build it from the write and read paths, so the destination side
follows every write rule and the source side every read rule.

- ``sm_vector`` fetches the source list and then the destination list of a
  copy. The list store holds a second half for destination lists, indexed by
  tag like the first, and the destination runs are found as for a write.
- A copy waits in the write admission queue. It needs one buffer slot per
  entry and n + floor(n / 12) op credits for n entries, one per source read
  and one per destination word line. Runs are whole word lines, so a copy
  never reserves more than floor(n / 12) of them. A source that is not read
  from NAND, or joins the read op of the source before it, gives its credit
  back at its destination, and the last destination gives back the
  word-line credits the copy did not use.
- Each entry takes two check slots, the source as ``CHK_READ`` and then the
  destination as ``CHK_COPY_DST``. Dispatch keeps the source's outcome until
  its destination arrives. A destination that passes is reserved at RP
  exactly as a write run, with its slot and its program op.
- A source in NAND becomes a read op with ``DEST_COPY`` once its
  destination is reserved, and the destination slot goes to the copy writer
  in ``sm_dma`` in the same cycle. Sources are grouped into one op as the
  entries of a host read are: the source of entry ``i + 1`` joins the
  pending op when it is the next sector of the same page. The destination of
  a joining source is reserved, and may send its word line's program op,
  while the read still waits in dispatch. That program is not eligible
  before the read has filled its slot, and reads and programs wait in
  separate die queues, so the order between them does not matter.
- Corrected codewords leave ``sm_bch`` as for a host read, each carrying the
  op's first entry plus its sector's place in the op, and ``sm_dma_bch``
  hands a ``DEST_COPY`` codeword to the copy writer instead of the host
  lane.
- The copy writer keeps a row per tag and entry: the slot, the codewords
  written, and the failure notice. It writes each codeword once to its 1 KiB
  of the slot through ``sm_wbuf``'s DRAM write port and drains repeats from
  retry passes, so the codeword that completes the slot carries the fill's
  last flag and nothing lands after it. It reports one completion unit for
  every codeword it takes, written or drained.
- A source in the buffer takes a reader reference at its lookup, as a buffer
  read does. Once the destination's reservation has reached the counts,
  ``sm_wbuf_copy`` reads the source slot on the read stream it shares with
  ``sm_dma``, writes the 256 beats to the destination slot, and drops the
  reader reference when the last beat has come back. The destination's fill
  reference drops when its last write is acknowledged.
- The program of a destination word line waits, like a write, until all 12
  slots are filled, so it may sit behind source reads of the same die. Reads
  go first, which keeps it from blocking them.

A copy entry owes eight completion units, four for its source and four for
its destination. The word line's program end pays the destination as for a
write. A NAND source pays codeword by codeword, through the copy writer or,
for a codeword that failed for good, through ``sm_recover``, exactly like a
host read. A buffer source or a failed source check pays its four at
dispatch, and a failed destination check pays all eight. Because a repeat
codeword is paid for too, the tag never completes while copy data is still
moving, and its rows are never reused under a late codeword.

A source fails at its check, when a codeword is still uncorrectable after the
last retry, or when its die times out. A failed check cancels the
destination's fill through ``sm_wbuf_copy``. A read op that ends with failed
NAND sources queues one notice in ``sm_recover`` with a mask of its failed
sectors and the codewords of each that did decode. The notice leaves as one
message per failed source, lowest first, and the copy writer cancels each
destination's fill once its decoded codewords have been written. The sectors
of one op can fill word lines of two destination chunks, so every failed
source needs its own cancel. The cancel carries the copy flag through the fill record, so
``sm_sched`` drops the program with ``DROP_COPY_SOURCE``. From there the path
is the one of a host transfer error. The slots keep their fill reference
until data still landing in them has been acknowledged. The source status
reaches ``sm_recover`` before the cancel can, and the merge keeps the first
status of the lowest failed entry, so the source's own status wins over Copy
Source Failed on its entry.

The DRAM write port takes beats from host fills, codeword copies and slot
copies. ``sm_wbuf_wrarb`` grants whole 256-byte bursts round robin among the
three, so none of them starves while another has a long backlog.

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

Each queue keeps its head prefetched out of the table. One head service for
all dies refills a head from the table and drops a head op that must not
reach the die (on a cancel, a failed fill, or a program above a failed word
line). It picks one queue per channel and then one channel, each step
registered, and issues in the following cycle. The die's request is checked
again at the issue, so a pick that went stale issues nothing, and a queue is
left out of the first step while its pick is on the way. A refill or drop
therefore comes at least three cycles after its request, and at most one
issues a cycle. Channel dones go ahead of both on the table read port and
the end report. The checks of the program queue rules below hold in the
issue cycle, whatever changed since the pick.

Multi-plane grouping works on the program/erase queue of a die, which keeps
its first two ops prefetched from the table instead of one. The second op is
checked against the head in registers: same kind, the other plane of the same
block, the same word line for a program, and its own readiness (fill notice,
failed word line marks, and for an erase an empty read count in both
buckets). When the head is offered and the registered match holds, the
channel gets the plane 0 op with its partner's id, both ops leave together and
``sm_sched_report`` sends two starts. The die's previous-program check tracks
both ids of a pair, and a failure of either sets the mark of its own chunk.
The pair counts are taken from the channels, not from the offers. Each
channel reports the final confirm of a pair a cycle after it leaves the bus,
and ``sm_sched`` adds the reports of all channels in two registered stages.
An op that a channel fails at once on an offline die never reaches the bus,
so a pair taken there is not counted.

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

BCH shell registers
~~~~~~~~~~~~~~~~~~~

The decoders and the encoders are laid out as hard macros inside the
``sm_bch`` shell, and each macro keeps only its own share of the cycle at
its pins. The shell therefore registers every signal that crosses a macro
pin. Every stream into or out of a macro passes a two-entry register slice
whose valid, data and ready are all flops, so each stream keeps one beat a
cycle. The release of ``rst_n`` reaches the macros from a shell register.

The decoder start is registered too. A decoder's idle flag reaches the
shell a cycle late, so the shell treats a decoder as busy from the cycle it
starts it until the codeword's last beat has entered that decoder's input
slice. The channel stays locked to the decoder for the same time, and the
shell counts the beats itself, as the decoder does. The first beat reaches
the decoder in the cycle after its start.

==================================  ==============  ============================
Path                                Added cycles    Register
==================================  ==============  ============================
channel beat to a decoder           2               slice of the channel, input
                                                    slice of the decoder
decoder idle to the next start      2               idle flag, start
decoded beat to ``bch_dma_*``       1               output slice of the decoder
status to ``bch_recover_*``         1               status slice of the decoder
encode request into an encoder      1               request slice of the channel
write buffer read request           1               read slice of the encoder
write buffer data into an encoder   1               data slice of the encoder
encoded beat to a channel           1               output slice of the channel
                                                    port
==================================  ==============  ============================

A codeword therefore reaches ``sm_dma`` two cycles later than before, and a
decoder that takes codewords back to back now spends 140 cycles on each in
place of 138 (137 beats and the start). That is still within the 140 cycles
of its slowest stage, and it gives 1,024 bytes in 140 cycles, 7.3 bytes a
cycle. Each channel's stream also passes a slice of its own ahead of the
channel select, so that the ready seen by a channel is a flop and no logic
follows an input port of the shell. That slice adds one more cycle of
latency and nothing to the 140 cycles. The encoded beats leave through an
output slice for each channel port, which takes only the beats of its
port, so each port's data are driven from a register near its own pins. No credit or queue depth outside ``sm_bch`` depends on these
latencies. The encoder's read credits in ``sm_wbuf`` are returned on its own
queue's pops, which the slice only makes earlier, and the channels' read
and program buffers wait on the handshakes alone.

Errors and recovery
-------------------

Failed checks go straight to ``sm_recover`` as entry errors. Every die op
ends in ``sm_recover`` through the end report of ``sm_sched``, which carries
the op, its status (pass, fail or timeout) and, for a dropped program, its
drop cause. ``sm_recover`` turns each end into a tag update, a chunk event
and a buffer event.

=========================  =====================  ======================  =====================
Op end                     Chunk event            Buffer event            Entries
=========================  =====================  ======================  =====================
program pass               program pass (WP)      move slots to the ring  Successful
program fail or timeout    program fail, offline  drop the op's slots     Write Fault
program dropped            RP return              drop the op's slots     by drop cause
erase pass                 erase pass, free       released at its start   Successful
erase fail or timeout      erase fail, offline    released at its start   Write Fault
read timeout               none                   none                    undelivered
                                                                          codewords flagged
=========================  =====================  ======================  =====================

Program queue rules
~~~~~~~~~~~~~~~~~~~

Two rules in ``sm_sched_die`` keep the failure paths exact.

- A program leaves its queue, by the channel or by a drop, only after its
  fill notice from ``sm_wbuf``. Its end therefore never reaches
  ``sm_recover`` while host fills of its word line are still queued, so the
  command cannot complete and free its tag under a moving fill.
- A failed word line sets a mark for its chunk: the chunk, the page of the
  failed word line and the drop cause. A program that fails on the die sets
  a mark with cause program failure, and a program dropped for its own failed
  fill sets one with cause transfer error. A later head program of the chunk
  above the marked word line is dropped with the mark's cause. A program at
  or below it (written again after the chunk drained), an erase of the chunk
  leaving for the die, or the chunk's drain end clears the mark. A die holds
  as many marks as the chunks it can have open. A head program or erase
  waits until the die's previous program has reported before it starts or
  is dropped, so a failure is marked before the next word line or an erase
  of its chunk can start, and a drop always takes the cause of the lowest
  failed word line below it.
- An erase of a chunk whose mark has the program failure cause is dropped,
  not sent, because the chunk is offline. Its reset ends with Invalid Reset.

``sm_chunk`` sends the chunk to ``sm_sched`` (the mark free) when its
pending count reaches zero after a failure or a drop. No word line reserved
before the failure is left then, so the mark can go. Without this, chunks
that failed and were never written or reset again would hold every mark of
their die.

The mark free is a valid/ready message. ``sm_sched`` takes one a cycle,
clears the matching mark of the die in the next cycle, and answers with the
chunk a cycle after that. The row keeps ``draining`` set until the answer
has come back through the table pipeline as a drain end request, so no word
line of the chunk can be reserved, and no new mark set, while the free is on
its way. The order no longer depends on the latency of either side. Each
event may send one free, so events issue only while the four-entry answer
queue has room for every free still open, and drain ends go ahead of every
other request. The bound checker of ``sm_sched`` asserts that no program of
a chunk fails or loses its data between the take of the chunk's free and its
answer.

``sm_recover`` maps the cause to the entry status: program failure to Write
Fault, transfer error to Data Transfer Error, copy source to the copy's
source status. A drop without a cause is a cancel and reports the abort
status.

Reservation pointer after a drop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The chunk row keeps a count of the word lines reserved and not yet ended
(``pending``, 0 to 64) and a ``draining`` flag. A write check adds its word
lines to the count. Program pass, program fail and RP return events each
take one away. An RP return sets ``draining``. While ``draining`` is set
every write check fails with Write Next Unit, so nothing is reserved. The
event that takes the count to zero on a draining row, or a program failure
that takes it to zero, sends the mark free and leaves ``draining`` set. The
drain end request that follows the answer sets RP to WP and clears
``draining``. An erase that passes in between keeps ``draining`` for that
request. A free chunk whose count reaches zero with WP at zero gives its
window back.

Earlier builds moved RP back to the first dropped word line at each RP
return. A write accepted between two returns then had its reservation
overwritten by the later return, and the next write reserved the same word
line twice.

Die offline
~~~~~~~~~~~

``sm_chan`` finishes an op with timeout status when a poll finds the die
still busy past its limit, marks the die offline until ``rst_n``, and from
then on ends every op it takes for that die at once, without a bus cycle.
The die's queues therefore drain through the normal end path, and every
queued op fails with its kind's status. Record and padding ops are no
exception, so a record op that left the writer before the timeout was known
ends at once as well. Each die takes its busy limit, poll delays, poll
interval and retry offset from the vendor registers when an op starts and
holds them to the op's end, so a value written during an op applies from
the next op.

``sm_recover`` queues the die for ``sm_chunk`` on its first timeout end, in
the same cycle as it queues the chunk event of the op that timed out. The chunk table
(``sm_chunk_offline``) keeps one offline flag per unit. It takes the message
at once, so the flag is set before any chunk event of that die reaches the
row update, and queues the unit for a walk. Record and padding ops end at
``sm_chunk`` without passing ``sm_recover``, so the end of such an op with
timeout status sets the flag too, in the cycle it is taken. The flag is then
set before the pad end of that op reaches the row update.

The walk sends every row of the unit (1,024 in the default build) through
the table pipeline in order, one request every other cycle at most, so
checks of other units keep half of the pipeline while it runs. Each row goes offline when it is open,
or free with a window. This covers the open chunks that the rebuild found
after ``rst_n`` as well as those written since, however many there are,
and each gets its notification entry and its record bit on the normal path
of a row that goes offline. A chunk with a reset pending is left to its
erase, which fails at the die and takes it offline. An event that would
leave a row of an offline unit open takes it offline instead, which covers
an erase dropped after the walk passed its row.

The walk starts only once the rebuild has written every row, because rows
hold no valid state before. A die that times out during the rebuild is
walked when the rebuild ends, which takes offline the chunks the rebuild had
already found open.

The flag decides checks from the cycle it is set: writes fail with Offline
Chunk and resets with Invalid Reset. A row read as open on an offline unit
is reported offline, so the chunk information log shows the whole die
offline before the walk reaches each row. Reads are checked as usual, so
buffer hits are served and misses go to the die and fail there at once.

Windows of chunks taken offline stay attached, so their unsafe sectors stay
readable, until the host resets the chunk.

Read retry
~~~~~~~~~~

A read op whose codeword fails is queued again at the head of its die's read
queue with the next retry level. ``sm_chan`` sets the read offset, reads and
transfers the page, and sets the offset back to 0. ``sm_recover`` keeps per
codeword whether it settled on an earlier pass. When the die times out, the
op's done says whether its data had been transferred. If it had, the
codewords of that pass are still on their way through the decoder and are
counted as they arrive. If it had not, every unsettled codeword is flagged at
once.

Offline record and padding
--------------------------

``sm_chunk_record`` sits beside the chunk table and owns the offline record
of every die: a bitmap RAM with two halves per die (one for each record
block's copy), and per die the current block, the next word line, the
generation and the usable blocks. The chunk pipeline tells it of every row
that goes offline from an event. It sets the bit with a read-modify-write of
the RAM and marks the die pending.

One record writer serves the whole device. It takes a pending die
round-robin, copies the die's 1,024 bits into a staging register, and sends
an erase when the block must change and then the program to ``sm_sched``. Record
and padding ops share the scan op port of ``sm_chunk`` and carry
``DEST_MEDIA``. Their program data never touches DRAM. A source stage in
front of each encoder's buffer read port answers requests of media ops
itself, with the staging register for a record and zeros for padding, and
keeps the order of the answers it interleaves with ``sm_wbuf``'s. Only one
record program is ever on a die, so the staging register never changes
under a transfer.

A die that has timed out can't keep its own record, so each record also
carries the retired die mask, one bit per unit. ``sm_chunk_record`` takes
the offline flags of ``sm_chunk_offline`` as retirements. A new one marks
every other unit that takes record writes pending, so the mask reaches the
media through each of them, and the writer never picks a retired unit. The
writer copies the mask into its staging register with the bitmap. The
record unit reports busy from the cycle the new flag arrives until those
units are marked, so a disable or shutdown that is running, padding
included, can't end before their writes.

A record page goes on the bus short. The program buffers of ``sm_chan``
request only codeword 0 of each page of a record op, three codewords in
all. The sequencer latches that codeword, sends 85h to column 17,504 and
latches the two mark words, and the die leaves the rest of the page erased.
A record write holds the channel for about 1,680 cycles in this form,
against about 26,300 for three full pages. The rebuild reads only the marks
and codeword 0 of a record block, so the erased columns change nothing it
sees.

Starts, ends and frees of media ops never reach ``sm_recover``. A route stage
at the top level passes their ends to ``sm_chunk`` and frees their op ids
itself, merged with ``sm_recover``'s frees. ``sm_sched`` treats a media
program as filled from the moment it is queued, and keeps media ops through
a cancel, so a disable waits for them instead of dropping them.

At the rebuild the record chunks of each die are started first. Decoded
data of their last word lines is taken from the decoder output as it passes
to ``sm_dma`` (codewords of scan ops are dropped there), marked by the probe's
tag and entry fields, and written into the die's half of the RAM. Once both
record chunks have ended, the newest valid copy is chosen. The mask words
that follow the header of every valid copy are ORed into the retired units.
The other chunks of any die start only once every die's record has been
read, so the mask is complete before the first of them. Each start first
reads its bit, and a set bit ends the chunk offline without probes. A start
on a retired unit ends the chunk offline without probes too, at WP 768,
because its state on the media is unknown.

At a normal shutdown ``sm_regs`` waits for the drain, then pulses the pad
start. The pad walker (``sm_chunk_pad``) sends every chunk of the table
through the pipeline once. An open chunk is closed there and one pad request
(chunk and WP) is queued. The pad issuer turns each request into program ops
and keeps at most 63 media ops in flight, leaving one id for the record
writer. The last padding op of a chunk is marked in its entry field. Its
pass comes back into the pipeline as a pad end that releases the chunk's
window, and a failed padding op comes back as one that takes the chunk
offline and keeps the window. ``sm_regs`` reports SHST complete when the
walk and every media op have ended and the units are idle again.

Record map
~~~~~~~~~~

The bitmap RAM (``u_record.u_map``) sits behind the one-port wrapper in
every build. As a 1R1W array of 64-bit rows the max build's 128 dies would
need 32 register files, past the wrapper's limit of 16. A word holds four
rows, so the 1,024 bits of one copy are four words at address {die, half,
word}. The default and reduced builds tile the map (256 x 256) from one
``fakeram7_256x256`` and the max build (1,024 x 256) from four. The min and
q3 builds keep 4,096 bits in flops.

The port has four requesters:

- The bit set reads the word of its chunk in the cycle after it takes an
  offline notice and writes it back two cycles later, so its two accesses
  are never in adjacent cycles.
- Decoded record rows are gathered four to a word at each decoder's
  output, and the header and both mask words of a copy into one trailer
  entry behind them. Each decoder queues five entries per record codeword,
  in a queue of eight. A word is written whole, so no write mask is needed.
- The record writer reads the four words of the die it has picked into
  the staging register.
- Each chunk start of the scan reads the word that holds its chunk's bit.

The rule is a fixed priority. The bit set has the port in its read and
write cycles. A queued word is written in any other cycle, a staging read
takes a cycle in which no word waits, and a lookup takes a cycle that
nobody else wants. A trailer needs no access and leaves its queue in any
cycle.

=================  ======================================  ======================================
Requester          Peak demand                             Worst added latency
=================  ======================================  ======================================
bit set            one read and one write per offline      none (four cycles a notice)
                   notice, at most two accesses in four
                   cycles
captured words     one write per four decoded rows, four   one cycle at the head of its queue
                   per record codeword and decoder
staging reads      four reads per record write (16 rows    one cycle a read, and in a rebuild at
                   before)                                 most 8 x NUM_DECODERS + 1 cycles
lookups            one read per chunk start, at most one   nine cycles
                   in four cycles
=================  ======================================  ======================================

The port makes at most one access a cycle, a read or a write. No
requester waits without bound:

- The bit set never takes two cycles running, so a queued word waits at
  most one cycle and no decoder ever waits.
- A decoder's next record codeword starts at least 128 beats after its
  last. The 5 x NUM_DECODERS entries of one burst leave in at most
  9 x NUM_DECODERS cycles, so a queue never holds more than one codeword.
- A staging read waits at most one cycle behind the bit set. During a
  rebuild it can also wait behind the words still to come from each
  decoder's current codeword, at most four each, which gives
  8 x NUM_DECODERS + 1 cycles (17 in the default build, 33 in the max
  build).
- Lookups start only once every die's record has been read, so they never
  meet a queued word. A lookup waits behind the bit set and the four
  staging reads of one record write, at most nine cycles, because the
  writer reads no more words until that record's program has ended.

With one port no read meets a write in its own cycle, so every read
returns the word as written before it. The bit set is the only requester
that writes back what it has read. A queued word that is written to the
same address in its data cycle is taken in place of the read data, so the
write-back keeps it. A bit set that changes a word the writer has already
staged marks the die pending again, and the record is written once more,
as before.

A die with no valid copy had half 0 cleared by 16 writes before its record
counted as read. The decision now marks the four words of half 0 as zero
in flops, a read of a marked word returns zero, and the bit set's
write-back clears the mark. The die's record is therefore read at its
decision, and a record write stages its bitmap in four reads instead of
16.

The bound checker of ``sm_chunk_record`` asserts that the bit set never
takes the port in two cycles running, the wait bounds of captured words,
staging reads and lookups, that a lookup never meets a queued word and
that no capture queue overflows. It keeps a shadow of every word written
and of the zero marks, and checks each read answer and each write-back of
the bit set against it.

Interrupts and Abort
--------------------

``sm_queue_post`` reports each acknowledged CQE write of a queue with
interrupts to ``sm_queue_irq``, which keeps one count, one timer, one count
of owed messages and one pending bit per vector. The acknowledgement is
decoded to one bit per vector and registered, so every vector decides on its
own when it owes a message: at once when it is not coalesced, at the
threshold, or when its timer runs out. Every completion is counted and owed
messages are never merged, so the number of messages follows from the
completions alone. One counter makes the 57,500-cycle tick for all the
timers. Tags return at the CQE acknowledgement as before, so coalescing
never holds a tag.

``sm_regs`` drives the vector mask bits of the MSI-X table and the function
mask, taken through one flop from ``msix_function_mask``, to ``sm_queue_irq``
directly. A masked vector owes nothing. What it would owe, and what it owed
when it was masked, sets its pending bit, which ``sm_queue_irq`` keeps and
``sm_regs`` reads for the PBA. An unmask turns a set bit into one owed
message. Requests of unmasked vectors go round robin to the MSI-X logic in
``sm_regs``. A request that was loaded before its vector was masked is taken
and dropped there, and ``sm_queue_irq`` sets the pending bit in the same
cycle from the same mask flops, so the two never disagree. The owed count
saturates at 255, which a bound assertion checks is never reached.

An Abort reaches ``sm_vector_front``, which keeps the SQ ID and CID of every
tag in flops. The request is compared with all 128 tags in one cycle, and
the matches not yet admitted are marked in the next, in the same per-tag
flags that an SQ deletion sets. Admission registers the flags of its queue
heads, so a tag it takes in the marking cycle is admitted unmarked. The
answer is therefore formed a cycle later from the marked tags still not
admitted, which keeps it in step with the status the command gets. A marked
command leaves admission without credits or slots and with the abort status
on every entry.

Chunk notification ring
-----------------------

``sm_chunk_note`` keeps the last 64 chunks taken offline without a host
request, for the chunk notification log that ``sm_admin_log`` builds. The
row update flags every row it changes to offline from an event, a failed
padding op or the offline walk, and every row the rebuild ends offline
except factory bad blocks and the record chunks. It also picks the cause:

- rebuild for the rebuild's rows;
- busy timeout when the unit's offline flag is set, or for the walk;
- erase failure for a failed erase event;
- program failure otherwise.

The flagged row is written into the ring from W, at most one a cycle. The
ring is a 64-entry 1R1W register file of sequence number, chunk and cause,
with a written bit per slot in flops, so no reset of the RAM is needed. The
entry with sequence number n goes to slot (n - 1) mod 64, and the 64-bit
counter of the newest number is the ``chunk_log_note_seq`` level. A read is
taken in any cycle and answered in the next, with the word being written
in the request's cycle forwarded past the RAM.

Logs and events
---------------

``sm_admin_log`` sits beside ``sm_admin`` and holds the error information
log, the SMART counters and the beat stream of logs 0x01, 0x02 and 0xD0.
``sm_admin`` asks for a run of 16-byte beats and realigns them to the
host's dword offset.

The error ring keeps 16 entries in flops with the newest in entry 0. Both
error sources of ``sm_queue`` can log in the same cycle, so the ring shifts
by up to two and no FIFO sits in front of it. An entry does not store its
error count, because that is the total count minus the entry's position. A
read of 0x01 copies the ring and the raw count into a shadow when its stream
starts, which keeps the page consistent while new errors arrive.

Every counter is 64 bits with the carry into the upper half registered, so
no add is wider than 33 bits. Data units are kept as the rounded-up
thousands together with a credit of 512-byte units left before the next
thousand, which avoids a divider. A command adds at most 512 units, so it
crosses at most one thousand. Busy time runs a 256-cycle prescaler into a
28-bit down counter of 134,765,625 ticks a minute.

The stream issues at most one beat a cycle into a four-entry descriptor
FIFO. Beats of the error entries, the counters and the 0xD0 header come back
from fixed two-stage pipelines. Entry beats of 0xD0 come from the read port
of the notification ring in ``sm_chunk``, whose answers cannot be held back.
One read serves both beats of an entry. A beat is issued only into a free
descriptor slot and every answer belongs to a queued descriptor, so the
answer FIFOs never overflow. The lost count of the header is subtracted in
16-bit slices that pass their borrows on a cycle apart, which the stream
waits out at its start.

The error event is raised in the cycle after a doorbell error or a dropped
completion enters the ring. The SMART event follows the first rise of the
die-offline level of ``sm_chunk``, and the vendor event follows every change
of the ring's sequence number.

Admin commands
--------------

``sm_admin`` takes one admin command at a time through a decode state and
one of three actions: a queue operation for ``sm_queue``, a page transfer to
``sm_dma``, or an Abort for ``sm_vector``. Every other command completes
from the decode. The feature registers and their Set and Get decode sit in
``sm_admin_feat``, and the chunk information rows in ``sm_admin_chunk``.

An Asynchronous Event Request leaves the sequence at the decode and waits in
``sm_admin_aer``, a four-entry CID FIFO with one completion register, so the
sequence goes on with the next command. Each event type has a pending bit
with its info byte and a mask bit. A pending event loads the completion
register with the oldest CID and sets the mask of its type. While
``cancel`` is set the register is loaded with status 0x008 instead. The
sequence and the event requests share the completion port, and the side
that offers first keeps the port until its entry is taken, so no offer is
ever withdrawn.

A log page read asks ``sm_admin_log`` for the beats that cover the dword
range, one more when the offset is not a multiple of 16. ``sm_admin_align``
holds the previous beat and shifts each pair by the offset's dword count.
The admin write lane of ``sm_dma`` takes the length's last four bits as the
byte count of its last beat and clears the strobes above it, so a transfer
ends on any dword.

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
  is safe here after one later pass (three in the design). Copy is left out,
  and so is the reuse of a window by another chunk, which the buffer's unit
  test covers.
``chunk_pipeline.m``
  The chunk table check pipeline cycle by cycle for two chunks of two word
  lines, against an atomic table updated in issue order. Program ends may
  pass, fail or drop, and the drain rule of a dropped word line is modelled
  with the pending count and a drain end request that may come at any later
  cycle. It checks that RP never falls below a reservation still pending.
  The mark free and the die queues themselves are left out.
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
- Two word lines of a chunk reserved, then the first dropped. Moving RP back
  to the dropped word line left the second one reserved above RP, so the next
  writes reserved it a second time. The chunk now drains instead (see
  `Reservation pointer after a drop`_).

Unit port registers
-------------------

Each unit is laid out with half the cycle on every port that faces another
unit (``syn/README.rst``, Constraints), so no combinational path may run
from an input port of a unit to one of its output ports. Where a ready
depended on a valid, or a stream passed straight through, the receiving
side now has a two-entry register slice (``sm_skid``) whose ready is a
flop, and the top-level glue registers every stream it carries. Each slice
keeps one beat a cycle and adds one cycle of latency. Its skid entry loads
whenever it is free, so an input valid reaches only the slice's control
flops and never the enable of its data bits.

=====================================  ============  ==================================
Path                                   Added cycles  Register
=====================================  ============  ==================================
log page beats into ``sm_admin``       1             beat slice ahead of realignment
starts, ends and codeword status       1             one slice per stream in
into ``sm_recover``                                  ``sm_recover``
completions out of ``sm_recover``      1             output slice after the completion
                                                     queue
copy failures out of ``sm_recover``    1             output slice after the source pick
media op end into ``sm_chunk``         1             end slice
``chunk_regs_media_idle``              1             output register
copy destinations, copy failures and   1             three slices in ``sm_dma_copy``
copy beats through ``sm_dma``
PRP request into ``sm_dma``            0             one-place request register ahead of
                                                     the two-cycle setup
decoded beats into ``sm_dma``          1             one slice per decoder
queue and vector reads into            1             one slice each, ahead of the
``sm_dma``                                           request stage
read data to ``sm_queue`` and          1             one slice each, after the response
``sm_vector``                                        FIFO
fills and buffer reads into            1             one slice each
``sm_dma``
admin transfers, admin data, buffer    1             one slice each
data and queue writes into ``sm_dma``
host data and buffer read requests     0             two-entry slice in place of the
from ``sm_dma`` to ``sm_wbuf``                       output FIFO, and the read request
                                                     from the unit register
transfer ends from ``sm_dma``          0             slice in place of the output
                                                     register
scan and vector ops into ``sm_sched``  1             one slice each
fills and frees into ``sm_sched``      1             one slice each in ``sm_sched_alloc``
op offer to a channel                  2             offer register per die
op ends from ``sm_sched``              1             slice behind the end FIFO of
                                                     ``sm_sched_report``
host writes, copy writes, drops and    1             one slice each in ``sm_wbuf``
copy requests into ``sm_wbuf``
lookups into ``sm_wbuf``               1             lookup slice ahead of the word-line
                                                     divide
buffer reads into ``sm_wbuf``          1             request slice
buffer read data and codeword data     1             one output slice per stream after
out of ``sm_wbuf``                                   the read queues
DRAM read beats into ``sm_wbuf``       1             beat register ahead of the read
                                                     queues
free slots and fill ends out of        1             one output slice each
``sm_wbuf``
DRAM write response ending a fill      1             response register
free slots into ``sm_vector``          1             two-entry slot FIFO in dispatch
SQEs into ``sm_vector``                1             intake register ahead of the decode
tag frees and op credits into          1             one register each
``sm_vector``
list beats into ``sm_vector``          1             beat slice ahead of the gather
check and lookup answers into          1             one answer register each in
``sm_vector``                                        dispatch
lookups out of ``sm_vector``           1             output slice after the lookup FIFO
reservations out of ``sm_vector``      0             two-entry slice in place of the
                                                     reservation FIFO
fills out of ``sm_vector``             2             taken-reservation register ahead of
                                                     the fill queue, output slice after it
op ids into ``sm_vector``              2             id register, with a flop ready
``vector_regs_idle``                   0             registered from the next busy set
media starts, ends and frees           1             one slice per stream in
                                                     ``sm_media_route``
encoder requests and data              1 each way    request and answer slices in
                                                     ``sm_enc_source``
encode request into ``sm_bch_enc``     1 when idle   ready offer register
codeword beats into ``sm_bch_dec``     0             intake ready register, loaded
                                                     with the next cycle's ready
decoded beats and status out of        1             beat and status slices in the
``sm_bch_dec``                                       output stage
channel beats into ``sm_bch``          1             one slice per channel
codeword status out of ``sm_bch``      0             status slice in place of the
                                                     merge register
MSI-X messages into ``sm_queue``       1             message register ahead of the
                                                     host write stage
SQE beats into ``sm_queue``            0             none, the last beat of an SQE
                                                     waits while the one before is
                                                     held
fatal host port errors out of          1             report register
``sm_queue``
=====================================  ============  ==================================

A few of these need a rule of their own:

- The scheduler offers an op to a die only when the die was ready in the
  cycle before and holds no offer, and the op then waits in the die's offer
  register until the channel takes it. A channel holds a die's ready until
  it accepts an op, so an offer never waits on a die that turned busy. The
  start reaches ``sm_recover`` when the offer is loaded, a cycle before the
  channel accepts it.
- Slots that wait in the FIFO of ``sm_vector`` have left the buffer's free
  list but belong to no admitted write, so admission counts them as free.
  The buffer's free count is registered on arrival and can read one slot
  low for a cycle, never high.
- ``sm_vector`` takes a scheduler op id only for an op that dispatch is
  forming and holds no id for, because the scheduler counts an id as
  allocated once it is taken and would otherwise never report idle. The id
  waits in an id register until its op goes out. The ready is raised in the
  cycle after dispatch first wants an id, so an op that needs one leaves two
  cycles later than with an id taken at the port, and ops that each need a
  new id leave at most one every three cycles. A want lasts until an id
  serves it, and the bound checker asserts that no id is held without one.
- An SQE waits in the intake register of ``sm_vector`` before it has a tag.
  An SQ deletion that names its queue is kept with it and marks the tag
  aborted when the SQE takes one, so every SQE that ``sm_queue`` handed on
  before the deletion completes with 0x008. An Abort does not find such an
  SQE, as for any command not yet given a tag.
- A reservation that ``sm_wbuf`` takes is registered, and its host fill or
  copy request is queued from that register a cycle later. The fill room
  that admission counts includes that register, and so does the room flag
  that lets a reservation with a copy request leave.
- A start held at the port of ``sm_recover`` fills its slice, and a full
  start slice keeps ends and codeword status out, so a start still reaches
  the record stage before any end or codeword of its op.
- A PRP request clears its tag's ready and failed flags when the request
  register takes it, and walks of an earlier use of the tag are marked
  stale while it waits. The flag registers themselves are cleared a cycle
  later from the request register, and the flags seen by the rest of
  ``sm_dma`` mask the waiting tag until then. The PRP request has no slice,
  because ``sm_vector`` sends fills for the tag as soon as the request is
  taken.
- The slot slice of ``sm_wbuf`` holds up to two slots that have left the
  free list. They stay in the buffer's free count until ``sm_vector`` takes
  them.
- The DRAM read beat register of ``sm_wbuf`` has no ready. A burst is
  requested only when its read queue has room for all of its beats, so a
  beat that arrives a cycle late still finds room.
- The decoder's intake ready is a flop whose input is the ready of the next
  cycle, formed from the next state of the intake and of the first two
  syndrome stages and from whether Berlekamp-Massey will be idle. It
  always equals ``receiving_q && advance``, which the bound checker asserts.
  The beat register of the syndrome stage loads on every advance and is
  qualified by its valid flag, so the intake valid no longer fans out to
  its enables.
- The output stage of the decoder sends a codeword's status only after its
  beat slice is empty, so the status never passes a beat of its codeword
  and the meta that travels with each beat stays that of the head record.
  This adds one cycle to the stage, and a decoder still takes a codeword
  every 140 cycles (``make test-bch``).
- The MSI-X ready of ``sm_queue`` is the empty flag of its message
  register, so a message is taken at most every other cycle. ``sm_regs``
  sends one at most every fourth cycle, because each message first reads
  the MSI-X table. A held message takes the host write stage ahead of any
  waiting CQE, as a message at the port did before.
- The last beat of an SQE is taken only while no finished SQE is held.
  When the held SQE leaves in the same cycle, the beat now waits one more
  cycle. An idle fetch holds no SQE, so its latency does not change.
- ``queue_regs_fatal`` is a register, so an SQE fetch or CQE write error
  sets CSTS.CFS one cycle later than before.
- The encoder offers its ready to the request that won arbitration, in the
  next cycle, and only when its request register will then be free. A
  request must hold until it is taken, which the request slices of the
  shell do. Back to back requests lose no cycle, because the offer is made
  in the cycle that the register empties.

Every unit and slice reports idle only when its slices are empty. The
idle-read latency is 53 cycles with every slice in place, against the
150-cycle bound (``make test-top_perf``). The registers of ``sm_vector``
added four of them.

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
