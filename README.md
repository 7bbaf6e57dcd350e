# Saltmarsh-OCSSD

Saltmarsh-OCSSD is an NVMe controller for open-channel NAND flash, written in
SystemVerilog for ASAP7 at 575 MHz. The host places every sector itself. The
controller carries vector commands of up to 64 sectors to the dies, keeps
every chunk's state and write pointer, and reports every sector that fails in
a 64-bit completion bitmap.

```
          AXI4-Lite                                    AXI4 128-bit, host memory
              |                                                   |
        +-----------+       +-----------+                   +-----------+
        |  sm_regs  |------>| sm_queue  |<----------------->|  sm_dma   |
        +-----------+       +-----------+                   +-----------+
                              |       |                       ^    ^   ^
                     +----------+  +-----------+  LBA, PRP,   |    |   |
                     | sm_admin |  | sm_vector |--fills, -----+    |   |
                     +----------+  +-----------+  buffer reads     |   |
                                    |    |    |                    |   |
                        +-----------+    |    +-----------+        |   |
                        | sm_chunk  |    |    |  sm_wbuf  |--------+   |   AXI4 128-bit
                        +-----------+    |    +-----------+------------+-- DRAM buffer
                              ^          v          |                  |
                        +------------+ +-----------+  +-----------+    |
                        | sm_recover | | sm_sched  |  |  sm_bch   |----+ decoded data
                        +------------+ +-----------+  +-----------+
                                            |            |
                                +-----------+------------+--------+
                                |  sm_chan  |  sm_chan  |   ...   |  one per channel
                                +-----------+-----------+---------+
                                      |           |
                              NAND buses: 16-bit data, per-die chip enables
```

Every unit is instantiated in `rtl/sm_top.sv` with one `sm_chan` per channel.
The interface is specified in [doc/interface.rst](doc/interface.rst), the
microarchitecture in [doc/architecture.rst](doc/architecture.rst), and the
design review in [doc/design_review.rst](doc/design_review.rst). Host
software uses [include/sm_regs.h](include/sm_regs.h). The tools, their
versions and the steps they run are listed in
[tools/README.rst](tools/README.rst).

## Features

Each feature below has a passing self-checking test in `make test`.

- NVMe 1.4 registers, doorbells, MSI-X table and pending bits, enable, CC.EN
  cleared with no traffic, during a program and with a full CQ, and `rst_n`
  alone, in mid-traffic and with an access in the first cycle after it.
- Admin commands: Identify, Create and Delete I/O SQ and CQ with the NVMe
  checks, Set and Get Features (Arbitration, Number of Queues, Interrupt
  Coalescing, Interrupt Vector Configuration, Asynchronous Event
  Configuration), Abort of a command still waiting at admission, up to four
  Asynchronous Event Requests, and the vendor geometry command.
- Get Log Page with offsets and the Retain Asynchronous Event bit: error
  information, SMART / Health, chunk information and the chunk notification
  log, which records every chunk taken offline without a host request.
- Interrupt coalescing per vector by threshold and aggregation time, with
  the admin vector never coalesced and the MSI-X mask and pending bits.
- Round-robin and weighted round-robin arbitration over up to 65 queues, SQ
  full, CQ full with a slow host, phase wrap, and CQ entries reserved at
  fetch so that a full CQ never stops other queues.
- Vector read, write and chunk reset of 1 to 64 entries over all parallel
  units, with the per-entry bitmap. Reads of unsafe word lines come from the
  DRAM buffer, and reads of safe ones from NAND.
- Write rules at the reservation pointer in whole word lines, the open-chunk
  limit, window release on closed chunks, resets with reads of the same
  chunk before and after.
- Vector copy of 1 to 64 entries from NAND and from the buffer, within a die
  and across units, with the destination word lines dropped when a source
  fails its check or stays uncorrectable.
- Rebuild of the chunk table from the media after `rst_n`, with factory bad
  blocks and unreadable word lines.
- The offline record in block 511 of every die, so chunks taken offline by a
  program failure, an erase failure or a busy timeout stay offline after
  `rst_n`, and the padding of every open chunk at a normal shutdown, so that
  every acknowledged sector is safe on the media when CSTS.SHST reports
  complete.
- BCH with t = 40 per 1 KiB codeword, the read-retry ladder, and erased
  sectors below WP reported as unrecovered.
- Program failure and erase failure, with the later word lines of a failed
  chunk dropped and reported by the cause of the lowest failed word line,
  and the chunk drained before it takes new writes.
- Busy timeouts of reads, programs, erases and the retry's read-offset
  restore: the die goes offline with its open chunks, its queued work fails
  at once, and buffered sectors stay readable.
- PRP lists across list pages and SLVERR or DECERR on lists and data.
- Builds from 2 channels of 1 die with 2 queue pairs to 16 channels of 8 dies
  with 64 queue pairs.
- Two-plane programs and erases of the two chunks of one block, with the fail
  flag of each plane in the status, and counters of the pairs started.

## Build and test

| Command | What it does |
| --- | --- |
| `make ci` | the test command that `.ci/run` calls: `lint`, `test`, `elab`, `mutants` and `formal` |
| `make lint` | Verilator `-Wall` and slang on the default, min and max builds |
| `make test` | the sm_bch and sm_wbuf unit testbenches and the top-level suites |
| `make elab` | synthesis reads the whole design and refuses latches, loops and bad drivers |
| `make mutants` | the deliberate one-line faults of `dv/mutants/table.csv` |
| `make formal` | the proofs in `formal/` |
| `make model` | the Murphi models in `model/` (outside CI) |
| `make synth`, `make synth-unit UNIT=sm_xxx` | synthesis at the slow corner (outside CI) |

`.ci/run` installs the system and Python packages it uses and runs `make ci`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| decoder throughput, per decoder | 7 bytes a cycle | 7.42 bytes a cycle | `make test-bch` |
| 2,000 codewords with 0 to 40 errors | every one restored | 2,000 restored | `make test-bch` |
| 2,000 codewords with 41 to 60 errors | every one flagged | 2,000 flagged, 0 silent miscorrections | `make test-bch` |
| doorbell to first NAND command, idle one-sector read, SQE fetch excluded | 150 cycles | 45 cycles | `make test-top_perf` |
| channel data bus busy, 4 KiB random reads over 32 units, tR 1,725, 200,000 cycles | 85% every channel | 99.2% on every channel | `make test-top_perf` |
| word-line programs that went as two-plane pairs, one lead word line and one ws_opt write per unit over 32 units, tPROG 40,000 | none, reported | 64 of 96, at 6.73 bytes a cycle | `make test-top_plane_perf` |
| clock, whole top, slow corner | 575 MHz | missed by 119 ps by the layout estimate, in the drop report of sm_sched (-325 ps with ideal clocks); the same RTL gave 57 ps in another run; the chunk table's write row now drives one load | `make synth` |
| clock, each unit alone, slow corner | 575 MHz | not run over every unit; met by sm_chunk with 56 ps to spare, sm_sched 29 ps, sm_admin_log 38 ps and sm_recover 2.5 ps | `make synth-unit` |
| program failure under full load, largest throughput loss of another unit (32 units, one write and eight reads each) | under 5% | 6.9%, on another die of the failing die's channel, from the offline record write; at most 0.2% on other channels | `make test-top_fail_load` |
| formal proofs | all pass | 8 of 8 tasks pass, unbounded by k-induction | `make formal` |
| Murphi models | no error, under 5 minutes each | no error; chunk pipeline 888,402 states in 215 s on one thread of a loaded machine, the other two 175 s and 1 s | `make model` |
| mutants | every row killed, proved or waived | 30 rows: 26 killed, 2 waived, 2 known survivors | `make mutants` |
| CI time, lint, test, elab, mutants and formal | 30 minutes | 48 minutes on 8 cores, `.ci/run` with its package installs; 154 tests passed and 2 known failures, mutants 21 minutes of it | `make ci` |

## Known issues

Failing tests (listed in `dv/known_failures.txt`, which `make test` reads):

- `top_fail_load::ProgramFailureUnderLoad`: the missed target below.

Missed targets:

- Program failure under full load: the offline record write after the
  failure costs the other dies of the same channel 6.9% to 7.2% of their
  throughput, against a limit of 5% (`make test-top_fail_load`). Dies on
  other channels lose at most 0.2%.
- Clock: the whole top misses 575 MHz by 119 ps by synthesis's layout
  estimate (`make synth`), in the path from a die's failed-program flag
  through the head-service pick of sm_sched to its drop report. Runs of
  the same RTL differ by up to about 70 ps, and the best whole-top run of
  this path met the clock with 64 ps to spare before the log and event
  units were added. This is the third attempt at the whole-top clock,
  after the SQE burst and doorbell paths of sm_queue were pipelined and the
  drop report's channel compare was made one-hot. The remaining fix is to
  register the head-service pick in sm_sched, or the drop request in
  sm_sched_die with a check again at issue. The chunk table's write row now
  has a copy per RAM bank, and layout (`make pnr`) has not been run.
- CI time: 48 minutes against the 30 aimed at (`make ci`), on the second
  attempt. Mutants and the longest suites now start first, three long
  suites run in parts, and the op-credit copy test simulates a third of its
  former time, but the suites of this build's logs, events and interrupts
  were added in the same step. Every top-level suite still rebuilds the
  chunk table once at enable (about 154,000 cycles on the default build),
  and `top_max` alone takes about 12 CPU minutes.
- Mutants: rows 15 and 22 survive. Each changes only the cycles in which
  its unit stalls. They are listed as known survivors in
  `dv/mutants/README.rst`, and both waivers are taken (rows 5 and 26).

Not built yet:

- The coverage target (line and branch coverage from Verilator), layout
  (`make pnr`) and equivalence of the routed netlists. The RAM wrappers are
  behavioural. Synthesis replaces those over 4,096 bits by macro models of
  their size, and the mapping to the platform's fakeram macros for layout is
  not written.

Weaknesses found by review and not yet fixed:

- A window released by the reset of an offline chunk can be attached to
  another chunk while programs of the offline chunk are still draining. A
  late program pass would then reach the new window.
- The mark-free message from sm_chunk to sm_sched relies on a bound of three
  cycles against the time a new program failure takes, not on a handshake.
- Each copy source in NAND is read alone, so a copy takes one die read a
  source sector where a host read of the same sectors takes one a page.
- No test yet fills a record block so that the record moves to the other
  block, or fails a record erase. These paths of the offline record are
  checked only by their bound assertions.
- No test yet times out a two-plane pair, so the die offline path of a pair
  is checked only by its bound assertions.
- With NUM_IO_QUEUES of 3, 7, 15, 31 or 63, a Create I/O CQ whose vector is
  out of range reports Invalid Interrupt Vector ahead of an invalid queue ID
  or size.
- An open chunk that was not written since `rst_n` shows offline once its
  die times out, but gets no chunk notification entry and no record bit,
  since only the open chunks written since `rst_n` are in the die's open
  set. The specification states this limit.
- `top_abort::AbortAgreesWithCompletion` found none of its commands still
  at admission in its twelve rounds, so it checks only that each Abort's
  answer agrees with the completion. An Abort at admission is covered by
  `top_abort::AbortAtAdmission`.
- No test reaches a Controller Busy Time of one minute (34.5e9 cycles), an
  error count near 2^32 or a notification sequence number past 16 bits.
  Nor does a test cover a die timing out during the rebuild (cause 4), a
  queued erase failed by a busy timeout (cause 3), or CC.EN cleared in the
  middle of a normal shutdown (an unsafe shutdown).
- The event request model of the testbench expects Command Aborted due to
  SQ Deletion at a disable for every request the host has rung, fetched or
  not. The specification owes a completion only to fetched commands, so a
  test that disables before its requests are fetched would fail falsely.
  `top_aer::LimitAndDisable` therefore checks the fetch before it shuts
  down.
- sm_queue infers that a vector is masked from the MSI-X logic's ready
  signal, since it cannot see the mask.
- Synthesis warns that reads of queue context arrays in sm_queue and sm_regs
  can pass the array's end in builds whose queue count is not a power of
  two. The IDs on those paths come from created queues, but the arrays are
  not sized to a power of two and the index is not clamped.
