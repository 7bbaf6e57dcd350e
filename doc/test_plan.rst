Saltmarsh-OCSSD test plan
=========================

The testbench checks ``sm_top`` against one transaction-level model written
from the interface specification. Every completion, read payload, program,
erase and log page is compared with the model's prediction, and the die
models, host memory and DRAM models check every bus cycle they see. The
sm_bch and sm_wbuf units have testbenches of their own, since their failures
are hard to see from the top level. Expected values come from the model,
from galois for BCH, or from the specification's own figures.

We measure completeness in two ways: line and branch coverage of the RTL,
and the cover points listed below. ``make coverage`` fails when either is
short. The line and branch counts come from Verilator runs of the sm_bch and
sm_wbuf testbenches and of a set of top-level suites on the reduced build.
The cover points come from the runs of every suite.

Line and branch coverage
------------------------

The figures count the shipped RTL in ``rtl/`` and ``rtl/common/``. Verilator
puts one point on each arm of every ``if``, ``case`` and conditional
operator, and on the entry of each process. A line is hit when a point that
spans it is hit. Every arm is a branch, and a process entry is not.
Parameterized copies of a module and the several instances of ``sm_chan``
are merged, so a line is hit when any instance or build hits it.

Note that Verilator never counts an arm of a function that ends in
``return``. We saw this on a small function called once for each of 16
inputs, whose returning arms all read zero. Such arms are reported as missed
even when they run. In the RTL this holds 22 points of sm_admin (the event
and Identify page functions) and 24 in sm_chan_bus, sm_chunk_pad,
sm_chunk_record, sm_chunk_scan, sm_dma_copy, sm_dma_rd, sm_queue_arb and
sm_sched.

The functions of a package get points only in the sm_bch and sm_wbuf
testbenches, which compile the packages but never call most of their
functions. The top-level model gives them none. So 22 lines and 7 branches
of ``sm_chunk_pkg``, 19 lines of ``sm_dma_pkg`` and 3 lines of
``sm_vector_pkg`` are counted as missed in every run.

The target is 90% of the lines and 90% of the branches, in each unit and
overall. A unit is a top-level block with its submodules (``sm_dma`` with
``sm_dma_*``), and the wrappers of ``rtl/common/`` count as one unit.

The sm_bch and sm_wbuf testbenches run on the default build. The top-level
suites run on the reduced build, which has every unit of the default build
with 64 chunks a die, and share one Verilator model. That model does not
count sm_bch, whose decoders make up about half of it, so sm_bch is counted
by its own testbench only. The top-level suites that run under counting are
listed in ``COVERAGE_TOP_SUITES`` in ``dv/coverage.mk``. They were chosen
to fit the target's share of the CI time. A suite left out still counts for
the cover points.

Exclusions stand in ``dv/coverage_exclusions.txt``, one a line with its
reason. Only code that cannot be reached by design is excluded. The checkers
in ``rtl/checkers/`` are excluded because they are not synthesized, and the
generated BCH table package because it holds only constants. The macro
choice functions of the RAM wrappers run only at elaboration, so their
bodies are excluded too. An exclusion
that no longer matches any point fails the target, so the file cannot go
stale.

A shortfall that remains after tests were added is listed in
``dv/known_failures.txt`` with its reason, as ``coverage::unit.<unit>.lines``
or ``coverage::unit.<unit>.branches`` for a unit and ``coverage::lines`` or
``coverage::branches`` overall. A unit that no suite under counting reaches
is reported as ``coverage::unmeasured.<unit>``. A listed shortfall is
reported as a known issue and does not fail the target.

Cover points
------------

The cover points are cocotb-coverage points in ``dv/tb/coverage.py`` and,
for the BCH unit, in ``dv/bch/bch_env.py``, so they are sampled under
either simulator. Each is sampled only after the
scoreboard has accepted the event it describes, or, for the fault points,
when a die or memory model injects the fault. Every bin of every point below
must be hit. A missed point or bin fails the target unless it is listed in
``dv/known_failures.txt`` as ``coverage::<point>`` or
``coverage::<point>.<bin>``.

==============================  ================================================
Point                           Bins
==============================  ================================================
``top.io.opcode``               vector read, write, copy and chunk reset
``top.io.entries``              1, 2 to 11, 12, 13 to 23, 24, 25 to 63 and 64
                                entries
``top.io.opcode_x_entries``     each opcode with each entry count
``top.io.status``               each entry outcome of the specification
``top.io.opcode_x_status``      every status that each I/O command can return:
                                its entry outcomes, its command checks (Invalid
                                Field, Invalid Namespace, Data Transfer Error on
                                a list), Abort Requested and Aborted, SQ
                                Deletion, and Invalid Opcode for other opcodes
``top.admin.opcode``            each admin opcode that completes at once
``top.admin.opcode_x_status``   every status that each admin command can
                                return, including Invalid Opcode
``top.chunk.transition``        free to open, open to closed, open, closed and
                                free to offline, open and closed to free
``top.read.source``             a read served from the buffer and from NAND
``top.read.flagged``            one and several uncorrectable codewords in a
                                sector
``top.media.op_x_error``        read, Set Features, program and erase, single
                                and two-plane, on each fault that the die models
                                inject into them: fail status, more than 40 bit
                                errors and busy timeout
``top.host.read_error``         SLVERR and DECERR on host memory reads
``top.queue.event``             SQ full (tail written to head minus one), SQ
                                wrap, CQ full and CQ wrap with the phase flip
``top.reset.mid_traffic``       CC.EN cleared, normal shutdown, abrupt shutdown
                                and ``rst_n``, each with I/O commands
                                outstanding
``top.drop.cause``              a word line dropped after a program failure, a
                                program timeout, a host transfer error, a failed
                                copy source, and CC.EN cleared
``bch.decode.errors``           0, 1, 2 to 39, 40, 41, 42 to 59 and 60 bit errors
                                in a codeword at the decoder
``bch.decode.region``           errors in no part, the data, the parity, and both
``bch.decode.erased``           an erased codeword of all ones and one with zero
                                bits
``bch.stall``                   each stall of the BCH unit's testbench: decoder
                                input, source gap, DMA, recovery, encoder request
                                and output, buffer read and data
==============================  ================================================

The bins of the status points follow the entry outcome table and the admin
command rules of the interface specification. A free chunk never becomes
closed in one step, because a command writes at most 64 sectors, so that
transition has no bin. The fault points pair each kind of die operation only
with the faults that can happen to it.

Most bins are hit on the way by the functional suites. The ``top_cover`` suite
hits the ones that none of them needs:

- every status of every admin command, and an event request answered, refused
  and ended by a disable;
- each I/O opcode with each entry count, and the command checks of each
  opcode (namespace, list alignment, a list read that fails, an address out of
  range, an unknown opcode);
- a chunk written to closed and then reset;
- a program failure, a host transfer error and a failed copy source, each
  with a word line dropped behind it, and a copy onto a word line that fails
  to program;
- one and three uncorrectable codewords in a sector, and an SQ and a CQ of
  four entries filled to the last;
- a read, a write, a reset and a copy aborted, caught by the deletion of their
  SQ, and caught by CC.EN cleared, while their LBA lists are held back by the
  host;
- a two-plane program and a two-plane erase that never end, which take their
  dies offline and drop the word line queued behind the program.

Whether a command waiting for its LBA list still waits at admission is left
to the design, so the Abort test accepts either answer as long as the Abort
and the command's completion agree.

Weighted round robin
--------------------

Four tests hold the weighted round robin to the interface specification's
rule of weight + 1 commands a round for each class, counted in SQE entries
fetched.

========================================  ==========  ===================================
Test                                      Suite       Queues and Arbitration feature
========================================  ==========  ===================================
``WeightedRoundRobinClassCredit``         top_queues  SQ 1 and 4 high, SQ 2 medium, SQ 3
                                                      low, HPW 5, MPW 2, LPW 0, AB 0
``WeightedRoundRobinBurstCredit``         top_min     SQ 1 high, SQ 2 low, HPW 7, LPW 1,
                                                      AB 2
``WeightedRoundRobinAfterDisable``        top_min     SQ 1 high, SQ 2 low, the default
                                                      0 after a disable from HPW 200
``WeightedRoundRobinDisableUnderFetch``   top_min     as above, the disable from HPW 200
                                                      and AB 2 with SQE reads in flight
========================================  ==========  ===================================

The host holds ARREADY low while the commands are placed and every doorbell
is rung, so that all classes have work when the first SQE read is accepted.
Each command is a one-entry read of an unwritten sector and must complete
once with Unwritten. The SQE reads are taken in the order the host accepts
them. A round serves the high, medium and low classes in that order, so a
read from a class ahead of the one before it starts a new round. We skip the
first round, which may have been granted before the last doorbell, and check
every later round that ends with work left in every class:

- each class has exactly weight + 1 entries in the round;
- no read carries more than min(4, 2^AB) entries;
- in a class with several queues, each run of as many grants as it has queues
  takes every queue once.

The after-disable test checks that no credit outlives a controller reset. It
sets HPW 200 and lets two reads of SQ 1 open a high round, then clears CC.EN,
enables again with CC.AMS = 001 and reads Arbitration back as 0. The queues
are created anew, and 12 reads are placed in each. With every weight 0 a
round holds one high and one low entry, so beside the later rounds we check
the first one, whose two entries must come from SQ 1 and then SQ 2. The
doorbell of SQ 1 is rung first, so this also assumes that the second grant
is picked after the doorbell of SQ 2, which comes a few cycles later while
the first read is still held.

The under-fetch test clears CC.EN in the middle of a high round instead. It
sets HPW 200 and AB 2, places 48 reads in each queue and answers SQE reads
1,500 cycles late, so bursts of four from SQ 1 are still unanswered when
CC.EN is cleared. The clear comes once three reads have been answered and at
least one is outstanding, and ARREADY is held low from just before the clear
until 200 cycles after it, so that grants wait at the read address channel
as well. We check that every command whose SQE read was answered before the
clear gets exactly one completion, with Unwritten or status 0x008, that a
command whose entry was never read gets none, and that at least one SQE read
was outstanding at the clear. The enable, the read back of Arbitration and
the rounds then follow the after-disable test, and the first three entries
fetched must come from SQ 1, SQ 2 and SQ 1.

The class credit test needs five such rounds and the other three need four,
and each fails with fewer.

Port handshakes
---------------

Six tests hold the top-level ports to the interface specification on the
flows whose units register their port handshakes: SQE fetch into command
delivery and admission, the fatal status, MSI-X message requests, op ids from
the scheduler, and the decoder and encoder streams of every channel. A change
of latency within the specification's bounds passes them. A transfer that is
lost, doubled or handed to the wrong command, queue, vector, page or die
fails them.

=================================  =========  ===========================================
Test                               Suite      Stimulus and checks
=================================  =========  ===========================================
``SqeStreamsBehindFullAdmission``  top_ports  Every die holds its first erase while 15
                                              resets of 64 chunks take the 960 op
                                              credits, then each of the 16 queues sends
                                              10 reads of unwritten sectors, a doorbell
                                              each, with four SQEs a grant (Arbitration
                                              Burst 2) and SQE and list reads answered
                                              out of order. While the erases are held no
                                              command completes and at most 128 I/O
                                              commands are fetched and not completed.
                                              Then every command completes once with its
                                              CID, status and bitmap (neighbours differ in
                                              entry count), and every reset entry erases
                                              its chunk exactly once.
``BackToBackOpIds``                top_ports  Two rounds of reads and resets on four
                                              queues whose entries each make an op of
                                              their own, on every unit, with single-entry
                                              reads and a read of four entries in one
                                              page between them. Every sector's data,
                                              exactly one page read for each run of a
                                              command in one page, every die's reads in
                                              check order, and one erase a reset entry.
``DecodeAndEncodeOnEveryChannel``  top_ports  One word line written for each channel
                                              while a read of two sectors on every unit
                                              decodes, with up to 40 bit errors on most
                                              codewords and 41 to 60 on four, paced
                                              channel reads and DRAM and host
                                              backpressure. Every programmed byte and
                                              parity byte against the testbench encoder,
                                              every byte read, and no data of a flagged
                                              codeword at the host.
``MsixUnderHeldHostWrites``        top_ports  Two rounds of 12 completions on each of 16
                                              queues, each on its own vector, with CQE and
                                              MSI-X write responses held and the write
                                              address channel held in stretches. Odd
                                              vectors have coalescing disabled and even
                                              ones a threshold of 4. Exactly 12 or 3
                                              messages a vector a round, each after the
                                              acknowledgements that owe it.
``SqeReadErrorUnderLoad``          top_ports  SLVERR on one SQE read while admission is
                                              full as in the first test and the SQE
                                              reads of every queue, four SQEs a grant,
                                              are answered late and out of order, then
                                              CC.EN cleared.
``CqeWriteErrorUnderLoad``         top_ports  SLVERR on one CQE write while the CQE writes
                                              of eight other queues wait for their
                                              responses, then CC.EN cleared.
=================================  =========  ===========================================

Every I/O CQE of these tests also has its SQ head checked. It must count the
command's own entry, and no entry whose SQE read the host had not accepted
when the CQE was written.

A failed SQE read or CQE write sets CSTS.CFS, with no bound given, so the
two error tests give CFS 20,000 cycles from the failed response and then
clear CC.EN, after which the disable rules decide:

- every command whose SQE read was answered before the clear completes
  exactly once, with its own outcome or status 0x008;
- the command whose SQE beats failed, and every command whose SQE was never
  read, has no completion, while the other SQEs of the failed transfer may
  complete or not;
- every reset entry that succeeds has erased its chunk, and no other one has.

The specification drops every entry of a grant's SQE transfer when any beat
of it fails, and such a transfer reaches the host port as two bursts when it
crosses a 256-byte boundary. The test cannot see grants, so it takes a burst
as part of the failed transfer when it lies beside the failed burst in the
same queue, across a 256-byte boundary, with at most 256 bytes in the two
and their addresses accepted at most four cycles apart. The first version of
the test took the two bursts apart and failed on the present design: SQ 9's
slot 4 came back intact before the failed read of slots 1 to 3 and got no
completion. The specification then defined the transfer, and the test
follows it. Taken apart again on a copy of the test, it fails as before.
The command whose CQE write failed is not followed further, since what
becomes of it is not specified.

Each test was run once against a fault planted at the ports of a copy of the
design, and failed: read and write error responses turned to OKAY, a CQE with
its CID or its SQ head changed, one MSI-X write sent elsewhere, one program data
bit flipped, one bit of read data to the host flipped, a read sent to another
page and an erase sent to another block.

Four-state runs
---------------

Every other suite starts its registers at random known values, so an
unknown can never show there. Two suites also run in ``make test`` on the
layout builds, whose large arrays are tiled from our models of the
platform's RAM macros, in four states with every register unknown at the
start: ``top_bringup_macros`` (the bring-up tests, reduced build) and
``top_min_macros`` (the min build's tests). The models return unknown read
data after a cycle without a read, so an unknown from an idle port, a
register without reset or an unread macro word that reaches a handshake
between units fails the handshake checker there, which asserts a known
valid and, while it is high, a known payload.

Registers without reset are unknown only until the first traffic sets
them, so ``top_min_macros::CopyFirstFromUnwrittenSource`` must stay the
first test of its module. It issues, as the first I/O after ``rst_n``, a
copy whose sources all lie in a chunk never written and whose
destinations pass their check, then a copy whose sources are half
unwritten and half in the write buffer. It checks both completions, that
no destination is programmed, the chunk states and write pointers, the
data of the written chunk, and the error, SMART / Health and notification
log pages. Before the source slot of a failed copy source was masked
(Design review, T8) it failed at the handshake checker of the
copy request, and the suite's other tests did not.

``make test-macros`` runs these two and ``top_io`` and ``top_fail`` on the
macro models, outside CI. Four-state simulation takes an unknown
condition of an ``if`` as false, so a decision on an unknown inside a unit
is seen only when its effect reaches a checked handshake.

Reports
-------

The target writes ``build/coverage/report.txt`` with the figures per unit
and overall and the state of every cover point, and ``missed.txt`` beside it
with the lines and branches not hit. It fails on a suite that did not run,
a test that failed and is not a known failure, a missing or unreadable
coverage file, and a line of the exclusions, plan or coverage files that it
cannot parse.

Every coverage file must come from the suite's last finished run. A suite
removes its ``results.xml`` when it starts, and the report takes the start
of the run from the new one, so a suite still running or a coverage file
left from an earlier run fails the target. A suite's ``coverage.xml`` is
written each time a test passes its final checks, and it holds every sample
of the run up to then. The samples that a failing test took before its
failure are each taken after their own check passed, so they count once a
later test of the suite passes. Samples taken after the last passing test
of a suite are not written.

By default the target runs the suites again in ``build/coverage``. With
``COVERAGE_OWN_RUNS=0`` it reads the runs of ``make test`` instead, which
must then use ``SIM=verilator SIM_COVERAGE=1``.
