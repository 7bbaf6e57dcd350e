Saltmarsh-OCSSD interface specification
=======================================

Saltmarsh-OCSSD is an NVMe controller for open-channel NAND flash. The host
sees groups (NAND channels), parallel units (dies) and chunks (one erase block
of one plane), and places every sector itself. The controller keeps no mapping
table. It carries vector commands to the dies, keeps each chunk's state and
write pointer, and reports every sector that fails.

This document gives everything that is seen at the ports of ``sm_top``: the
signals, the registers, the commands and their completions, the NAND cycles
and what a die must answer. It is written so that a reference model and tests
can be built from it without the RTL.

Build parameters
----------------

Four parameters are set per build by the defines ``SM_NUM_CHANNELS``,
``SM_DIES_PER_CHANNEL``, ``SM_NUM_IO_QUEUES`` and ``SM_CHUNKS_PER_PU``.

=====================  ==========  =======  =====================================
Parameter              Range       Default  Meaning
=====================  ==========  =======  =====================================
NUM_CHANNELS           2 to 16     8        NAND channels, one group each
DIES_PER_CHANNEL       1, 2, 4, 8  4        dies per channel, one parallel unit each
NUM_IO_QUEUES          2 to 64     16       I/O submission and completion queue pairs
CHUNKS_PER_PU          64 to 1024  1024     chunks per parallel unit, a power of two
=====================  ==========  =======  =====================================

The shipped builds are ``default`` (8, 4, 16, 1024), ``min`` (2, 1, 2, 1024)
and ``max`` (16, 8, 64, 1024). The ``reduced`` build is the default build
with 64 chunks per parallel unit. Its rebuild at every enable takes about
11,600 cycles, which ``make test-top_bringup`` logs, where the default build
takes about 154,000, so most test suites run on it.

Media geometry
--------------

The geometry is the same in every build, except for the number of blocks
of a die, which follows CHUNKS_PER_PU. The values below are those of the
default build.

========================  ========================================================
Item                      Value
========================  ========================================================
Sector                    4,096 bytes, four BCH codewords
Codeword                  1,024 data bytes and 70 parity bytes (1,094 bytes)
Page                      18,432 bytes, four sectors (17,504 bytes of codewords)
Word line                 TLC, three pages programmed together, 12 sectors
Block                     64 word lines, 192 pages, 768 sectors
Die                       2 planes of CHUNKS_PER_PU / 2 blocks, 512 by default
Chunk                     one block of one plane, chunk ``c`` is block ``c/2`` of plane ``c%2``
Chunks per parallel unit  CHUNKS_PER_PU, 1,024 by default
ws_min, ws_opt            12 sectors (one word line), 24 sectors
========================  ========================================================

A word line is unsafe until three later word lines of its chunk have been
programmed, or until its chunk is full. Unsafe sectors are kept in the DRAM
buffer and reads of them are served from there.

The last block of both planes, chunks CHUNKS_PER_PU - 2 and CHUNKS_PER_PU - 1
of every parallel unit (1022 and 1023 by default), holds the offline record
(see `Offline record`_). These two chunks always read offline in the chunk
information log, so a write to them fails with Offline Chunk and a reset with
Invalid Reset. The geometry page still counts them among the chunks per
parallel unit.

Addresses
~~~~~~~~~

An LBA packs four fields, the sector in the low bits:

=======  =============================================  ==========================
Field    Width                                          Offset
=======  =============================================  ==========================
sector   10                                             0
chunk    log2 CHUNKS_PER_PU, 10 by default              10
pu       max(1, log2 DIES_PER_CHANNEL)                  10 + chunk width
group    max(1, log2 NUM_CHANNELS)                      10 + chunk width + pu width
=======  =============================================  ==========================

The chunk field narrows with CHUNKS_PER_PU, so every chunk number that fits
the field names a chunk, and the fields above it move down. The host takes
the widths and offsets from the geometry page.

Bits above the group field must be zero. An LBA whose group is not below
NUM_CHANNELS, whose pu is not below DIES_PER_CHANNEL, whose sector is not
below 768, or that has upper bits set, is out of range.

Clock and reset
---------------

Everything runs on ``clk`` at 575 MHz. ``rst_n`` is asynchronous and active
low. It is synchronized inside ``sm_top`` by two flops, so the logic leaves
reset on the second rising edge after ``rst_n`` rises. While the logic is in
reset no port accepts or starts a transfer: every ready and valid output is
low, every ``nand_ce_n`` is high, ``nand_we_n`` and ``nand_re_n`` are high and
``nand_dq_oe`` is low. An access presented in the first cycle after reset ends
is accepted normally, possibly with a few cycles of ``ready`` low.

``rst_n`` clears all state, the chunk table included. The next enable rebuilds
the chunk table from the media before CSTS.RDY rises (see `Chunk table
rebuild`_).

Ports
-----

Register port
~~~~~~~~~~~~~

An AXI4-Lite slave with a 16-bit byte address and 32-bit data.

==================  =====  =====  =========================================
Signal              Dir    Width  Notes
==================  =====  =====  =========================================
s_axil_awaddr       in     16
s_axil_awvalid      in     1
s_axil_awready      out    1
s_axil_wdata        in     32
s_axil_wstrb        in     4      only 4'hF writes take effect
s_axil_wvalid       in     1
s_axil_wready       out    1
s_axil_bresp        out    2      always OKAY
s_axil_bvalid       out    1
s_axil_bready       in     1
s_axil_araddr       in     16
s_axil_arvalid      in     1
s_axil_arready      out    1
s_axil_rdata        out    32
s_axil_rresp        out    2      always OKAY
s_axil_rvalid       out    1
s_axil_rready       in     1
==================  =====  =====  =========================================

Accesses are 32-bit aligned and 64-bit registers are two halves, low half at
the lower address. Unmapped addresses read zero and ignore writes.

Host memory port
~~~~~~~~~~~~~~~~

An AXI4 master with a 64-bit address, 128-bit data and a 6-bit ID
(``m_host_aw*``, ``m_host_w*``, ``m_host_b*``, ``m_host_ar*``, ``m_host_r*``
with the usual AXI4 signals ``id``, ``addr``, ``len``, ``size``, ``burst``,
``data``, ``strb``, ``last``, ``resp``, ``valid`` and ``ready``).

- Bursts are INCR with 16-byte beats (``size`` 4), at most 256 bytes, and
  never cross a 4 KiB address boundary.
- At most 32 reads are outstanding, each with its own ARID. Read data of
  different IDs may return in any order.
- Write strobes mark the bytes written. A CQE write has 16 strobes set, an
  MSI-X message 4.
- Host byte address ``a`` is carried in bits ``[8*(a%16)+7 : 8*(a%16)]`` of a
  beat.
- SLVERR or DECERR on any beat fails the transfer it belongs to (see `Host
  transfer errors`_).

DRAM port
~~~~~~~~~

An AXI4 master with a 32-bit address, 128-bit data and a 5-bit ID
(``m_dram_*``), with the same burst rules. The 32 MiB buffer holds 8,192 slots
of 4 KiB, slot ``s`` at bytes ``4096*s`` to ``4096*s + 4095``. The memory may
add latency and backpressure. Its responses must be OKAY.

NAND channels
~~~~~~~~~~~~~

One bus per channel ``c``, all synchronous to ``clk`` and driven from flops.

=================  =====  ======================  ====================================
Signal             Dir    Width                   Notes
=================  =====  ======================  ====================================
nand_ce_n[c]       out    DIES_PER_CHANNEL        chip enable per die, active low
nand_cle[c]        out    1                       command latch
nand_ale[c]        out    1                       address latch
nand_we_n[c]       out    1                       latch cycle when low
nand_re_n[c]       out    1                       read cycle when low
nand_dq_o[c]       out    16                      data to the die
nand_dq_oe[c]      out    1                       high in latch cycles
nand_dq_i[c]       in     16                      data from the die
nand_dqs_i[c]      in     1                       word valid from the die
=================  =====  ======================  ====================================

The cycles are given in `NAND cycles`_.

MSI-X function mask
~~~~~~~~~~~~~~~~~~~

==================  =====  =====  =========================================
Signal              Dir    Width  Notes
==================  =====  =====  =========================================
msix_function_mask  in     1      Function Mask of the endpoint's MSI-X
                                  capability, synchronous to ``clk``
==================  =====  =====  =========================================

The endpoint keeps the MSI-X capability in its configuration space and
drives its Function Mask bit here. The controller takes it through one flop.

Registers
---------

NVMe controller registers
~~~~~~~~~~~~~~~~~~~~~~~~~

=======  ======  ==============================================================
Offset   Name    Fields
=======  ======  ==============================================================
0x0000   CAP     64 bits, read only. MQES [15:0] = 1023, CQR [16] = 1,
                 AMS [18:17] = 01 (weighted round robin with urgent),
                 TO [31:24] = 2 (1 s), DSTRD [35:32] = 0, NSSRS [36] = 0,
                 CSS [44:37] = 0x01, MPSMIN [51:48] = 0, MPSMAX [55:52] = 0
0x0008   VS      0x0001_0400 (1.4)
0x000C   INTMS   reads 0, writes ignored (the device uses MSI-X only)
0x0010   INTMC   reads 0, writes ignored
0x0014   CC      EN [0], CSS [6:4], MPS [10:7], AMS [13:11], SHN [15:14],
                 IOSQES [19:16], IOCQES [23:20]; reset 0
0x001C   CSTS    RDY [0], CFS [1], SHST [3:2]; read only
0x0024   AQA     ASQS [11:0], ACQS [27:16]
0x0028   ASQ     64 bits, bits [11:0] read 0
0x0030   ACQ     64 bits, bits [11:0] read 0
=======  ======  ==============================================================

Doorbells
~~~~~~~~~

Doorbells start at 0x1000 with a stride of 4 bytes. The tail doorbell of
submission queue ``y`` is at ``0x1000 + 8*y`` and the head doorbell of
completion queue ``y`` at ``0x1004 + 8*y``. They are write only and read zero.
A doorbell write to a queue that does not exist, or with a value not below the
queue's size, is ignored and raises an error event (see `Asynchronous
events`_). A completion queue head doorbell must also stay within the
entries already posted, so the new head lies between the old head and the
tail; otherwise it is ignored with an error event. Doorbell addresses of
queue IDs above NUM_IO_QUEUES are unmapped. Doorbells written while CSTS.RDY
is 0 are ignored.

Every ignored doorbell write of queue IDs 0 to NUM_IO_QUEUES, while CC.EN and
CSTS.RDY are 1, is one error. It takes one entry of the error information log
and raises an Error asynchronous event with one of two kinds:

==================================  ====  =====================================
Kind                                Info  Write
==================================  ====  =====================================
Invalid doorbell register           00h   tail doorbell of a submission queue,
                                          or head doorbell of a completion
                                          queue, that does not exist
Invalid doorbell write value        01h   the queue exists, but bits [15:10]
                                          of the value are not zero, the value
                                          is not below the queue's size, or a
                                          head moves past the entries posted
==================================  ====  =====================================

Bits [31:16] of a doorbell write are ignored. A queue being deleted exists
until its Delete command completes. Doorbell writes ignored because CC.EN or
CSTS.RDY is 0, or because the write strobes are not all set, raise no error.

MSI-X table and PBA
~~~~~~~~~~~~~~~~~~~

There are NUM_IO_QUEUES + 1 vectors. Entry ``v`` of the table is at
``0x2000 + 16*v``: message address low (bits [1:0] read 0), address high,
message data, and vector control with the mask in bit 0. After ``rst_n`` every
entry reads zero with the mask set. The pending bit array starts at 0x3000,
one bit per vector, and is read only. Pending bits survive CC.EN and are
cleared by ``rst_n`` or by an unmask.

A vector is masked while its own mask bit or the function mask is set. The
admin completion queue uses vector 0. Completions owe messages to their
vector as `Interrupt coalescing`_ describes, and the mask decides what
becomes of each owed message:

- An unmasked vector writes every message it owes, one host write each, in
  the order they were owed. Messages are never merged. Each is written only
  after the acknowledgements of the completions that owe it.
- A masked vector owes no message. A message it would owe sets its pending
  bit instead, and so does every message it still owed when it was masked.
- When a vector with its pending bit set is unmasked, the bit clears and the
  vector owes exactly one message, however many were turned into the bit.

A mask change takes effect no later than the write response of the register
write, or two cycles after ``msix_function_mask`` changes. A message owed in
the 100 cycles before a mask is set may still be written instead of setting
the pending bit, and which one is free. Outside that window the outcome is
exact.

Interrupt coalescing
~~~~~~~~~~~~~~~~~~~~

The Interrupt Coalescing feature sets the aggregation threshold THR (zero
based) and the aggregation time TIME in units of 100 us, and the Interrupt
Vector Configuration feature sets the coalescing disable bit CD of each
vector. A vector is coalesced when it is not vector 0, its CD is 0 and TIME
is not 0. With the defaults (THR = 0, TIME = 0, CD = 0) no vector is
coalesced. Every completion on a vector that is not coalesced owes one
message when its entry's write is acknowledged on the host port.

Each coalesced vector keeps a count of completions not yet signalled and a
timer. Time is measured in ticks of one free-running counter shared by every
vector, one tick every 57,500 cycles (100 us) counted from ``rst_n``.

- A completion is counted when its entry's write is acknowledged on the host
  port, also while a message of its vector is owed and not yet written.
- A message is owed when a completion brings the count to THR + 1, or at the
  TIME-th tick after the completion that made the count leave 0.
- The message write follows within 40 cycles when no other message is owed
  and the host port takes writes without delay.
  When the completion that starts the count has its write response accepted
  in cycle ``t0`` and the threshold is not reached first, the message write
  therefore starts in a cycle after ``t0 + (TIME - 1) * 57,500`` and no later
  than ``t0 + TIME * 57,500 + 40``.
- Owing a message clears the count and stops the timer. On a masked vector
  the message sets the pending bit instead, as above. The count and timer
  do not depend on the mask.

With THR, TIME and CD unchanged, no mask change and no disable, ``n``
completions on a coalesced vector therefore owe ``floor(n / (THR + 1))``
messages at once and one more at the timer when ``n`` is not a multiple of
THR + 1. On a vector that is not coalesced they owe ``n`` messages.

THR, TIME and CD are read when a completion is counted, so a change takes
effect from the next completion of each vector:

- A completion that finds CD = 1 or TIME = 0 for its vector owes a message
  at once. That message covers every completion counted before it.
- A completion that brings the count to the new THR + 1 or above owes the
  message, even when the count was already above it.
- A timer already running keeps the ticks it had left when TIME changes.

Deleting a completion queue leaves the counts alone, since a vector may be
shared. Completions of that queue already counted are signalled with the
vector's next message. Once CC.EN is cleared, or an abrupt shutdown starts,
every vector with a count owes its message at once, and every completion
owes one at once until the drain has ended. A disabled controller
coalesces nothing until it is enabled again. ``rst_n`` clears every count
and timer. The pending bits follow the rules above.

Vendor registers
~~~~~~~~~~~~~~~~

The vendor registers can be written at any time. A new value takes effect
from the next operation that uses it. The channel takes POLL_DELAY_READ,
POLL_DELAY_PROG, POLL_DELAY_ERASE, POLL_INTERVAL, the TIMEOUT register of
the operation's kind and the RETRY_OFFSET of a retry read when the
operation starts on its die, one cycle after the die's sequencer accepts
it and before its first NAND cycle. An operation keeps these values to its
end, through every status poll and the Set Features before and after a
retry read. A write that lands while an operation runs applies from the
next operation accepted after the write, on every die. Each retry of a read
is an operation of its own, so a retry takes the RETRY_OFFSET value current
at its own start. The poll and Set Features that follow ``rst_n`` belong to
the first operation given to the die (see `NAND cycles`_).

=============  =================  ==========  =========================================
Offset         Name               Reset       Meaning
=============  =================  ==========  =========================================
0x4000         READ_GUARD         4           [3:0] reads a die may issue ahead of an
                                              eligible program or erase; 0 acts as 1
0x4004         POLL_DELAY_READ    1600        [15:0] cycles from the read confirm to the
                                              first status poll
0x4008         POLL_DELAY_PROG    8000        [15:0] same for programs
0x400C         POLL_DELAY_ERASE   16000       [15:0] same for erases
0x4010         POLL_INTERVAL      64          [15:0] cycles between later polls
0x4014         TIMEOUT_READ       0xFFFFFF    [23:0] busy cycles after which a die is
                                              timed out
0x4018         TIMEOUT_PROG       0xFFFFFF    [23:0]
0x401C         TIMEOUT_ERASE      0xFFFFFF    [23:0]
0x4020         ERASED_LIMIT       16          [7:0] a raw codeword with at most this
                                              many zero bits reads as erased
0x4024         RETRY_LEVELS       0           [3:0] read offsets tried after the
                                              first read, 0 to 8
0x4028         DRAIN_LIMIT        0x8000000   [31:0] cycles after CC.EN is cleared
                                              before completions with no room are
                                              dropped
0x4040 + 4k    RETRY_OFFSET k     0           [7:0] read-offset value of retry level
                                              k + 1, k from 0 to 7
0x4100 + 4c    CHAN_BUSY c        0           [31:0] read only, data-bus busy cycles of
                                              channel c since reset, wrapping
0x4180         PAIRED_PROGRAMS    0           [31:0] read only, two-plane programs
                                              started since reset, wrapping
0x4184         PAIRED_ERASES      0           [31:0] read only, two-plane erases
                                              started since reset, wrapping
=============  =================  ==========  =========================================

Enable, disable and shutdown
----------------------------

Enable
  Setting CC.EN takes AQA, ASQ and ACQ. ASQS and ACQS must be 1 to 1023;
  otherwise CSTS.CFS is set and RDY stays 0 until CC.EN is written 0, which
  clears CFS. At the first enable after ``rst_n`` the chunk table is rebuilt
  from the media, and CSTS.RDY rises when the rebuild is done. At later
  enables RDY rises within 1,000 cycles. CC.CSS, CC.MPS and CC.AMS take a
  write only while CC.EN reads 0 (one write may set them together with EN).

Disable
  Clearing CC.EN stops submission queue fetch. Programs and erases already on
  a die finish and update the chunk table. Every other outstanding operation
  is cancelled. Every fetched command still gets exactly one completion, with
  status Command Aborted due to SQ Deletion (0x008) on each entry that did not
  finish, as long as the host keeps consuming completions. A completion is
  never posted into a full completion queue, but every fetched command holds
  a reserved entry of its completion queue, so a completion never waits for
  the host to consume. Completions that still had no room DRAIN_LIMIT cycles
  after CC.EN was cleared would be dropped; with the reservation none can be.
  Reserved word lines that never started fail, and each chunk's reservation
  pointer returns to the first of them, since a program already on the die
  still moves WP up to it. Erases that never started leave their chunks as
  they were, with the reset-pending mark cleared. Record writes and padding
  programs are never cancelled. CSTS.RDY then falls once every unit has
  drained, every record write has ended and the dies are idle, and every I/O
  queue is deleted. No record write goes to a die that has timed out (see
  `Offline record`_), so a die that stays busy holds RDY up only for the
  limit of the operation that timed it out. The chunk table, wear indexes
  and offline state survive.

Normal shutdown
  CC.SHN = 01 stops fetch and lets every fetched command finish. Every open
  chunk is then padded (see `Shutdown padding`_), and CSTS.SHST reads 10
  once the padding and any record writes have ended and the dies are idle.
  SHST reads 01 until then. As for a disable, no record write waits on a die
  that has timed out. RDY stays 1 and the queues stay until CC.EN is
  cleared.

Abrupt shutdown
  CC.SHN = 10 (or 11) drains as a disable does, pads nothing, and then
  reports SHST = 10.
  Clearing CC.EN during a shutdown turns it into a disable.

While the controller is off, SHST reads 10 when CC.SHN is not 00 and 00
otherwise, one cycle behind CC.SHN. The controller is off from ``rst_n``, and
from the cycle after a disable ends (RDY falls as it ends), until an enable
is accepted. An enable that sets CFS leaves it off.

CAP.TO is 1 s. It covers DRAIN_LIMIT at its reset value (233 ms), the longest
program or erase timeout (29 ms at the reset values) and the drain, so
CSTS.RDY always falls before CAP.TO expires.

Queues and admin commands
-------------------------

Queues follow the NVMe 1.4 base specification. I/O queues must be physically
contiguous (PC = 1), hold 2 to 1,024 entries and use IDs 1 to NUM_IO_QUEUES.
Submission entries are 64 bytes and completion entries 16 bytes, so CC.IOSQES
must be 6 and CC.IOCQES 4 before an I/O queue is created. Each completion
queue has one MSI-X vector, and a queue created with IEN = 0 raises no
interrupt.

Arbitration is round robin over all submission queues, the admin queue
included, with CC.AMS = 000. With CC.AMS = 001 it is weighted round robin: the
admin queue first, then the urgent class, then the high, medium and low
classes by weight, round robin within a class. Each grant fetches up to
min(4, 2^AB) entries, AB being the Arbitration Burst, and a fetch also ends at
the queue's wrap and at a 4 KiB page. The high, medium and low classes each
start a round with a credit of weight + 1 commands. A grant of one of them
never fetches more entries than its class's credit left, and grants already
picked count against that credit, so a class receives exactly weight + 1
commands a round while it has commands ready. A weight set by Set Features
Arbitration applies from the next round, so the round in progress keeps the
credits it started with, and a new Arbitration Burst applies from the next
grant. A disable ends every round. The first weighted grant after the
controller is enabled again starts a round with the weights then in force.
I/O queue base addresses are taken as 4 KiB aligned. An I/O command is
fetched only when a command tag is free and its completion queue has an
entry that no other fetched command has been promised.
Commands in flight from every submission queue sharing that completion queue
count against it. A full completion queue therefore never stops the fetch of
queues bound to other completion queues.

Admin commands run one at a time, except that up to four Asynchronous Event
Requests wait beside them (see `Asynchronous events`_).

Every completion entry posted with a status other than Successful, on the
admin queue or an I/O queue, is one error. It takes one entry of the error
information log with its SQID, CID and status, in the order the entries are
written to the host. An Error asynchronous event is not raised for it.
Since no completion is ever dropped (see `Enable, disable and shutdown`_),
the error for a dropped completion is never raised.

==============  ======  ======================================================
Command         Opcode  Notes
==============  ======  ======================================================
Delete I/O SQ   0x00    completes the queue's commands that have not passed
                        admission with status 0x008, waits for the others,
                        then deletes
Create I/O SQ   0x01    needs an existing CQ
Get Log Page    0x02    LID 0x01 error information, 0x02 SMART / Health,
                        0xCA chunk information, 0xD0 chunk notification
Delete I/O CQ   0x04    fails while an SQ uses it
Create I/O CQ   0x05
Identify        0x06    CNS 00 namespace, 01 controller, 02 active namespace list
Abort           0x08    see `Abort`_
Set Features    0x09    FID 01 Arbitration, 07 Number of Queues, 08 Interrupt
                        Coalescing, 09 Interrupt Vector Configuration, 0B
                        Asynchronous Event Configuration
Get Features    0x0A    the same FIDs
Async Event     0x0C    see `Asynchronous events`_
Geometry        0xE2    vendor, returns the 4 KiB geometry page
==============  ======  ======================================================

Other opcodes return Invalid Opcode. An unsupported FID or CNS returns
Invalid Field, as does FUSE or PSDT not zero on a known opcode. An
unsupported LID returns Invalid Log Page (0x109). Set Features with SV = 1
fails with Feature Identifier Not Saveable (0x10D), and Number of Queues with
NSQR or NCQR of 0xFFFF with Invalid Field. Identify CNS 02 lists namespace
1 for NSID 0, returns an empty list for NSID 1 to 0xFFFFFFFD and fails with
Invalid Namespace for the two highest values. Queue commands check, in this
order: PC = 0 or CC.IOSQES/IOCQES not 6/4 (Invalid Field), queue ID 0, above
NUM_IO_QUEUES, already in use for a create or missing for a delete (Invalid
Queue Identifier), size 0 or above 1023 zero based (Invalid Queue Size), then
for a completion queue a vector not below NUM_IO_QUEUES + 1 (Invalid Interrupt
Vector, checked even with IEN = 0), for a submission queue a missing
completion queue (Completion Queue Invalid), and for a completion queue
deletion a submission queue still bound to it (Invalid Queue Deletion). Number of Queues
returns NUM_IO_QUEUES - 1 in both halves of DW0, whatever was asked.

Features
~~~~~~~~

Get Features returns the current value for SEL 0, the default for SEL 1 and
2, and 0x4 (changeable) for SEL 3. SEL 4 to 7 fail with Invalid Field. Every
feature returns to its default when the controller is disabled (CSTS.RDY
falls after CC.EN is cleared). A Set takes effect for the next operation that
uses the feature.

===  ==========================  ==============================  ==============
FID  Feature                     Dword 11 of Set, DW0 of Get     Default
===  ==========================  ==============================  ==============
01   Arbitration                 AB [2:0], LPW [15:8],           0
                                 MPW [23:16], HPW [31:24]
07   Number of Queues            NUM_IO_QUEUES - 1 in [15:0]     as the value
                                 and [31:16], whatever was set
08   Interrupt Coalescing        THR [7:0] zero based,           0
                                 TIME [15:8] in 100 us units
09   Interrupt Vector            IV [15:0], CD [16]              CD 0, vector
     Configuration                                               0 CD 1
0B   Asynchronous Event          SMART critical warning          0
     Configuration               enables [7:0]
===  ==========================  ==============================  ==============

Bits outside the listed fields are ignored on a Set and read 0 on a Get.
For Interrupt Vector Configuration the vector is taken from IV in dword 11 of
the Get as well as of the Set, and IV not below NUM_IO_QUEUES + 1 fails with
Invalid Field for both. DW0 of the Get carries the IV that was asked. Vector 0 (the admin queue) is never coalesced, so it
reads CD = 1 for every SEL from 0 to 2, and a Set of vector 0 succeeds and
leaves CD = 1.

Get Log Page
~~~~~~~~~~~~

Dword 10 holds LID [7:0], RAE [15] and NUMDL [31:16], dword 11 NUMDU [15:0],
and dwords 12 and 13 the byte offset (LPOL, LPOU). The length is
(NUMDU:NUMDL) + 1 dwords. NSID is ignored for every log.

=====  ======================  ==========  =========================
LID    Log                     Size        Asynchronous event type
=====  ======================  ==========  =========================
0x01   Error Information       1,024       0 (error)
0x02   SMART / Health          512         1 (SMART / health status)
0xCA   Chunk information       see below   none
0xD0   Chunk notification      2,080       7 (vendor specific)
=====  ======================  ==========  =========================

For LIDs 0x01, 0x02 and 0xD0 the offset must be a multiple of 4 and below
the log's size, and the length at most 1,024 dwords (4 KiB). Otherwise the
command fails with Invalid Field and transfers nothing. The transfer moves
exactly four bytes per dword of the length, starting at the given byte of the
log, and ends on that dword. Host memory past the last dword is not written.
Bytes past the end of the log read as zero.

A Get Log Page of 0x01, 0x02 or 0xD0 with RAE = 0 that completes successfully
(the data write acknowledged without error) ends the masking of that log's
asynchronous event type. For 0xD0 it also sets the notification read mark. A
read with RAE = 1, or one that fails, changes nothing. The chunk information
log ignores RAE. The unsupported LIDs changed from Invalid Field to Invalid
Log Page (0x109) when the other logs were added.

Abort
~~~~~

Dword 10 holds SQID [15:0] and CID [31:16]. Abort always completes with
status Success, and bit 0 of DW0 tells the outcome:

- DW0 = 0 when the command was found in the controller before admission and
  was aborted. That command then completes with Command Abort Requested
  (0x007) on every entry, with every entry's bit set in its bitmap, and
  nothing of it reaches the media.
- DW0 = 1 in every other case: SQID 0, SQID above NUM_IO_QUEUES, a CID that
  is not outstanding, a command already past admission, or a command that is
  not yet fetched.

The completions of the Abort and of the aborted command can come in either
order. Asynchronous Event Requests waiting in the controller are never
aborted (SQID 0). One Abort runs at a time because admin commands do, so ACL
is 0.

Asynchronous events
~~~~~~~~~~~~~~~~~~~

Up to four Asynchronous Event Requests (AERL = 3, zero based) wait in the
controller. A fifth completes at once with Asynchronous Event Request Limit
Exceeded (0x105). Waiting requests take no part in the one-at-a-time command
sequence, so other admin commands run while they wait.

=====  =======================  ====  ====================================
Type   Meaning                  Info  Raised when
=====  =======================  ====  ====================================
0      error                    0x00  a doorbell write to a queue that does
                                      not exist
0      error                    0x01  a doorbell write with a value out of
                                      range
0      error                    0x03  a completion dropped at the drain
                                      limit (persistent internal error)
1      SMART / health status    0x00  Critical Warning bit 2 (reliability
                                      degraded) first sets, and only if bit
                                      2 of Asynchronous Event Configuration
                                      is set at that moment
7      vendor specific          0x00  an entry is added to the chunk
                                      notification log (always enabled)
=====  =======================  ====  ====================================

Each type holds at most one pending event. An event of a type that is
already pending, or masked, is merged into it and not queued. A pending event
of an unmasked type completes the oldest waiting request with status Success
and DW0 = type [2:0], info [15:8] and log page identifier [23:16]. When
several types are pending, error goes first, then SMART / health, then
vendor specific. The type is then masked until its log is read successfully
with RAE = 0 (see `Get Log Page`_). An event merged while its type was masked
is not reported after the read, because the log already holds it. The
chunk notification log is the exception for entries added after the read
took its header. When a read of 0xD0 with RAE = 0 ends the masking and the
log holds an entry newer than that header, a vendor specific event is
raised as the read ends, so a host that reads the log with RAE = 0 at each
event it gets sees every entry. Reading a
log with RAE = 0 while its type is pending and not yet masked leaves the event
pending.

An event can be raised in the cycle in which a request is taken or a read
ends the masking. The outcome is as if the event came after them.

When CC.EN is cleared, or an abrupt shutdown starts, every waiting request
completes with Command Aborted due to SQ Deletion (0x008) during the drain,
as does a request taken during the drain. Pending events and masks are
cleared, and Asynchronous Event Configuration returns to 0, when the
controller is disabled. The logs, the error count and the notification ring
survive. A normal shutdown leaves the waiting requests in place.

Identify data
~~~~~~~~~~~~~

The controller data structure has VID and SSVID 0x1D1D, SN ``SM0001``, MN
``Saltmarsh-OCSSD`` and FR ``1.0`` (space padded), MDTS 6, CNTLID 0, VER
0x0001_0400, ACL 0, AERL 3, LPA 0x04 (extended data for Get Log Page), ELPE
15, SQES 0x66, CQES 0x44, NN 1, and zero elsewhere (OAES included).
Namespace 1 reports NSZE, NCAP and NUSE as the number of LBAs the address
format can name, ``2^(LBA width)``, with one LBA format of 4 KiB
(LBADS 12). Any other NSID fails with Invalid Namespace or Format (0x00B).

Geometry page
~~~~~~~~~~~~~

Little endian, 4,096 bytes, zero where not listed.

======  ====  ===============================================
Offset  Size  Value
======  ====  ===============================================
0x00    1     major version, 1
0x01    1     minor version, 0
0x08    2     groups, NUM_CHANNELS
0x0A    2     parallel units per group, DIES_PER_CHANNEL
0x0C    4     chunks per parallel unit, CHUNKS_PER_PU
0x10    4     sectors per chunk, 768
0x14    4     ws_min, 12
0x18    4     ws_opt, 24
0x1C    4     sector size, 4,096
0x20    1     group field width
0x21    1     pu field width
0x22    1     chunk field width, log2 CHUNKS_PER_PU
0x23    1     sector field width, 10
0x24    1     group field offset
0x25    1     pu field offset
0x26    1     chunk field offset, 10
0x27    1     sector field offset, 0
0x28    4     open chunks per parallel unit, 4
0x2C    4     open chunks in all, 128
0x30    4     entries per vector command, 64
======  ====  ===============================================

Chunk information log
~~~~~~~~~~~~~~~~~~~~~

Log page 0xCA holds one 32-byte descriptor per chunk, NUM_CHANNELS x
DIES_PER_CHANNEL x CHUNKS_PER_PU in all. The descriptor of chunk ``c`` of unit
``pu`` in group ``g`` has index ``(g * DIES_PER_CHANNEL + pu) * CHUNKS_PER_PU + c``
and starts at byte offset ``32`` times its index. The command's offset (LPOL,
LPOU) must be a multiple of 32 that lies inside the log, and its length a
multiple of 32 bytes of at most 4 KiB; otherwise it fails with Invalid Field.
Descriptors past the last chunk read as zero.

======  ====  =====================================================
Offset  Size  Value
======  ====  =====================================================
0x00    1     state: 0x01 free, 0x02 closed, 0x04 open, 0x08 offline
0x01    1     type, 0x01 (sequential write required)
0x02    1     wear index, low 8 bits
0x08    8     start LBA
0x10    8     sectors, 768
0x18    8     write pointer as an LBA: start LBA + WP
======  ====  =====================================================

Error information log
~~~~~~~~~~~~~~~~~~~~~

Log page 0x01 holds the 16 newest errors as 64-byte entries, 1,024 bytes in
all, entry 0 being the newest (ELPE = 15). An error is any of the following,
and each one takes exactly one entry:

- a completion entry posted with a status other than Successful, for an
  admin or an I/O command;
- a completion dropped at the drain limit after CC.EN was cleared;
- an ignored doorbell write that counts as an error (see `Doorbells`_).

Every error also increments the error count, which starts at 0 after
``rst_n``, so the n-th error since ``rst_n`` carries Error Count n. The count
and the entries survive CC.EN and are cleared by ``rst_n`` only. An entry that
no error has filled yet reads as 64 zero bytes.

======  ====  ===============================================================
Offset  Size  Value
======  ====  ===============================================================
0x00    8     Error Count of this error
0x08    2     SQID: the command's submission queue, or for a doorbell the
              queue ID written (submission or completion queue)
0x0A    2     CID: the command's CID, 0xFFFF for a doorbell
0x0C    2     Status Field: bit 0 reads 0, bits 15:1 hold status as in
              bits 31:17 of completion dword 3 (SC in [8:1], SCT in [11:9]);
              0 for a doorbell
0x0E    2     Parameter Error Location, 0xFFFF
0x10    8     LBA, 0
0x18    4     NSID: 1 for a command of an I/O queue, 0 for an admin command
              or a doorbell
0x1C    1     Vendor Specific Information Available, 0
0x1D    1     Transport Type, 0
======  ====  ===============================================================

The rest of each entry reads 0. A dropped completion carries the SQID, CID
and status of the completion that was dropped.

A completion error and a doorbell error that reach the log in the same cycle
are both kept, the completion error taking the lower count. Which of two
errors within a few cycles of each other gets the lower count is free. An
error is in the log within 16 cycles of its completion entry's write, its
drop, or the doorbell write, and before the asynchronous event it raises is
sent. The page returned by one Get Log Page is the log as it stood when the
command's data transfer started.

SMART / Health log
~~~~~~~~~~~~~~~~~~

Log page 0x02 is 512 bytes, little endian, zero where not listed. Each
counter is 128 bits wide, and its upper 64 bits always read 0.

======  ====  ===============================================================
Offset  Size  Value
======  ====  ===============================================================
0       1     Critical Warning: bit 2 (reliability degraded) is set once a
              die has gone offline since ``rst_n``, other bits 0
1       2     Composite Temperature, 0 (not measured)
3       1     Available Spare, 0 (not measured)
4       1     Available Spare Threshold, 0
5       1     Percentage Used, 0 (not measured)
32      16    Data Units Read
48      16    Data Units Written
64      16    Host Read Commands
80      16    Host Write Commands
96      16    Controller Busy Time, in minutes
112     16    Power Cycles, 0
128     16    Power On Hours, 0
144     16    Unsafe Shutdowns
160     16    Media and Data Integrity Errors
176     16    Number of Error Information Log Entries
======  ====  ===============================================================

The counters count the following.

Data Units Read and Data Units Written
  Thousands of 512-byte units, rounded up. Every entry of a completed vector
  read (or vector write) adds 8 units, whatever its status, so the field
  reads ``ceil(8 * entries / 1000)`` over all such commands since ``rst_n``.
  Copies and chunk resets add nothing.

Host Read Commands and Host Write Commands
  Completed vector reads and vector writes, whatever their status.

Controller Busy Time
  Whole minutes of cycles in which at least one I/O command holds a command
  tag, a minute being 34,500,000,000 cycles. Partial minutes are not shown.

Unsafe Shutdowns
  Times CC.EN was cleared while the controller was enabled or in a normal
  shutdown. Clearing CC.EN after a normal shutdown completed (SHST = 10),
  during or after an abrupt shutdown, or after an enable that failed with
  CFS is not counted.

Media and Data Integrity Errors
  Completed I/O commands of any opcode with at least one entry flagged with
  Write Fault (0x280) or Unrecovered Read Error (0x281), whatever status the
  completion reports. No other status counts here.

Number of Error Information Log Entries
  The error count of the error information log.

A command is counted by its opcode alone, so a vector read or write that
fails as a whole, or is aborted, still counts as a command and adds 8 units
for each of its NLB + 1 entries. Every counter includes a command before its
completion entry is posted to the host. Every counter is cleared by
``rst_n`` only. The page is read counter by counter as it is transferred, so
a command that completes during a Get Log Page may show in one counter and
not yet in another.

Chunk notification log
~~~~~~~~~~~~~~~~~~~~~~

Log page 0xD0 reports chunk state changes the host did not ask for (which
changes make an entry is given under `Failures`_). It is 2,080 bytes: a 32-byte
header and then 64 entries of 32 bytes. Entries are numbered by a sequence
number that starts at 1 after ``rst_n`` and rises by one per entry. The entry
with sequence number ``n`` sits in slot ``(n - 1) mod 64``, at byte
``32 + 32 * slot``, and a newer entry overwrites the one 64 before it.

======  ====  ===============================================================
Offset  Size  Header
======  ====  ===============================================================
0x00    8     sequence number of the newest entry, 0 when there is none
0x08    8     lost entries: ``max(0, newest - 64 - mark)``
======  ====  ===============================================================

======  ====  ===============================================================
Offset  Size  Entry
======  ====  ===============================================================
0x00    8     sequence number
0x08    8     LBA of the chunk's first sector, as the start LBA of the chunk
              information log
0x10    1     chunk state after the change, coded as in the chunk
              information log (0x08 offline)
0x11    1     cause: 1 program failure, 2 erase failure, 3 busy timeout of
              the die, 4 taken offline by the rebuild at enable
0x18    4     NSID, 1
======  ====  ===============================================================

Bytes not listed read 0, and a slot never written reads as 32 zero bytes. The
mark is the newest sequence number that the header held when the data
transfer of the last successful Get Log Page of 0xD0 with RAE = 0 started,
whether or not that read covered the header, and 0 after ``rst_n``. Lost
entries therefore count the entries overwritten before that host read them.
The ring, its sequence number and the mark survive CC.EN and are cleared by
``rst_n`` only.

The header is taken when the command's data transfer starts, and each entry
is read from the ring as it is transferred. An entry added during the
transfer may already show in its slot, with a sequence number above the
header's. An entry is in the ring before its asynchronous event is sent.

Vector I/O commands
-------------------

The open-channel commands use the vendor I/O opcodes. NSID must be 1.

=====  =============  ============================================================
Opc    Command        Notes
=====  =============  ============================================================
0x90   chunk reset    each entry names a chunk; its sector field must be 0
0x91   vector write   entry ``i`` takes the 4 KiB at data offset ``4096*i``
0x92   vector read    entry ``i`` lands at data offset ``4096*i``
0x93   vector copy    source entry ``i`` is copied to destination entry ``i``
=====  =============  ============================================================

Submission entry
~~~~~~~~~~~~~~~~

========  ========================================================================
Dword     Content
========  ========================================================================
0         opcode [7:0], PSDT [15:14] = 0, CID [31:16]
1         NSID
6 to 7    PRP1, may carry a dword-aligned offset
8 to 9    PRP2, the second page or a PRP list pointer
10 to 11  LBA list address, or the LBA itself when NLB is 0; a list is 8-byte
          aligned and must not cross a 4 KiB page (for a copy, the source list)
12        NLB [5:0], entries minus one
14 to 15  copy only: destination LBA list address, or the destination LBA itself
          when NLB is 0, with the same rules as dwords 10 and 11
========  ========================================================================

Completion entry
~~~~~~~~~~~~~~~~

DW0 and DW1 carry the 64-bit completion bitmap, with bit ``i`` set when entry
``i`` failed (DW0 holds bits 31 to 0). DW2 holds the SQ head in [15:0] and the
SQ ID in [31:16]. The SQ head is the number of the queue's entries the
controller has read, modulo the queue size, when the entry is posted. DW3 holds the CID in [15:0], the phase in [16] and the
status in [31:17] (SC [24:17], SCT [27:25], DNR [31] = 0). The command status
is Successful when no entry failed. Otherwise it is the status of the
lowest-numbered failed entry.

A command that fails as a whole fails every entry, so bits 0 to NLB are set:
an opcode other than 0x90 to 0x93 (Invalid Opcode), an NSID other than 1
(Invalid Namespace or Format), an LBA list address that is not 8-byte aligned
or crosses a 4 KiB page (Invalid Field), and an LBA list that cannot be read
(Data Transfer Error). For a copy these apply to either list.

Entry outcomes
~~~~~~~~~~~~~~

Every entry ends with exactly one outcome.

======  ==========================  =============================================
Code    Name                        Returned when
======  ==========================  =============================================
0x000   Successful                  read data delivered, word line programmed, or
                                    chunk erased
0x004   Data Transfer Error         the entry's data could not be moved over the
                                    host port, its LBA or PRP list could not be
                                    read, or its word line was dropped after a
                                    transfer error (see `Failures`_)
0x007   Abort Requested             the command was aborted by an Abort command
                                    before admission
0x008   Aborted, SQ Deletion        CC.EN cleared or the SQ deleted before the
                                    entry finished
0x080   LBA Out of Range            an address field is out of range
0x280   Write Fault                 the entry's word line failed to program or
                                    timed out, it was dropped after a program
                                    failure of its chunk, or the reset's erase
                                    failed or timed out
0x281   Unrecovered Read Error      a codeword stayed uncorrectable after the
                                    last retry, a sector below WP reads erased,
                                    or the die timed out or is offline and the
                                    sector is not in the buffer
0x2C0   Offline Chunk               write to an offline chunk or to any chunk
                                    of an offline die
0x2C1   Invalid Reset               reset of a chunk that is offline, that has a
                                    reset pending, or that lies on an offline die
0x2F0   Write Next Unit             write to a closed chunk or one with a reset
                                    pending, a run that does not start at RP or
                                    is not whole word lines, or a write to a
                                    chunk still draining after a dropped word
                                    line
0x2F1   Too Many Open Chunks        write to a free chunk when its unit has 4
                                    open chunks or 128 are open in all
0x2F2   Unwritten                   read at or above WP, or of a chunk with a
                                    reset pending
0x2F3   Copy Source Failed          copy destination not programmed because a
                                    copy source of its word line, or of an
                                    earlier reserved word line of its chunk,
                                    failed
======  ==========================  =============================================

Reads
  A sector below the chunk's WP is returned, from the buffer while its word
  line is unsafe and from NAND after. An offline chunk is still read below
  its WP. When a codeword of the entry stays uncorrectable, none of that
  codeword's data reaches the host.

Writes
  Entries to one chunk must form runs: consecutive entries with consecutive
  sectors of one chunk. A run must start at the chunk's reservation pointer
  (RP, the sector after the last accepted write, counting writes still in
  flight) and its length must be a multiple of 12. A run is checked as a
  whole when its first entry is checked, and every entry of the run takes
  that verdict, so a run is never split by a state change of its chunk or
  die. Every entry of a run that breaks a rule fails with Write Next Unit. A
  write entry succeeds when its word line has been programmed with pass
  status. WP then covers it.

Resets
  A reset sets the chunk's reset-pending mark and queues an erase. While the
  mark is set, reads of the chunk report Unwritten and writes fail with Write
  Next Unit. When the erase passes the chunk is free with WP = 0 and its wear
  index grows by one. A reset of a free chunk erases it again.

Copies
  A copy has NLB + 1 source entries and as many destination entries. The
  4 KiB of source ``i`` is written to destination ``i``. Each source is
  checked as a read and fails with the status a read of it would get. Each
  destination is checked as a write, so the destination list must form runs
  that start at RP and cover whole word lines. Entries are checked in index
  order, source ``i`` just before destination ``i``. A source and its
  destination may lie in one chunk. Sources between the safe pointer and WP
  are copied inside the buffer and the others are read from NAND, with the
  retry ladder of a host read. The data written is the corrected data, and
  no data crosses the host port, so the PRPs are ignored.

  A destination word line is programmed only when every one of its 12 sources
  has been read without error. When a source fails, its destination word line
  and every later reserved word line of that chunk are dropped, exactly as
  after a host transfer error of a write, with a failed copy source as the
  cause. The chunk's state and WP are unchanged.

  Bit ``i`` of the bitmap covers source ``i`` and destination ``i`` together.
  Entry ``i`` succeeds when the word line of destination ``i`` has been
  programmed with pass status. Otherwise it reports the first of these that
  applies:

  1. Destination ``i`` failed its check: that status. Source ``i`` is then
     not read.
  2. Source ``i`` failed its check: that status.
  3. A codeword of source ``i`` stayed uncorrectable after the last retry or
     read erased, or its die timed out: Unrecovered Read Error.
  4. The word line of destination ``i`` failed to program: Write Fault, and
     the chunk goes offline as for a write.
  5. The word line of destination ``i`` was dropped: Copy Source Failed when
     a copy source caused the drop, Write Fault after a program failure of an
     earlier word line, Data Transfer Error after a host transfer error of an
     earlier write, and Aborted, SQ Deletion when CC.EN was cleared. A drop
     for a copy source reports Aborted, SQ Deletion too once CC.EN has been
     cleared, because the sources that were not yet checked then fail with
     that status.

  A write entry whose word line is dropped because of an earlier copy's
  source failure also reports Copy Source Failed.

The chunk states move as follows: free to open when its first word line
passes, open to closed when WP reaches 768, any state to free when an erase
passes, and to offline on a factory marker, a program or erase failure, or a
timeout of its die (see `Failures`_).

Check rate
~~~~~~~~~~

Past admission the check takes one entry a cycle, whatever parallel units and
chunks the entries name, so entries of one unit never wait for each other. At
the ports this shows in commands whose entries all fail their check. Counted
from the last beat of its LBA list and PRP list reads to the write of its
completion entry, a vector read of 64 entries of one unit that all report
Unwritten takes at most 40 cycles longer than one of 32 such entries. The 32
extra entries take 32 cycles, and 8 cycles allow for variation in posting the
completion (``make test-top_rates``).

Host data rate
~~~~~~~~~~~~~~

The data of a vector write is read from host memory through its PRPs. When
PRP2 points to a PRP list, the controller reads the list from host memory and
then reads each page that an entry names. It keeps up to 32 data reads of 256
bytes outstanding, 8 KiB in all, which covers one microsecond (575 cycles) of
host read latency at the rate of a PCIe Gen4 x4 link, 7.9 GB/s or 13.7 bytes a
cycle.

We hold the design to two figures, measured with no backpressure on a write of
60 entries whose data lies in PRP1 and the pages of a PRP list, from the first
data beat to the last:

- With every read answered 40 cycles after its address, the read data bus
  sets the rate. The data must move at 15.06 bytes a cycle or more, which is
  16 bytes a cycle with one idle cycle allowed between two 256-byte bursts.
- With the last beat of every read 575 cycles after its address, the 32 reads
  in flight must carry the data at 13.7 bytes a cycle or more.

Both are measured by ``make test-top_host_rates``.

Requests that meet
~~~~~~~~~~~~~~~~~~

Commands are checked entry by entry in the order they were fetched, across all
queues, with one exception: a read, a reset or a command that fails as a whole
may be checked ahead of an older write or copy that is still waiting at
admission for buffer slots. Writes and copies are checked in fetch order among
themselves. The order between queues is the arbitration's. Entries of one
parallel unit reach the die in check order.

- A read and a write of the same sector: the read is checked against WP. A
  read checked before the word line's program passed reports Unwritten.
- Two writes to one chunk: the first checked reserves at RP and the second
  must start at the new RP.
- A read and a reset of one chunk: reads checked before the reset return the
  old data, because the erase waits for them. Reads checked after it report
  Unwritten until the reset completes, and Unwritten after, since the chunk is
  then free.
- A program failure with reads of the same chunk in flight: a read checked
  before the failure returns data when its sector is below the final WP, and
  Unwritten otherwise.
- A copy source and a write of its sector: the source is checked against WP
  as a read is. A source checked before its word line's program passed fails
  with Unwritten.
- A copy source and a reset of its chunk: as a read and a reset. A source
  checked before the reset is copied with its old data.
- A copy source that becomes safe, or whose chunk's window is released, while
  it is being copied from the buffer: the buffered data is copied. The slot
  is not reused before the copy has read it.
- A copy and a write to one destination chunk: as two writes.
- A write to a chunk whose copy destination is dropped after a source
  failure: a run reserved before the drop was known is dropped with Copy
  Source Failed, and a later run meets the rules of a chunk after a dropped
  word line. Which of the two happens is free, so the host must wait for the
  copy's completion before it writes that chunk again.
- A doorbell write racing the fetch: the fetcher uses the newest tail it has
  seen. A doorbell naming entries already fetched changes nothing.
- Completion queue entries of one queue are posted in the order the commands
  completed, which is free between commands.

Aborted commands
~~~~~~~~~~~~~~~~

An Abort names a command by SQID and CID. It can stop an I/O command only
while that command waits at admission, which holds from the moment the
command takes a tag after its fetch until it is admitted with its op credits
and, for a write or a copy, its buffer slots. A command that fails as a whole
also waits at admission until it leaves with its failure status.

- A command found waiting at admission is aborted. It completes with Command
  Abort Requested (0x007) on every entry, with bits 0 to NLB set in the
  bitmap, whatever status it would have had. None of its entries is checked,
  so nothing of it reaches the media and no data moves to or from the host.
  Its PRP list and LBA list may still be read from host memory.
- The Abort reports the command as not aborted when no command with that
  SQID and CID holds a tag and waits at admission: SQID 0 or above
  NUM_IO_QUEUES, an unknown CID, a command already admitted, and a command
  fetched but not yet given a tag. Such a command completes as it would have
  without the Abort.
- A command admitted in the same cycle as the Abort looks it up is not
  aborted. The Abort's answer always agrees with the command's completion:
  the command completes with 0x007 exactly when the Abort reports it aborted.
- When two commands of one SQ that hold tags share a CID, every one of them
  still waiting at admission is aborted.
- The order of the Abort's completion and the aborted command's completion is
  free.

Admin commands run one at a time, and a Delete I/O SQ completes only after
every command of its queue has completed, so an Abort never meets the
deletion of its queue. A command that an Abort has reported aborted
completes with 0x007 even when CC.EN is cleared before its completion is
posted. A command that an Abort reaches after CC.EN was cleared, and that
still waits at admission, is aborted too, with status 0x007.

Host transfer errors
~~~~~~~~~~~~~~~~~~~~

SLVERR or DECERR on an LBA list read fails every entry of the command with
Data Transfer Error. On a PRP list read it fails every entry that would move
data with Data Transfer Error, while entries that failed their check keep
that status. On a data read for a write command, the
entries whose data did not arrive fail with Data Transfer Error, and their
word lines and every later reserved word line of that chunk are not
programmed. An error on a data write for a read command may leave the
command's later entries unsent, and every entry whose data did not fully
reach the host fails with Data Transfer Error. Every command still gets
exactly one completion.

An error on a submission entry fetch or a completion entry write sets
CSTS.CFS. The entries of one grant are read as one transfer of up to 256
bytes, which reaches the port as two bursts when it crosses a 256-byte address
boundary. SLVERR or DECERR on any beat of that transfer drops every entry it
carries, whichever of the two bursts the beat belongs to. A dropped entry is
never taken as a command. It has no effect and gets no completion, although
the SQ head counts it as read. An entry counts as fetched once every beat of
its transfer has arrived without an error, and the entries of other transfers,
of the same queue too, are not affected.

Failures
--------

Every failure is reported per entry in the completion bitmap. No sector is
remapped, and no sector acknowledged as written is lost while its chunk is
not reset.

Program failure
  The word line whose program ends with FAIL set fails with Write Fault on
  each of its entries. The chunk goes offline and WP stays after the last word
  line that passed. Every sector below WP stays readable, from the buffer
  while its word line is unsafe and from NAND after. Word lines of the chunk
  reserved after the failed one are dropped (see below).

Erase failure
  The reset entry fails with Write Fault and the chunk goes offline, with its
  reset-pending mark cleared.

Reset behind a program failure
  A reset checked while a program of its chunk was still queued or on the
  die is not sent to the die when that program fails. The reset entry fails
  with Invalid Reset, the chunk stays offline and keeps its buffer window
  until a later reset of the offline chunk releases it.

Reset of an offline chunk
  The reset fails with Invalid Reset and the chunk gives up its buffer
  window, so its unsafe sectors are read from NAND from then on. The window
  can be given at once to a new chunk of the same parallel unit. Word lines
  of the offline chunk that were reserved before its failure and have not
  ended still end with Write Fault, as on any failed chunk. Their data never
  reaches the new chunk, and the new chunk's programs start on the die only
  after them.

Read retry
  A codeword that does not decode is read again at each of the RETRY_LEVELS
  offsets in turn. Each retry sets the read offset with Set Features before
  the page read and sets it back to 0 after the transfer. A codeword still
  uncorrectable after the last level fails its entry with Unrecovered Read
  Error and none of its data reaches the host. Codewords that decoded on an
  earlier pass are not flagged by a later pass.

Dropped word lines
  A word line is dropped, and never programmed, when its own host data did
  not arrive, or when an earlier word line of its chunk failed and it was
  reserved before that failure was known. Each dropped word line carries the
  cause of the lowest failed word line of its chunk at or below it (its own
  transfer error counts), and every one of its entries reports the status of
  that cause:

  ====================================  ======================================
  Cause                                 Status of the dropped entries
  ====================================  ======================================
  program failure or program timeout    Write Fault (0x280)
  host transfer error                   Data Transfer Error (0x004)
  failed copy source                    the status that vector copy gives a
                                        destination whose source failed
  ====================================  ======================================

  A word line with no failure cause that is dropped because CC.EN was
  cleared reports Aborted, SQ Deletion. A program is dropped only after the
  transfer of its host data has ended, so a dropped entry never completes
  while its data is still moving.

Reservation pointer after a drop
  Once the first word line of a chunk is dropped, the chunk drains. Every
  write or copy destination checked to a draining chunk fails with Write
  Next Unit. The chunk drains until every word line reserved before the drop
  has ended, programmed, failed or dropped, and ends a few cycles after the
  last of them, once the die queues have let go of the chunk's failed word
  line. A write checked before then still fails with Write Next Unit. RP
  then equals WP, and the next write must start at WP. RP never moves back over a word line reserved
  after the drop, because no word line is reserved while the chunk drains.
  A write to a chunk that is offline and draining fails with Offline Chunk.
  A free chunk whose only reserved word lines were all dropped stays free
  and gives its buffer window back.

Busy timeout
  A die that stays busy after any operation (page read, program, erase or
  the Set Features of a retry) for longer than the TIMEOUT register of the
  operation's kind (TIMEOUT_READ for a Set Features) goes offline. The operation that timed out
  ends as follows:

  - a read reports Unrecovered Read Error on every entry whose data had not
    fully reached the host (data already transferred from the die before the
    timeout is decoded and delivered normally, so a retry read that times out
    while its read offset is set back still delivers what it read);
  - a program fails with Write Fault, as a program failure;
  - an erase fails with Write Fault, as an erase failure.

  Every chunk of the die that is open, or free with word lines reserved,
  goes offline. Every operation already queued for the die ends without a
  NAND cycle: reads with Unrecovered Read Error, programs with Write Fault
  (each once its host data transfer has ended), and erases with Write Fault,
  taking their chunks offline. Entries checked after the timeout fail at
  once, unless they are reads served from the buffer:

  ==================  =======================================================
  Entry               Outcome on an offline die
  ==================  =======================================================
  read                served from the buffer when its word line is unsafe,
                      otherwise Unrecovered Read Error; at or above WP
                      Unwritten
  write, copy dest.   Offline Chunk
  reset               Invalid Reset; a chunk holding a buffer window gives it
                      up, so its unsafe sectors read as Unrecovered Read Error
                      from then on
  ==================  =======================================================

  The unsafe sectors of the chunks taken offline stay readable from the
  buffer until each chunk's reset releases its window. Closed chunks and free
  chunks without reservations keep their state in the chunk information log
  until ``rst_n``. The die is then retired for good: its timeout is kept in
  the offline records of the other dies, and after every later ``rst_n``
  each of its chunks reads offline (see `Offline record`_).
  Other dies are not affected. An entry checked while the timeout is being
  handled (within a few hundred cycles of the die's last status poll) may end
  either as a queued operation or as an entry checked after the timeout.

Chunk notifications
~~~~~~~~~~~~~~~~~~~

A chunk that goes offline without a host request gets one entry in the
chunk notification log (LID 0xD0). An entry is made only when the chunk
table changes the chunk from free, open or closed to offline, so a chunk
that is already offline never gets a second entry. Since an offline chunk
stays offline until ``rst_n``, every chunk has at most one entry between two
``rst_n``. Every entry reports state 0x08 (offline) and one of these causes:

=====  ===============  ========================================================
Cause  Name             Chunks that get an entry
=====  ===============  ========================================================
1      program failure  the chunk of a program (write, copy destination or
                        shutdown padding) that ends with FAIL set
2      erase failure    the chunk of a reset whose erase ends with FAIL set
3      busy timeout     every chunk of a die that goes offline from the die's
                        busy timeout on, outside the rebuild, as listed below
4      rebuild          every chunk that the rebuild after ``rst_n`` leaves
                        offline, except the two record chunks and
                        chunks with a factory marker found by a probe
=====  ===============  ========================================================

A busy timeout makes cause 3 entries for the following chunks of its die:

- every open chunk, whether the rebuild found it open or a write opened it
  since ``rst_n``;
- every free chunk with word lines reserved;
- the chunk of the program or erase that timed out, and of every queued
  program or erase that ends with Write Fault because of the timeout.

From the timeout on, every chunk of the die that goes offline gets cause 3,
whatever the kind of its failed operation. A program or erase of the die
that failed a few cycles before the timeout may also report cause 3. The
chunk information log reports every open chunk of the die offline from the
timeout on. Its entry can follow later, because the chunks of the die are
visited at most one every two cycles, so the entries of one timeout can
take a few thousand cycles. A chunk that has a reset pending at the timeout
gets its entry when its erase fails or is dropped.

The rebuild makes cause 4 entries for the chunks whose bit is set in their
die's offline record, for every chunk of a retired die apart from its two
record chunks (factory bad blocks included, because they are not probed),
and, when a die times out during the rebuild, for each of its chunks whose
probes had not finished. A chunk that a busy timeout took offline before
``rst_n`` therefore reads offline after it with a cause 4 entry, whether or
not its die answers again. A word line that does not
decode leaves its chunk closed or open, so it makes no entry. Every rebuild
entry is made before CSTS.RDY rises. When a die times out during the
rebuild, the chunks of it that the rebuild had already found open get cause
3 entries once the rebuild has ended, so these can follow CSTS.RDY.

Entries are made in the order the chunk table takes the chunks offline.
The order among the entries of one busy timeout, among those of the
rebuild, and between the two chunks of a failed two-plane operation is
free, and entries of different dies may interleave. An entry of a program
or erase failure is made a few cycles after the operation ends. It may
follow the completion of the command by a few cycles, so a test reads the
log after the completion and some idle cycles.

NAND cycles
-----------

A latch cycle is a cycle with ``nand_we_n`` low. With ``nand_cle`` high it
carries a command byte on ``nand_dq_o[7:0]``, with ``nand_ale`` high an address
byte, and with both low two data bytes, ``nand_dq_o[7:0]`` first. A read cycle
is a cycle with ``nand_re_n`` low. The die answers each read cycle with at
most one word in the next cycle, with ``nand_dqs_i`` high and the first byte on
``nand_dq_i[7:0]``. A die may skip answering to pace its output, and the
controller then asks again. The controller never asks for more words than it
wants: with ``r`` words received and a read cycle in the previous cycle, it
raises ``nand_re_n`` low only while ``r + 1`` is below the words it wants.

Exactly one ``nand_ce_n`` is low during any latch or read cycle. A die ignores
cycles while its chip enable is high.

Addresses
  A column takes two cycles (low, high) and a row three (low, middle, high).
  The row is ``{block[8:0], plane, page[7:0]}`` in bits [17:0]. Page ``p`` of
  word line ``w`` is page ``3w + p`` (lower, middle, upper).

Page layout
  Sector ``s`` sits at column ``4376*s`` and its codeword ``k`` at
  ``4376*s + 1094*k``, 1,024 data bytes then 70 parity bytes. Columns 17,504
  and 17,505 hold the programmed mark, written 0x00 0x00 with every page the
  controller programs. Columns 17,506 and 17,507 hold the padding mark,
  written 0x00 0x00 on the pages of a padding word line and 0xFF 0xFF on
  every other page. Either mark reads set when its 16 bits hold at least 8
  zero bits. Columns 18,430 and 18,431 of page 0 of each block and plane
  hold the factory bad-block marker: 0xFF 0xFF is good. The controller never
  writes columns 17,508 and above.

Partial data input
  80h fills the die's page register with 0xFF, so every column that a page's
  data input does not latch is programmed at its erased value. 85h (Change
  Write Column) moves the column of the data input forward. A record page
  uses this to latch only its first codeword and the marks (see
  `Offline record`_). Every other page latches all 8,754 words. The
  controller sends 85h only inside a record page's data input, and never to
  a column it has already latched.

The sequences are as follows.

=================  ==========================================================
Operation          Cycles
=================  ==========================================================
Read page          00h, column (2), row (3), 30h; busy for tR
Change column      06h, column (2), row (3), E0h, then read cycles from that
                   column onward
Program            for each page ``p`` of the word line: 80h, column 0 (2),
                   row of page ``3w + p`` (3), 8,754 data latch cycles for
                   columns 0 to 17,507, then 1Ah for the lower and middle
                   pages (no busy) or 10h for the upper page (busy for tPROG)
Record program     as Program, but each page's data input is 547 data latch
                   cycles for columns 0 to 1,093, then 85h, column 17,504 (2)
                   and 2 data latch cycles for columns 17,504 to 17,507
Erase              60h, row of page 0 (3), D0h; busy for tBERS
Status             78h, row (3), one read cycle; the answer's byte is the
                   status
Set Features       EFh, 89h (read offset), two data latch cycles carrying
                   P1 = offset and P2 = P3 = P4 = 0; busy briefly
=================  ==========================================================

The status byte has RDY in bit 6, ARDY in bit 5, FAIL of the last program or
erase in bit 0, and the per-plane fail flags in bits 2 (plane 0) and 3 (plane
1). Only status commands are sent to a busy die. The controller polls a busy
die first after the operation's POLL_DELAY and then every POLL_INTERVAL,
between data bursts. After ``rst_n`` it polls every die until ready before
giving it work, and then sets its read offset to 0 with Set Features, since
a die may still hold a retry offset from before the reset. The poll and the
Set Features are timed with the limit of the first operation given to the
die.

A page read transfers only the wanted sectors, 4,376 bytes each, starting at
the first wanted sector's column. One page read serves a run of entries of
one command that are read from NAND and name consecutive sectors of one page
in increasing order, entry ``i + 1`` naming the sector after that of entry
``i``. Copy sources form runs by the same rule. A run ends early when an
entry of another command is checked between two of its entries, and a retry
reads the page again. Without retries, a read or copy whose entries name
whole pages in order therefore reads each page exactly once. The read offset set by Set Features applies
to later reads of that die until it is set again; 0 is the nominal level.

Two-plane operations
~~~~~~~~~~~~~~~~~~~~

Programs and erases of the two planes of one block go to the die together
when the controller finds them ready at the same time. Reads are never paired,
because single-plane reads already keep the data bus busy. A pair always
names chunks ``2b`` and ``2b+1`` of one parallel unit, so the rows of its two
planes differ only in the plane bit, and plane 0 always goes first on the bus.

=================  ==========================================================
Operation          Cycles
=================  ==========================================================
Two-plane program  for each page ``p`` of the word line: 80h, column 0 (2),
                   plane 0 row of page ``3w + p`` (3), 8,754 data latch
                   cycles for columns 0 to 17,507, 11h (no busy); then 80h,
                   column 0 (2), plane 1 row of the same page (3), 8,754 data
                   latch cycles for columns 0 to 17,507, and 1Ah for the
                   lower and middle pages (no busy) or 10h for the upper page
                   (busy for tPROG, both planes)
Two-plane erase    60h, plane 0 row of page 0 (3); then 60h, plane 1 row of
                   page 0 (3), D0h; busy for tBERS, both planes
=================  ==========================================================

A program pair therefore takes six page sequences in the order lower plane 0,
lower plane 1, middle plane 0, middle plane 1, upper plane 0, upper plane 1,
each with its own 80h. Cycles to other dies of the channel may come between
these sequences, and between the two halves of a two-plane erase. No cycle
goes to the pair's die between them, status polls included, so a die sees
11h, or 60h and a row without D0h, always followed by the other plane's part.
The die programs or erases both planes at the final 10h or D0h. A die that
gets any other command before the other plane's part (a status poll after
``rst_n``, for example) drops the unfinished sequence, so neither plane is
programmed or erased and the word line stays erased on both.

The controller polls a pair with one Read Status Enhanced carrying the plane
0 row, after POLL_DELAY_PROG or POLL_DELAY_ERASE and then every
POLL_INTERVAL, exactly as a single op. Once RDY is set, the op of plane 0
fails when status bit 2 is set and the op of plane 1 when bit 3 is set. When
bit 0 is set with neither plane bit, both ops fail. A pair that stays busy
past the kind's timeout times out both ops, and the die goes offline.

Each op of a pair then ends on its own, as if it had gone alone:

- A program that fails takes only its own chunk offline under the program
  failure rules. The other plane's word line passes, its WP moves and its
  sectors succeed.
- An erase that fails takes only its own chunk offline under the erase
  failure rules. The other chunk becomes free.
- Clearing CC.EN lets a pair already on the die finish, both ops updating
  their chunks.

A pair is counted in PAIRED_PROGRAMS or PAIRED_ERASES when its final
confirm (the 10h of the upper page, or the D0h) goes to the die, and the
register shows it within 8 cycles. A pair that ends without that confirm is
not counted. This is the case for a pair taken by an offline die, which
times out without a bus cycle, and for a pair whose die times out on the
status poll before it.

Pairing rule
~~~~~~~~~~~~

The programs and erases of one die leave in check order. A pair is formed
from the oldest of them that has not left (the head) and the one checked
directly after it for the same die, and only when all of the following hold
at the moment the head would go:

- Both are programs or both are erases, of chunks ``2b`` and ``2b+1`` of the
  die, and two programs are of the same word line.
- The head is ready to go. A program is ready when every sector of its word
  line is in the buffer with no failed fill, no earlier word line of its
  chunk has failed, and the die's previous program has reported its status.
  An erase is ready when every read of the die checked before it has
  finished and the die's previous program has reported its status.
- The second op is ready under the same rules. A second erase is ready only
  when no read of the die is outstanding at all.
- For two erases, no earlier word line of either chunk has failed. An erase
  of such a chunk always goes alone.
- Neither is a record write or a padding program, which always go alone.

Otherwise the head goes alone, and the second op becomes the head. A head
never waits for a partner, so a pair never passes an older op of either
plane. Reads go ahead of a pair exactly as ahead of a single program or
erase, and the pair counts as one op against READ_GUARD. A program whose
fill failed, or whose word line lies above a failed one, is never paired and
ends alone without reaching the die.

Bus busy count
  A channel's data bus is busy in every cycle from the first to the last word
  of a data burst, pacing gaps included. A data burst is the data latch
  cycles of one page program or the words of one read transfer. Command,
  address and status cycles do not count. CHAN_BUSY counts these cycles.
  The 85h of a record page ends one burst, and its two mark words form a
  second.

BCH code
--------

Each codeword is protected by a BCH code over GF(2^14) with t = 40, the
generator being the product of the minimal polynomials of alpha^1 to
alpha^79, of degree 560. The field polynomial is
x^14 + x^7 + x^5 + x^3 + 1. The code is systematic: the parity is
``m(x) * x^560 mod g(x)``. Data byte 0 bit 7 is the coefficient of x^8751 and
parity byte 69 bit 0 that of x^0. A codeword with more errors than the code
corrects is reported as uncorrectable, and its data never reaches the host.
Before decoding, a raw codeword with at most ERASED_LIMIT zero bits is flagged
as erased.

There are ceil(NUM_CHANNELS / 4) decoders, and each passes at least 7 bytes
of corrected data a cycle. The host port takes decoded data at that rate from
every decoder at once. A read stream that keeps every channel's bus busy at
two bytes a clock, with no backpressure on host writes, therefore moves at
least 7 x ceil(NUM_CHANNELS / 4) bytes of read data a cycle to the host, 14
in the default build (``make test-top_rates``).

Chunk table rebuild
-------------------

At the first enable after ``rst_n`` every chunk of every die is probed. On
each die the two record chunks are probed first. The other chunks of any
die are started only once the records of every die have been read, because
the record of one die can retire another.

1. Page 0 of the chunk's block is read, then the marker word and the
   programmed mark. A set marker makes the chunk offline. Otherwise an erased
   mark makes it free with WP = 0.
2. Otherwise a binary search over word lines 1 to 63 reads the programmed
   mark of each probed word line's lower page and finds the first erased word
   line ``w``. WP is ``12w``, or 768 when none is erased.
3. The padding mark of the lower page of the last programmed word line is
   read, then that of the one below it while each reads set, for at most
   three word lines. The padding word lines found are excluded from WP, and
   the chunk is then closed.
4. Otherwise the chunk is closed when WP is 768. Below that, the first
   codeword of the last programmed word line's lower page is decoded, and the
   chunk is closed when it does not decode and open otherwise.

A chunk whose bit is set in its die's record is made offline at once, without
probes, with WP = 0. A chunk started after its die was retired, by a record
mask or by a timeout earlier in the rebuild, is made offline at once, without
probes, with WP = 768 whatever its record bit, unless it is one of the two
record chunks. A word line that does not decode counts as programmed, so its
sectors read back flagged and no data behind it is hidden, and the chunk can
still be reset. A die that times out during the rebuild goes offline (see
`Failures`_), its remaining probes end at once, and every chunk of it whose
probes had not finished, apart from the two record chunks, is reported
offline with WP = 768, because its state is unknown. Every read of such a
chunk fails with Unrecovered Read Error. Which chunks of the die had
finished their probes at the timeout is free. The rebuild still ends. Wear
indexes restart at zero, because they are not kept on the media.

The record chunks take steps 1 and 2 only, and their last programmed word
line is then decoded whether or not the block is full. When that codeword
does not decode, the word line below it is decoded instead, because only the
last record program can have been cut short. The record chunks always end
offline with WP = 0.

Offline record
--------------

A chunk taken offline at run time stays offline after ``rst_n`` because its
die keeps a record of it in its last block (511 by default). The record of
a die is a bitmap of 1,024 bits, one for each chunk number, whatever
CHUNKS_PER_PU is. Bits past the last chunk are zero. A chunk's bit is set when the chunk goes offline from any other
state by a program failure, an erase failure or a busy timeout of its die.
Factory bad blocks are not recorded, because their marker already makes them
offline.

A die that has timed out can't keep its own record, so every record also
carries a mask of the retired dies, and no record op is sent to a retired
die. A die is retired from its busy timeout on, at any time including the
rebuild, and from the rebuild on when its bit is set in the mask of any
valid record copy of any die. The rebuild ORs the masks of all valid copies
that it reads. A retired die stays retired through every later ``rst_n``,
because each record write carries the whole mask. The controller has no
command that returns a retired die to service.

After ``rst_n`` the host sees a retired die as follows:

- every chunk of it apart from the two record chunks reads offline with
  WP = 768 in the chunk information log, and gets a cause 4 entry in the
  chunk notification log;
- writes to it fail with Offline Chunk and resets with Invalid Reset;
- reads below WP are still sent to the die. A die that answers returns what
  it holds, with erased sectors and codewords that do not decode failing
  with Unrecovered Read Error. A die that stays busy times out the read
  and goes offline, as in `Failures`_.

Every record write programs the next erased word line of the die's current
record block with the whole bitmap. Each of the three pages of the word line
holds one copy, in codeword 0 of sector 0 with its BCH parity, and the
programmed mark. The data input of a record page latches only these (see
`NAND cycles`_), so a record write takes 1,647 data latch cycles on the
bus and three codewords of the encoder.

=========================  ==============================================
Columns of each page       Content
=========================  ==============================================
0 to 1,093                 codeword 0 of sector 0. Data bytes 0 to 127:
                           the bitmap, chunk ``c`` in bit ``c % 8`` of
                           byte ``c / 8``. 128 to 131: 0x52, 0x45, 0x43,
                           0x44. 132: the generation. 136 to 151: the
                           retired die mask, parallel unit ``p`` in bit
                           ``p % 8`` of byte ``136 + p / 8``. Zero
                           elsewhere.
1,094 to 17,503            not latched, erased (0xFF)
17,504 and 17,505          programmed mark, 0x00 0x00
17,506 and 17,507          padding mark, 0xFF 0xFF (not set)
=========================  ==============================================

The generation grows by one with every record write, modulo 256. Generation
``a`` is newer than ``b`` when ``(a - b) mod 256`` lies between 1 and 127.
The rebuild reads only the marker word, the programmed marks and codeword 0
of the lower pages of a record block (see `Chunk table rebuild`_). The record
chunks are offline with WP = 0, so no host read or copy reaches the erased
codewords.

The rebuild decodes the first codeword of the last programmed word line of
each record block, or of the one below it (see `Chunk table rebuild`_). A
copy is valid when it decodes and holds the four bytes at 128 to 131. The
newest valid copy is the die's record and its block becomes the current
block. With no valid copy the record is empty and the
current block is that of plane 0, unless it has a factory marker. Record
writes continue at the first erased word line of the current block.

When the current block is full, the other block is erased and the record is
written at its word line 0, which makes it the current block. The old block
keeps the older record until it is next erased, so the record always
survives a reset that cuts the erase or the program short.

Record writes run one at a time on the whole device, each one after the
event that set its bit. Bits set while a write is waiting or running go
into the next write of their die. A die that times out gives every other
die that still takes record writes one record write, which carries the new
mask. The writer visits the dies with writes pending in turn, so a write
that a program or erase failure on a live die needs waits for at most one
write of every other live die, and never for a write to a retired die. The
following rules apply.

- The completion of a command whose program or erase failed does not wait
  for the record. A ``rst_n`` after that completion but before the record's
  program ends loses the bit, and the rebuild then finds the chunk by its
  probes alone.
- A record program that fails counts its block as full, so the same bitmap
  is written again at word line 0 of the other block after its erase.
- A record block whose erase fails, or that carries a factory marker, is not
  used again until the next ``rst_n``. With one usable block left, a full
  block is erased and written again from word line 0 in place. A ``rst_n``
  between that erase and the program then loses the whole record of the die.
- A die with no usable record block, or whose record op timed out or was
  dropped, takes no more record writes until the next ``rst_n``.
- A retired die takes no record op. A record op that had already left the
  writer when its die timed out ends at the die without a NAND cycle, or, if
  it is the op that timed the die out, at the die's busy limit.
- A ``rst_n`` before the record writes that carry a new mask have ended can
  lose the die's retirement, and its chunks then come back from their probes
  alone. A disable or a shutdown ends only after those writes, whether the
  timeout came before it started or while it runs, as on a padding program.
  With no other die taking record writes, the retirement is not kept.
- Record writes use op table entries and the encoder like host programs.
  The controller keeps 64 of the 1,024 op table entries for record and
  padding ops, so admission holds at most 960 op credits.
- A disable, an abrupt shutdown and a normal shutdown all wait for record
  writes to end before RDY falls or SHST reads 10.

Shutdown padding
----------------

A normal shutdown makes every acknowledged sector safe before SHST reads 10.
Once every fetched command has finished and the dies are idle, each chunk
that is open and has no reset pending, with WP = ``12w`` below 768, is
padded. Padding programs word lines ``w`` to ``min(w + 2, 63)`` in order,
each with zero data, valid BCH parity, the programmed mark and the padding
mark. The chunk is closed with its WP unchanged when its padding is queued.
A window it held is released once its last padding word line has passed, so
its sectors are read from NAND from then on.

Offline chunks, and the chunks of a die that timed out, are never padded,
because no program may go to a failed block or an offline die. Their unsafe sectors stay in the buffer while the controller stays
powered, but SHST = 10 does not make them safe on the media.

Padding programs use op table entries and the encoder like host programs,
and pass through the same die queues. A padding program that fails takes its
chunk offline, as a host program failure does, and its bit is recorded. The
remaining padding word lines of that chunk are not programmed, and its window
keeps the unsafe sectors readable. A padding program that times out retires
its die as any busy timeout does (see `Offline record`_). The die's other
padding programs then end without a NAND cycle, and every other die that
takes record writes gets one with the new mask. SHST reads 10 only after
every padding program and every record write has ended.

A chunk closed by padding reads back closed after ``rst_n`` with the same WP,
because the rebuild excludes padding word lines from WP. Reads below WP are
served as before. Writes fail with Write Next Unit, and the chunk must be
reset before it is written again.
