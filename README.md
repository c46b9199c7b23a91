# Angrboda-IME

Angrboda-IME is an inline memory encryption and integrity engine for one
DDR5 subchannel. It sits between the coherent fabric and one memory
controller, with 512-bit AXI4 ports on both sides and an APB4 register port,
and runs on one clock (425 MHz target on ASAP7).

```
                 +---------------------------------------------------------------+
  s_axi  ------> | ang_front ---- bypass --------------------------> ang_mem     | ------> m_axi
  (AXI4 sub)     |   |  decode, split, per-ID order                    ^  ^  ^    |  (AXI4 mgr)
                 |   v                                                 |  |  |    |
                 | ang_tracker -- data lines --------------------------+  |  |    |
                 |   |  |  |  |   line locks, RMW, reorder buffer         |  |    |
                 |   |  |  |  +-- ctr_req, mac_store --> ang_tree --------+  |    |
                 |   |  |  |        counters, walks,     ang_mcache          |    |
                 |   |  |  |        write-backs          (metadata cache)    |    |
                 |   |  |  |  sweep lines <-- ang_reenc <-- overflow         |    |
                 |   |  |  |  (sweep data on the re-encryption class) -------+    |
                 |   |  |  +-- MAC lines (minimal build) ---------------------+    |
                 |   |  +----- ang_aes  (4 data lanes, pad lane, keys)            |
                 |   +-------- ang_mac  (GHASH, tags)  shared with the tree       |
                 |   ang_policy (page and policy caches, walker)                  |
                 |   ang_err (containment, error log)                             |
  apb    ------> | ang_regs (registers, keys, command queue)  ------> irq_o       |
                 +---------------------------------------------------------------+
```

Two builds are shipped: the default build (`EnableTree = 1`,
`EnableAes256 = 1`) with counter mode, the counter tree, the metadata cache
and re-encryption, and the minimal build with both parameters at 0, an XTS
engine with write-once MACs.

## Documents

- `doc/interface.rst`: the specification of everything seen at the ports and
  registers.
- `doc/units.rst`: the contracts between units.
- `doc/design_review.rst`: review findings, their fixes and the tests that
  cover them.
- `doc/metadata_protocol.rst`: the rules of the metadata protocol as the
  models check them.
- `doc/formal.rst`: the formal proofs and what they leave out.
- `doc/coverage.rst`: how line and branch coverage and the cover points are
  collected, and the results.
- `doc/layout.rst`: the layout flow and its results.
- `doc/gate_level.rst`: synthesis of the whole top and the tests of its
  netlists.
- `sw/ang_ime_regs.h`: the register header for software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Building and testing

The test command, which continuous integration runs, is

    make ci

It runs `make lint` (Verilator -Wall and slang on both shipped builds),
`make test` (unit and top-level tests in the simulator, default build first,
then the minimal build), `make elab` (no latch, combinational loop, undriven
or multiply driven net), `make mutants` (30 one-line faults over every unit,
each against the test named in `dv/mutants/mutants.tsv`; 29 are killed and
one is waived as equivalent), `make formal` (16 SymbiYosys proofs and
reachability checks of the FIFO, skid buffer, arbiter, write ID pool,
front-end order table, line-lock table and reorder buffer) and `make
formal-sim` (the same properties as concurrent assertions in the simulator).
Tests listed in `dv/known_failures.txt` are reported and do not fail the
run. Its last run, on a fresh clone of the final tests and of the RTL before
one last change (the victim search of the metadata-cache lookup written as
one function, then checked by the 25 tree unit tests, five top-level tests,
lint and elab), took 36 minutes on 8 cores, over the 30 minutes aimed at:
177 tests passed and the one listed test failed, elab passed, 29 mutants
were killed and one waived, and all 16 proofs and 14 simulator runs of the
formal properties passed.

Outside CI, `make coverage` builds the top-level testbench in Verilator for
both shipped builds and the default build with the 8 KiB metadata cache, and
reports line and branch coverage and the cover points (`doc/coverage.rst`).
`make regress` runs the random top-level tests of the default build over 20
seeds each (xts-random, bypass-random and counter-random; all 60 runs passed
on the RTL before the last change to the lookup's victim search), `make
model` checks the two Murphi models of the metadata protocol and the tracker
pipeline (Debian package rumur, `doc/metadata_protocol.rst`), `make
pnr-<unit>` and `make eq-<unit>` lay out a unit and prove it equal to its
RTL (`doc/layout.rst`), `make synth-unit` synthesizes and times one unit,
and `make synth` and `make gls` synthesize and time the whole top for both
builds and run each netlist from unknown state through reset and through two
top-level cases (`doc/gate_level.rst`).

## Features

Built and exercised by the top-level tests:

- bypass of every address outside the protected range and the metadata
  region, with per-ID order kept across the bypass and protected paths;
- the full AXI4 subordinate: INCR, WRAP and FIXED bursts, narrow sizes,
  strobes, W before AW, refusal of illegal bursts and of the table and
  metadata regions;
- XTS pages (AES-128 and AES-256, 64 key slots), and write-once pages with
  address-bound MACs;
- counter-mode pages (default build): AES-CTR under a 64-bit major and 7-bit
  minors, a 56-bit Carter-Wegman MAC per line, split counters covered by an
  8-ary tree of up to eight in-memory levels with the root on chip, verify
  walks that stop at the first cached node, lazy updates with eager counter
  advance, and write-backs that commit a parent only after its children;
- a 32 KiB, 8-way, write-back metadata cache in SRAM macros with two banks,
  16 MSHRs, per-field dirty bits on MAC lines and a failed-write-back buffer;
- re-encryption sweeps of overflowed pages in two contexts, served against
  the sweep's progress, run under the key ID and key size kept in their
  context, with their memory traffic on the re-encryption class under the
  metadata share, and with sweep reads and writes retried once after a
  memory error;
- default-build write-once lines whose written state is their minor, and
  table lines under a counter-mode tag;
- read-modify-write of partial and narrow writes, the line-lock table with
  reserved ways for walks, sweeps and commands and one shared entry for the
  reads of a line, a 96-line reorder buffer and B only after every line's
  memory B;
- two launch paths in the tracker (one step a cycle, and counter-mode
  keystreams beside it), each with a bounded wait for the data lanes;
- page and policy caches with a four-walk table walker;
- the register block with write-only key slots, the integrity key, the
  command queue (page initialization, table reads and writes, invalidation,
  key retirement that waits for sweeps of its key), the 16-entry error log,
  containment, fail fast, the counter source and the interrupt;
- MAC and metadata checks retried once, poison on `RUSER[0]`, memory error
  handling, metadata write-backs retried once.

## Measured results

Each figure names the make target that measured it. Targets are the
requirements' figures, measured with a 60-cycle memory model and no
backpressure. Targets without a suffix run the default build, `-minimal`
the minimal build and `-notree` the build with AES-256 and no tree.

| figure | target | measured | make target |
|---|---|---|---|
| XTS reads, R beats per cycle, AES-128 / AES-256 | at least 0.95 | 1.000 / 1.000 | `make test-top-perf` (also `-minimal`, `-aes256-notree`) |
| XTS writes, W beats per cycle, AES-128 / AES-256 | at least 0.95 | 1.000 / 1.000 | same |
| first read beat over memory latency, XTS AES-128 / AES-256 | at most 14 / 18 cycles | 14 / 18 | same |
| XTS reads of one line from four initiators, AES-128 / AES-256 | at least 0.95 | 1.000 / 1.000 | `make test-top-hot-read` |
| first read beat over memory latency, counter mode with hits | at most 8 cycles | 7 | `make test-top-counter-perf` |
| counter-mode page streams, two reads per write, user beats per cycle | at least 0.60 | 0.664 | `make test-top-counter-perf` |
| write-once lines, lines per cycle, write / read, minimal build | half a line per cycle (stated by the specification) | 0.504 / 0.502 | `make test-top-write-once-perf-minimal` |
| write-once lines, lines per cycle, write / read, default build | half a line per cycle | 0.527 / 0.529 | `make test-top-write-once-perf` |
| whole-page sweep, idle page / under traffic on the page | none stated | 962 / 1,061 cycles | `make test-top-sweep-time` |
| data lanes, issue to result, AES-128 / AES-256 | 11 / 15 cycles (unit contract) | 11 / 15 | `make test-aes-seed1` |
| pad lane, AES-128 / AES-256 | 12 / 16 cycles | 12 / 16 | `make test-aes-seed1` |
| GHASH and tag | 2 cycles, one line per cycle | 2, one per cycle | `make test-mac-seed1` |

Layout at 425 MHz on ASAP7, unit by unit, every net routed, no router DRC
violation, worst slack after extraction at the slow (WC) and fast (BC)
corners, each measured by `make pnr-<unit>` and proved equal to its RTL by
`make eq-<unit>` (details in `doc/layout.rst`):

| unit | cells after layout | setup WC / BC (ps) | hold WC / BC (ps) |
|---|---|---|---|
| ang_aes | 375,851 | 78.4 / 395.3 | 45.4 / 7.5 |
| ang_mac | 139,161 | 340.4 / 907.0 | 14.2 / 9.5 |
| ang_front | 35,334 | 400.5 / 674.8 | 23.0 / 9.3 |
| ang_mem | 43,774 | 201.5 / 506.4 | 20.1 / 8.5 |
| ang_policy | 31,256 | 309.1 / 1,158.4 | 18.3 / 9.8 |
| ang_regs | 21,431 | 249.6 / 627.3 | 23.3 / 8.3 |
| ang_err | 6,143 | 938.5 / 1,233.3 | 34.2 / 9.4 |
| ang_tree | 226,330 | 261.3 / 496.0 | 23.2 / 5.3 |
| ang_mcache | 73,110 | 100.2 / 444.7 | 28.9 / 8.7 |
| ang_reenc | 2,625 | 444.8 / 774.5 | 49.4 / 8.7 |

`ang_tree` (which contains `ang_mcache`) and `ang_mcache` are laid out with
an 8 KiB metadata cache (`McacheKiB` 8). `ang_tracker` has been placed but
not routed. It fails setup at the slow corner, at -680 ps with 8,608 failing
endpoints after the repair that follows the clock tree (`make
pnr-ang_tracker`, `doc/layout.rst`). `ang_tree` has changed since its
layout run and has not been laid out again.

Synthesized against the slow corner and timed before layout (`make synth`),
the default build has 1,136,330 cells with +54 ps setup and -0.23 ps hold
slack, and the minimal build 727,528 cells with +64 ps setup and +7 ps hold
slack. The worst setup path of the default build runs from the `m_axi` read
ID into the reader bits of the tracker's line-lock table. The hold path runs
from the MAC-bank tag row register of the 32 KiB cache into its macro's
write-data pin and is left to the hold repair of layout, where the 8 KiB
build of the same unit met hold. Synthesis's own estimate with wires misses
the clock by 4 ps in the default build. Both netlists pass `make gls` (reset
from unknown state, `bypass_smoke` and `xts_random`). All of these were run
on the RTL before the last change to the metadata-cache lookup's victim
search.

Line and branch coverage (`make coverage`, `doc/coverage.rst`) completed its
first full pass on the RTL before this revision's change to the metadata
cache's victim choice. It ran 80 cases in three Verilator builds (default,
minimal, and default with the 8 KiB metadata cache for the cases that need
it) and left out the one test then listed as failing. It counted 98.6 % of
lines and 96.5 % of branches, every unit at 90 % or more, and 37 of the 40
cover points hit. The three not hit are `command_queue_full`,
`failed_write_back_dropped` and `metadata_refetch`.

## Known issues

One test is listed as failing in `dv/known_failures.txt`:

- `test-top-sweep-table-fail`: `KEY_RETIRE` of a key ID that a table page's
  sweep does not hold waits until the sweep's line operations in flight have
  completed, because the command's fence counts every internal operation of
  the tracker. The specification says that `KEY_RETIRE` does not wait for a
  table page's sweep (review row 29). With memory answering, the wait is a
  few memory latencies. The rest of the test passes.

Other known weaknesses and checks not yet run:

- `ang_tracker` fails setup in layout at the slow corner (-680 ps after the
  repair that follows the clock tree, `make pnr-ang_tracker`). The failing
  groups run from `wr_line_i` through the page compare and intake arbiter to
  the write buffer and ready outputs, from `pad_rsp_i` into the crypto
  stage's metadata FIFO, and from entry state through the request picks to
  `data_rd_req_o`, `pol_req_o` and `ctr_req_o`. They need register stages in
  the RTL, which cost a cycle of latency. The group from the re-encryption
  read response was shortened after the layout run and has not been placed
  again.
- The tree bank of the metadata cache can show the same livelock as the MAC
  bank did before review row 32: a walk installs a counter block into the
  only clean way of a set whose other ways are dirty or pinned, and another
  install takes it before the parked operations replay. It has not been seen
  in a test. The MAC bank's unread order was also tried in the tree bank,
  and was taken out again because its runs had not finished at landing.
- An AES-128 step of the tracker that meets AES-256 keystreams or returning
  AES-256 reads on the same result cycle of the data lanes has no stated
  bound on its wait (Unit interfaces, ang_tracker).
- The counter-mode stream is limited by the tree's pipeline, which takes one
  operation a cycle, so most reads still wait for their counter after their
  data has returned.
- `test-top-sweep-random` once failed on two tracker assertions, before the
  tracker changes of an earlier revision. It has passed at seeds 1 to 20
  since and the failure was never reproduced, so its cause was not traced.
- The metadata share on `m_axi` AW is checked with protected writes in the
  traffic (`test-top-mdcap-share-writes`) only for waiting bypass writes. The
  ports do not show when a protected write's data AW is ready, so a waiting
  data request (tag 1) cannot be counted, and the bypass count starts only
  after every older protected write's own AW, which leaves the cap lightly
  exercised (at most three capped AWs in any 16).
- At the end of a test, a counter block in memory that does not pair with
  its MAC fails only when its MAC line was written after the block. Otherwise
  the MAC may still be in a dirty MAC line of the metadata cache, which has no
  flush command, and the block is counted as held on chip. Most tests with
  the 32 KiB cache write back no metadata, so the write-back checks of the
  default build are reached mainly by the tests with the 8 KiB cache.
- No case writes a counter-mode line under a key after the model has retired
  it, so the part of the counter-reuse check that keeps a retired key's
  counter uses until its slot takes a new key is not reached by the tests.
- The formal proofs of the order table, the line-lock table and the reorder
  buffer run at reduced sizes, and the tracker's use of the lock table is
  assumed there, not proved (`doc/formal.rst`).
- `make gls` runs the 32 KiB cache only and without cell or wire delays.
  Register bits that synthesis turned into constants are not checked from
  unknown state.
- `ang_tracker`, `ang_front`, `ang_mem`, `ang_policy` and `ang_regs` have no
  unit testbench of their own; they are tested at the top level and, in
  parts, by the formal proofs.
- A MAC line whose write-back fails twice goes back into the cache dirty, so
  a line that keeps failing logs a new type 6 at every later eviction.
- `make coverage` is outside CI because each of its three Verilator builds
  takes 80 to 95 minutes on a shared machine. No case reaches a full command
  queue, a drop from the failed-write-back buffer or a refetch after a
  failed metadata check, and the new cases of this revision have not been
  run in it.
- The simulator's threaded mode at times restarts itself under heavy machine
  load and then runs far slower or stalls, so every run uses one thread
  (`SIM_THREADS`). `make test` runs about 180 tests; on a 2-core machine CI
  may take over an hour.
