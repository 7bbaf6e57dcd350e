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

Each feature below has a passing self-checking test in `make test`. The
suites that test it are given in parentheses.

- NVMe 1.4 registers, doorbells, MSI-X table and pending bits, enable, CC.EN
  cleared with no traffic, during a program and with a full CQ, and `rst_n`
  alone, in mid-traffic and with an access in the first cycle after it
  (`top_bringup`, `top_review`, `top_queues`).
- Admin commands: Identify, Create and Delete I/O SQ and CQ with the NVMe
  checks in the specified order for every queue count, Set and Get Features
  (Arbitration, Number of Queues, Interrupt Coalescing, Interrupt Vector
  Configuration, Asynchronous Event Configuration), Abort of a command still
  waiting at admission, also under read traffic, up to four Asynchronous
  Event Requests, completed at a disable only when fetched, and the vendor
  geometry command (`top_admin_quick`, `top_q3`, `top_abort`, `top_aer`,
  `top_logs`).
- Get Log Page with offsets and the Retain Asynchronous Event bit: error
  information, SMART / Health, chunk information and the chunk notification
  log, which records every chunk taken offline without a host request and
  raises a new event when a read of it ends behind the ring (`top_logs`,
  `top_smart`, `top_notes`, `top_aer_smart`, `top_offline_more`).
- Interrupt coalescing per vector by threshold and aggregation time, with
  exact message counts (every completion counted, owed messages never
  merged), the admin vector never coalesced, and the MSI-X vector masks,
  the function mask (`msix_function_mask`) and the pending bits (`top_irq`,
  `top_irq_mask`, `top_irq_time`).
- Round-robin and weighted round-robin arbitration over up to 65 queues,
  with weight + 1 commands for each weighted class a round, a new round at
  the first grant after a disable, also with two queues in one class and
  with a weight below the Arbitration Burst, SQ full, CQ full with a slow
  host, phase wrap, and CQ entries reserved at fetch so that a full CQ
  never stops other queues (`top_queues`, `top_min`).
- Vector read, write and chunk reset of 1 to 64 entries over all parallel
  units, with the per-entry bitmap. Reads of unsafe word lines come from the
  DRAM buffer, and reads of safe ones from NAND. Entries pass the check at
  one a cycle, each decoder's output reaches the host at 7 bytes a cycle,
  and write data behind a PRP list moves at 15 bytes a cycle when the host
  answers in 40 cycles and at 14 with one microsecond of host latency
  (`top_io`, `top_traffic`, `top_rates`, `top_host_rates`).
- Write rules at the reservation pointer in whole word lines, the open-chunk
  limit, window release on closed chunks, resets with reads of the same
  chunk before and after, and a window reused after the reset of an offline
  chunk (`top_io`, `top_chunks`, `top_fail_drops`).
- Vector copy of 1 to 64 entries from NAND and from the buffer, within a die
  and across units, with the destination word lines dropped when a source
  fails its check or stays uncorrectable, and the NAND sources of one page
  read together (`top_copy`, `top_copy_paths`, `top_copy_load`,
  `top_copy_credit`, `top_copy_pages`).
- Rebuild of the chunk table from the media after `rst_n`, with factory bad
  blocks and unreadable word lines, and the record chunks offline with WP 0
  on every die, one that times out during the rebuild included
  (`top_bringup`, `top_powercut`, `top_offline`).
- The offline record in the last block of every die, so chunks taken offline
  by a program failure, an erase failure or a busy timeout stay offline
  after `rst_n`, with the record moving to the other block when one fills or
  fails its erase, also with record writes queued on every die beside
  resets, writes and further failures. Each record page latches only its
  first codeword and the marks, so a record write takes 1,647 data cycles
  and three encoder codewords. The padding of every open chunk at a normal
  shutdown makes every acknowledged sector safe on the media when CSTS.SHST
  reports complete, and CC.EN cleared during the padding leaves the chunk
  table exact (`top_record`, `top_record_more`, `top_record_faults`,
  `top_offline`).
- BCH with t = 40 per 1 KiB codeword, the read-retry ladder, and erased
  sectors below WP reported as unrecovered (`bch`, `top_media`).
- Program failure and erase failure, with the later word lines of a failed
  chunk dropped and reported by the cause of the lowest failed word line,
  and the chunk drained (with an acknowledged mark free) before it takes new
  writes (`top_fail`, `top_fail_drops`, `top_kills`).
- Busy timeouts of reads, programs, erases, two-plane pairs, padding and
  record ops and the retry's read-offset restore: the die goes offline with
  every open chunk, the rebuilt ones included, each with a notification
  entry, its queued work fails at once, and buffered sectors stay readable.
  The die is retired. No op of any kind reaches it again, and every other
  die records it in a retired die mask, so every chunk of it comes back
  offline after `rst_n` whether or not it answers again, and a stuck die
  never holds up another die's record write, a disable or a shutdown. A
  die that times out during the rebuild gets its entries too. A host that
  reads the notification log at each event gets every entry of the
  timeout's walk (`top_fail`, `top_fail_die`, `top_notes`, `top_offline`,
  `top_record`, `top_chan_limits`).
- A busy limit, poll delay, poll interval or retry read offset written
  during an op applies from the next op (`top_fail_die`,
  `top_chan_limits`).
- PRP lists across list pages and SLVERR or DECERR on lists and data
  (`top_host`), and on SQE reads and CQE writes under load
  (`top_ports`).
- Every array over 4,096 bits of the default, reduced, min and q3 builds
  on the platform's RAM macros in the layout build. The LBA lists, the PRP
  page table, the copy rows and the buffer's reservation records sit on
  one-port RAMs with several entries to a word, each with its port rule in
  `doc/architecture.rst`. Top-level suites run on our models of the
  macros, which follow the platform's views, in four states from unknown
  registers: two of them in `make test` (`top_bringup_macros`,
  `top_min_macros`) and four in `make test-macros` (`make ram-tiles`,
  `make ram-arrays`).
- Builds from 2 channels of 1 die with 2 queue pairs to 16 channels of 8 dies
  with 64 queue pairs (run with 64 chunks per parallel unit), a build of 3
  I/O queues, and a reduced build with 64 chunks per parallel unit
  (`top_min`, `top_max`, `top_q3`).
- Two-plane programs and erases of the two chunks of one block, with the fail
  flag of each plane in the status, and counters of the pairs started
  (`top_plane`, `top_plane_fail`, `top_plane_perf`).
- Every status that each admin and I/O command can return, each opcode with
  1 and 64 entries, uncorrectable codewords in a sector, SQ and CQ full, and
  Aborts, SQ deletion and CC.EN meeting commands whose LBA list is still
  loading (`top_cover`).

The counters that no simulation can take to their end are proved instead
(`make formal`, see `formal/README.rst`): Controller Busy Time in whole
minutes of 34,500,000,000 cycles, the SMART / Health counts across 2^32,
the Error Count of the error log, and the sequence numbers, slots and lost
count of the chunk notification log past 16 and 32 bits.

## Build and test

| Command | What it does |
| --- | --- |
| `make ci` | the test command that `.ci/run` calls: `lint`, `test`, `elab`, `coverage`, `mutants` and `formal` |
| `make lint` | Verilator `-Wall` and slang on the default, reduced, min, max and q3 builds and on the layout builds of the min and reduced file lists |
| `make test` | the sm_bch and sm_wbuf unit testbenches and the top-level suites, most of them on the reduced build (64 chunks per parallel unit, see `doc/interface.rst`); the reduced-build suites and sm_bch run under Verilator with counting, the others on the team's simulator (see `tools/README.rst`); two suites run in four states on the macro models |
| `make elab` | synthesis reads every shipped build and refuses latches, loops, bad drivers and reads that can pass the end of a table |
| `make coverage` | line and branch coverage from the counted runs of `make test`, and the cover points of `doc/test_plan.rst` from every top-level suite |
| `make mutants` | the deliberate one-line faults of `dv/mutants/table.csv`, each row a make target in make's job slots |
| `make formal` | the proofs in `formal/` |
| `make model` | the Murphi models in `model/` (outside CI) |
| `make synth`, `make synth-unit UNIT=sm_xxx`, `make synth-units` | synthesis at the slow corner (outside CI) |
| `make format-check` | Verible formatting of every RTL file |
| `make pnr`, `make pnr-unit UNIT=sm_xxx` | synthesis and layout of every unit of the top in turn, each alone on the min or reduced build because the top is far past 40,000 cells, with the results table and equivalence of each routed netlist; fails when a unit misses (outside CI, see `pnr/README.rst`) |
| `make pnr-assembly` | timing of the assembled top at WC and BC, with every unit as the timing model of its layout on the reduced build (outside CI, see `pnr/README.rst`) |
| `make ram-tiles` | the RAM wrappers tiled from the platform's macros against a shadow array, with the tiling each shape must get (outside CI) |
| `make ram-arrays` | every array over 4,096 bits of a build (`RAM_ARRAYS_BUILD`, default build unless given) with the macros it tiles from, failing on one left as flops (outside CI) |
| `make cpu-table` | the CPU and wall seconds of every job of the last run, from the records that each job writes beside its results |
| `make gates` | the gate-level tests of the synthesized top (outside CI) |
| `make test-macros` | four top-level suites on the layout builds, whose large arrays are tiled from our models of the platform's RAM macros, in four states from unknown registers; `top_bringup` and `top_min` of them also run in `make test`, the other two only here (see `pnr/README.rst`) |

`.ci/run` installs the system and Python packages it uses and runs `make ci`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| decoder throughput, per decoder | 7 bytes a cycle | 7.31 bytes a cycle (a codeword every 140 cycles) | `make test-bch` |
| decoded read data at the host port, all channels reading | 7 bytes a cycle per decoder (14 in all) | 14.63 bytes a cycle | `make test-top_rates` |
| 2,000 codewords with 0 to 40 errors | every one restored | 2,000 restored | `make test-bch` |
| 2,000 codewords with 41 to 60 errors | every one flagged | 2,000 flagged, 0 silent miscorrections | `make test-bch` |
| doorbell to first NAND command, idle one-sector read, SQE fetch excluded | 150 cycles | 53 cycles (commit 72c56e0) | `make test-top_perf` |
| copy of 60 sectors in 15 whole pages on one die against a read of them, tR 1,725 | one page read per source page | copy 15 page reads in 241,414 cycles (60 in 320,418 before grouping), read 15 in 214,623 (commit 72c56e0) | `make test-top_copy_pages` |
| write data behind a PRP list, 60 entries, host reads answered in 40 cycles | 15.06 bytes a cycle (one idle cycle between bursts) | 15.52 bytes a cycle | `make test-top_host_rates` |
| write data behind a PRP list, 60 entries, last beat of each host read 575 cycles after its address | 13.7 bytes a cycle (Gen4 x4 over 32 reads in flight) | 14.15 bytes a cycle | `make test-top_host_rates` |
| channel data bus busy, 4 KiB random reads over 32 units, tR 1,725, 200,000 cycles | 85% every channel | 99.2% on every channel | `make test-top_perf` |
| check rate, 32 more failed entries of one unit | one entry a cycle (bound 40 cycles) | 33 cycles | `make test-top_rates` |
| word-line programs that went as two-plane pairs, one lead word line and one ws_opt write per unit over 32 units, tPROG 40,000 | none, reported | 64 of 96, at 6.64 bytes a cycle (reduced build, commit 72c56e0) | `make test-top_plane_perf` |
| program failure under full load, largest throughput loss of another unit (32 units, one write and eight reads each) | under 5% | 1.0% (units 4.0 and 5.0): the 31 other units ran from 4.3% faster to 1.0% slower than without the failure (commit 72c56e0) | `make test-top_fail_load` |
| clock, whole top, slow corner | 575 MHz | default build met with 38 ps to spare by the layout estimate (968,571 cells, 153,277 registers, 80 RAM macros), latest path into the record map of sm_chunk, in a clean checkout of commit f6382d5 in 4.0 minutes; min build met with 15 ps (550,377 cells, 96,914 registers, 33 RAM macros), latest path on the same register, in a clean checkout of commit 4022723 (same RTL) in 2.5 minutes | `make synth`, `make synth SYNTH_BUILD=min` |
| clock, each unit alone, slow corner | 575 MHz | met by every unit: sm_regs 22 ps, sm_queue 3, sm_admin 13, sm_admin_log 18, sm_dma 6, sm_vector 8, sm_chunk 6, sm_wbuf 1, sm_sched 2, sm_media_route 24, sm_chan 6, sm_bch 24, sm_enc_source 58, sm_recover 5, and the BCH decoder alone (sm_bch_dec) 24, in a clean checkout of commit 4022723 (a met unit shows only a few ps, since synthesis trades spare time for area); cells, registers and macros of each unit are in `syn/README.rst` | `make synth-units`, `make synth-unit UNIT=sm_bch_dec SYNTH_UNITS=sm_bch_dec` |
| line and branch coverage, per unit | 90% of each | every unit met: 97.6% of lines and 95.8% of branches overall; lowest sm_admin 94.7% and 90.7%, sm_chunk 93.3% and 91.4%, sm_wbuf 96.8% and 93.8%; every top-level suite of the reduced build and the sm_bch testbench (45 suites) counted under Verilator, three exclusions in `dv/coverage_exclusions.txt`; `.ci/run` of commit bd6e37c | `make coverage` |
| cover points of the test plan | every bin hit | 19 of 19 points with every bin hit, from the 53 top-level suites; `.ci/run` of commit bd6e37c | `make coverage` |
| formal proofs | all pass | 23 of 23 tasks in 12 proofs pass, every proof unbounded by k-induction: the write pointer rule of the chunk table, the MSI-X mask rules, the weighted round robin credits of the SQ arbiter, the SMART / Health counters and the busy minute, the error count, the notification log's sequence numbers and lost count, and the failure marks at each die queue's head | `make formal` |
| Murphi models | no error, under 5 minutes each | no error; chunk pipeline 1,353,984 states in 188 s, sector life 5,774,436 states in 259 s, count pipeline 20,791 states in 1 s, on a loaded machine | `make model` |
| mutants | every row killed, proved or waived, at most two waived | 31 rows: 28 killed, 1 proved equal from reset by k-induction (row 5), 2 waived (rows 15 and 26); `.ci/run` of commit bd6e37c | `make mutants` |
| arrays over 4,096 bits on the platform's macros, layout build | every one, none left as flops | default build 80 arrays, min build 33 and max build 204, each on at most 16 macros | `make ram-arrays`, `make ram-arrays RAM_ARRAYS_BUILD=min` and `=max` |
| top-level suites on the macro models, four states from unknown registers | pass | 18 passed, 0 failed: top_bringup 6, top_io 4, top_fail 3 (reduced layout build) and top_min 5 (min layout build), in a clean checkout of commit 4022723 in 11.4 minutes on two jobs; on commit 617c709 all four suites failed on an unknown pair id at a channel's op port, and a run of 34 more reduced-build suites on the models found an unknown copy source slot, both mended (`pnr/README.rst`) | `make test-macros` |
| layout of every unit that `sm_top` instantiates: sm_admin, sm_regs, sm_chan, sm_admin_log, sm_recover, sm_chunk, sm_queue, sm_vector and sm_wbuf on the min build, sm_sched, sm_media_route, sm_enc_source, sm_bch_enc, sm_bch_dec and sm_dma on the reduced build, and the sm_bch shell (reduced build) around its decoders and encoder as hard macros from the abstracts of their layouts; WC and BC at 575 MHz, half the period on each side of a port between units | every net routed, no DRC violation, no negative slack, each routed netlist equal to its RTL | met by all 16: least setup margin +39.0 ps (sm_wbuf, WC), least hold margin +6.6 ps (sm_dma, BC), the shell +105.1 ps setup at WC and +18.1 ps hold at BC; every unit routed with 0 DRC violations and proved equal to its RTL; one plain `make pnr` after `make synth` in a clean checkout of commit f6382d5, 55.9 minutes on eight cores shared with a CI run and other jobs; the table is in `pnr/README.rst` | `make pnr`, `make pnr-table` |
| paths between units, assembled top of the reduced build, WC and BC at 575 MHz | no negative slack | met: setup +146.3 ps at WC (from the top's `m_dram_rvalid` input into sm_wbuf; +195.2 ps between two units, sm_bch into sm_chunk) and +678.3 ps at BC, hold +76.9 ps at WC and +30.0 ps at BC, every unit as the timing model of its routed layout, with the top level's hold repair (427 buffers) and no top-level clock tree or wires; in the checkout of the layout row after it, commit f6382d5, 40.9 minutes | `make pnr-assembly` |
| gate level, reset from X | every control output known | pass: every control output known during reset and for 100 cycles after it on the synthesized gate build (min build with 64 chunks a unit, 582,300 cells, 102,916 registers), from unknown registers in four states with the platform's cell models, in 54 s of wall time on a loaded machine; clean checkout of commit 4022723 | `make gates` (`make gates-reset`) |
| gate level, a write, a read and a completion on every channel | passes | pass on the same gate build: four word lines written on each of the 2 channels, the first read back from the die and the last from the write buffer, every status, read and chunk entry checked against the model, 339,404 ns of simulated time (about 195,000 cycles) in 531 s under Verilator; the model of the flat netlist took 7.0 minutes in Verilator and 15.4 minutes of C++ compile, and the whole `make gates` 34.4 minutes of wall time and 7.4 GB at peak in one process (2 passed, 0 failed), beside layouts and a CI run; clean checkout of commit 4022723 | `make gates` (`make gates-traffic`) |
| CI time, `.ci/run` on two cores | under 100 minutes of wall time and under 180 CPU minutes, pinned to two cores | missed on this release: `env -i HOME=$(mktemp -d) PATH=$PATH taskset -c 0,1 /usr/bin/time -v .ci/run` in a fresh clone of commit 0572b4d with an empty HOME and nothing else running had not finished after 100.5 minutes, with 27 of 53 suites and 35 of 223 jobs done in 196.6 CPU minutes, and was stopped; by the CPU seconds of the remaining jobs in the all-core run it would have taken about 160 minutes; each finished job took about twice the CPU seconds that `dv/ci_seconds.txt` gives; the last passing two-core run, 80.4 minutes and 159.0 CPU minutes on commit 5f1d5fe with 207 tests, came before the unit port registers | `make ci` |
| CI time, `.ci/run` on all cores | half an hour | missed: 50.4 minutes of wall time and 268.8 CPU minutes on all eight cores in a fresh clone of commit bd6e37c with an empty HOME, with `make pnr`, `make gates` and `make pnr-assembly` sharing the machine (233 tests passed, 0 failed, mutants 31 rows: 28 killed, 1 proved, 2 waived, 23 of 23 proof tasks passed, coverage 97.6% of lines and 95.8% of branches, 19 of 19 cover points); the best figure with nothing else running is 41.2 minutes on commit ffb2495 | `make ci` |

## Known issues

The items below are missed targets, work not yet done and weaknesses,
each listed with its best figure. `dv/known_failures.txt`, which
`make test` and `make coverage` read, lists no failing test.

Missed targets, each after two attempts unless said otherwise:

- CI time on two cores: a pinned two-core `.ci/run` of commit 0572b4d
  passed 100 minutes of wall time and 180 CPU minutes with half its suites
  done and was stopped, so this release misses both limits (`make ci`).
  The finished jobs took about twice the CPU seconds that
  `dv/ci_seconds.txt` gives for them. The cause (the unit port registers
  in the simulated model, or a slower machine) has not been found, and no
  attempt at a cut has been made on this release.
- CI time on all cores: `.ci/run` of commit ffb2495 took 41.2 minutes of
  wall time on eight cores with nothing else running, against the half
  hour that the requirements aim at once every unit runs at the top level
  (`make ci`). The best figure on earlier RTL was 24.6 minutes on six
  cores (commit 7e9dad7). The run of commit bd6e37c took 50.4 minutes
  with layouts and the gate-level tests sharing the machine.

- Clock margin: the whole default top met 575 MHz with 38 ps by the
  layout estimate (`make synth` on commit f6382d5) and the min top with
  15 ps (`make synth SYNTH_BUILD=min` on commit 4022723), both short of
  the 70 ps by which runs of the same RTL differ. Synthesis spends spare
  time on area, so the latest paths end near zero slack whatever the RTL
  does. The latest paths of both tops now run into the record map's
  read-modify-write flag in `sm_chunk`, and on the RTL before they ran in
  the op stage of `sm_recover` and in the Berlekamp-Massey stage of a
  decoder. With the setup uncertainty raised from
  50 to 120 ps the default top once met with 43 ps beyond it, at 0.04%
  more area, so the margin belongs in the constraints. That run came on
  much older RTL and has not been repeated.

Work not yet done:

- Paths between units: `make pnr-assembly` times the assembled top with
  every unit as the timing model of its layout, but with no clock tree and
  no wires at the top level, one model of `sm_chan` for all channels, and
  every unit on the reduced build. The margin it leaves (+146.3 ps at WC)
  must cover the top level's clock skew and wires, which no run shows.
- The gate-level tests run on the gate build alone (the min build with
  64 chunks a unit), from one seed and outside CI. The traffic test runs in
  two states under Verilator, on cell logic written from the Liberty
  functions, so only the reset test sees unknown values, and neither has
  timing. A whole `make gates` took 34 minutes on a loaded machine, most
  of it the Verilator build and C++ compile of the model (`make gates`).

Weaknesses found by review, probes or reasoning, and not yet fixed:

- A weight set by Set Features Arbitration applies from the next round, so
  the round in progress keeps the credits it started with, and the tests of
  a new weight check only the rounds after the first. When a weighted class
  runs out of credit while one of its own grants is still in the fetch
  pipeline, the pick waits about four cycles for a possible refund, at most
  once a class a round.
- After a shutdown has completed, clearing CC.EN with CC.SHN left at 01
  gives SHST 10 during the drain, 00 in the cycle in which RDY falls, and
  10 again from the next cycle. The specification states SHST only from
  the cycle after a disable ends.
- The external ports of the top are told from the ports between units by
  their names (`s_axil_*`, `m_host_*`, `m_dram_*`, `nand_*`,
  `msix_function_mask`), so a new top port with another prefix would take
  the budget between units. The 4 fF output load does not model the wire
  between units.
- The supply pins of the laid-out units have ring parts that are joined
  only inside each unit, and the shell's IR analysis warns about them. A
  fresh layout of `sm_chan` passes with other figures than its older row in
  `pnr/README.rst`.
- `top_record_more::RecordsUnderLoad` runs on the reduced build only. On
  the max build it passed but took 490 s in the simulator, past that
  suite's limit.
- A busy timeout retires its die for good. No command brings it back into
  service, and its closed chunks also come back offline after `rst_n`. A
  timeout costs one record write on every other die (31 in the default
  build), and a disable or a shutdown that meets it waits for them.
- A `rst_n` before the record writes of a timeout finish can lose the
  retirement, and a retirement is not kept when no other die still takes
  record writes. A die that is stuck during the rebuild delays the start
  of every die's ordinary chunks until its record probes time out.
- A record op that times out now retires its die as a padding program
  does, but no test makes a record op time out.
- No top-level test reaches two cases of the record map's port rule: a
  captured word written to the word that a bit set is updating (where the
  write-back takes the captured word), and staging reads that wait behind
  captured words. Only the shadow copy of the map in the bound checker
  would catch a fault there, and its wait-bound assertions have not been
  shown to fail on a planted fault.
- The retry read offset is latched with each retry op. A write between the
  sequencer's accept of a retry op and its first NAND cycle cannot be aimed
  at from the register port, so `top_chan_limits::RetryOffsetsFromNextOp`
  passed before the fix as well.
- An aborted command completes only when the commands ahead of it leave
  admission. In `top_cover::AbortAndDeletionWhileListsLoad` that took
  about 76,000 cycles, and behind a die stuck at the reset value of
  TIMEOUT_READ it would take about 29 ms. A Delete of its queue waits the
  same way. The specification gives no bound.
- With host write responses 575 cycles late, decoded reads over every
  channel reach the host at 11.24 bytes a cycle (5.6 a decoder, against 7
  with prompt responses), because each decoder's host write lane keeps four
  unit records until their last write response. The specification states
  the decoder rate only without backpressure on host writes. With write
  responses held back, the MSI-X message owed at an unmask also came about
  500 cycles late, and the specification does not say whether its prompt
  host includes the write response.
- When fill reads hold all 32 read IDs, a new command's list read waits for
  the next free ID (about 18 cycles in steady state, up to one host
  latency after a burst). No data read of a write starts before its whole
  PRP list is walked, about 1,150 cycles a command at one microsecond of
  host latency, outside the measured rate.
- A destination cancel on the slot copy write port of sm_wbuf ends the
  DRAM write arbiter's hold on the copy stream, so a cancel between copy
  beats cuts a copy's 16-beat DRAM burst short. This costs write
  efficiency, not data, and no test measures it.
- The unit layouts keep little margin on a few paths: `sm_wbuf` +39.0 ps
  of setup at WC into its free count, and `sm_dma` +6.6 ps of hold at BC
  into a write data pin of a PRP page table register file, below the
  30 ps that the hold repair aims at (`make pnr`). The paths near the
  limit change from one synthesis run to the next.
- An SQ deletion that meets an SQE waiting in the intake register of
  `sm_vector`, before the SQE has a tag, is kept with the SQE and marks its
  tag when it takes one, so the command completes with 0x008. No test aims
  at that one-cycle window.
- The specification gives no bound for CSTS.CFS after a failed SQE read
  or CQE write. Fetch stops when the failed entry reaches the fetch unit,
  which behind other queues' SQEs came about 190 cycles after the failed
  response in `top_ports::SqeReadErrorUnderLoad`, so SQE reads of other
  queues can still be issued in between.
- The specification ends a chunk's drain "a few cycles" after its last
  reserved word line ends and gives no bound, nor whether the drain can
  outlast the completion of the command whose word line was dropped. The
  tests write a drained chunk only after reading its chunk log.
- The register slices added at unit ports (`sm_skid`) have no checker of
  their own. Only the handshake checkers at the unit ports around them
  cover them, and the slice between the end FIFO and the end port of
  `sm_sched` has none.
- Each die keeps four failure marks and overwrites one in turn when a fifth
  is needed. The proofs show that a mark is obeyed at the head of the die
  queue, but that a needed mark is never overwritten rests on rules outside
  the unit (no write after a chunk's failure reaches the chunk table, at
  most four windows per unit, a drain end only when none of the chunk's ops
  is queued) and is argued, not proved.
- Counter behaviour past 2^64 - 1 is not specified. The RTL wraps to zero.
- Tests: bitmap rows above 63 of the offline record are read back by
  `top_offline::RecordBlockFills` alone. The shutdown test of a die that
  times out during padding stalls its first padding word line only and
  checks programs, erases and page reads on that die, not feature writes
  or polls.
- Cover samples are written when a test passes its final checks, so the
  samples of a failing test count only when a later test of its suite
  passes. Admin completions are sampled whether or not a test checks their
  status. Verilator counts no function arm that ends in `return` (about 46
  points, reported missed), and package functions get points only in the
  unit testbenches, which never call them.
- Four-state runs show an unknown only where it reaches a checked
  handshake, since the simulator takes an unknown `if` condition as false,
  and registers without reset stay unknown only until the first traffic
  sets them. Only `top_min_macros::CopyFirstFromUnwrittenSource` is kept
  first in its module for that reason. A reading review of the registers
  that load whenever they are free found no unknown that reaches a
  decision, but it did not read the internals of `sm_chan`, `sm_bch`,
  `sm_admin` and parts of `sm_dma`, `sm_wbuf`, `sm_recover` and
  `sm_chunk`. The flop model of a 1R1W array whose depth is not a power of
  two keeps its old word on an unknown read address instead of returning
  an unknown.
- The one-port RAM models return the old word on a write cycle, as the
  platform's views say, rather than unknown data. Two flaws of the views
  are not copied: they OR a written word into the old one, and the
  register-file views have one-port pins unlike their LEF.
- `make ci` lists its jobs longest first, but make starts the Verilator
  suites that come before the model's build is done only after all the
  others, so on two cores `top_review`, `top_record`, `top_copy` and
  `top_chan_limits` ran last. The order costs at most one long job of wall
  time at the end and no CPU time.
- The suite time limits are wall-clock times. On a machine loaded several
  times over, `top_perf` and `top_rates` reached theirs after only 280 to
  310 CPU seconds.
