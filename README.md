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
then `make test` (unit and top-level tests in the simulator, default build
first, then the minimal build), `make elab` (no latch, combinational loop,
undriven or multiply driven net) and `make mutants` (30 one-line faults over
every unit, each against the test named in `dv/mutants/mutants.tsv`), and
last `make formal` (28 SymbiYosys proofs and reachability checks of the
FIFO, skid buffer, arbiter, write ID pool, front-end order table, line-lock
table, reorder buffer, the metadata cache's MSHR file, the admission of
verify walks and the lines held for parked operations) and `make
formal-sim` (the same properties as concurrent assertions in the simulator,
20 runs). Every step runs, and the failed ones are named at the end, with
each step's time. `CI_JOBS` (by default the number of cores) sets the jobs
of the tests and mutants. Tests listed in `dv/known_failures.txt` are
reported and do not fail the run.

| run | revision | cores | time |
|---|---|---|---|
| `.ci/run` on a fresh clone | `edadf5e` | 8, beside `make coverage` of three builds, `make pnr` and `make synth` | 39 minutes (2,328 s) |
| `.ci/run` on a fresh clone | `5f2ab46` | 8, beside `make coverage` of three builds at lower priority | 25 minutes (1,473 s) |
| `.ci/run` on a fresh clone | `edadf5e` | 2 (`taskset -c 0,1`), other jobs kept on the other six cores | 66 minutes (3,952 s) |
| `make ci` steps one after the other on a fresh clone | `315a1e5` | 2 (`taskset -c 2,3`), other jobs on the other cores | 51 minutes |

After these runs, a change that names a page's MAC line and the MAC-line
allocating operations once in the tree package, with no change of
behaviour, was checked by `make lint`, `make elab`, all 45 tree unit tests,
six top-level tests of the metadata cache, `make formal` and `make
formal-sim`, but not by a full CI run.

The eight-core run on the final RTL and tests of this revision passed 222
tests with the one listed test failing, elab, 29 killed mutants with one
waived as equivalent, and all 28 proofs and 20 simulator runs of the formal
properties. Its steps took 128 s (lint), 1,654 s (tests), 23 s (elab),
325 s (mutants) and 198 s (proofs). It ran beside a full `make coverage`, the
layout of the tracker and synthesis of the top, which kept the machine's load
average between 14 and 54, so it took longer than the run of the previous
revision, which had 208 tests and lighter company. The two-core run of the
same revision, pinned to two cores from its start while every other job of
the machine was kept on the other six, passed the same checks in 3,952 s:
126 s (lint), 3,331 s (tests), 8 s (elab), 378 s (mutants) and 109 s
(proofs). The two-core run of revision `315a1e5`, with 195 tests, took 51
minutes.

Coverage is not part of `make ci`. By its measured build and run times it
would add about 11 minutes on 8 cores and 32 on 2 for the two shipped builds,
which would take the two-core run of this revision from 66 to about 98
minutes, over the limit of 90, and two runs of CI on two cores with coverage
inside did not finish
(`doc/coverage.rst`, Place in CI). `make coverage` is run in full on the
final RTL of each revision that changes RTL, and its figures are below.

Outside CI, `make coverage` builds the two shipped builds and the default
build with the 8 KiB metadata cache in Verilator, runs the cases of each and
reports lines, branches and cover points (`doc/coverage.rst`);
`make coverage-shipped` runs the two shipped builds only.
`make regress` runs the random top-level tests: xts-random and bypass-random
at seeds 1 to 20 in the default build, and counter-random and sweep-random
at seeds 1 to 100 in the default build and in the default build with the
8 KiB metadata cache, each target named with its build and seed. `make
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
  strobes, W beats offered before their AW (held with WREADY low until
  the AW is taken), refusal of illegal bursts and of the table and
  metadata regions;
- XTS pages (AES-128 and AES-256, 64 key slots), and write-once pages with
  address-bound MACs;
- counter-mode pages (default build): AES-CTR under a 64-bit major and 7-bit
  minors, a 56-bit Carter-Wegman MAC per line, split counters covered by an
  8-ary tree of up to eight in-memory levels with the root on chip, verify
  walks that stop at the first cached node, lazy updates with eager counter
  advance, and write-backs that commit a parent only after its children;
- a 32 KiB, 8-way, write-back metadata cache in SRAM macros with two banks,
  16 MSHRs, per-field dirty bits on MAC lines, lines held for the operations
  parked on them until those replay, turns for parked operations at the
  MSHRs, walk slots, sweep contexts, tree-line write-back slots and the
  issue stage, a claim on the MAC-line write-back slots after a long wait,
  MAC lines kept from eviction while a walk fetches them, an install token
  that a first initialization holds to its end, and a failed-write-back
  buffer for counter blocks, nodes and MAC lines, whose MAC lines are
  written back again from it;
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
  keystreams beside it), each with a bounded wait for the data lanes, and
  AES-128 lane steps that take turns against AES-256 lane traffic, with a
  queue claim for a commit that meets a full commit queue;
- page and policy caches with a four-walk table walker;
- the register block with write-only key slots, the integrity key, the
  command queue (page initialization, table reads and writes, invalidation,
  key retirement that waits for sweeps of its key and not for sweeps of
  table pages), the 16-entry error log,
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
| write-once lines, lines per cycle, write / read, default build | half a line per cycle | 0.527 / 0.509 | `make test-top-write-once-perf` |
| first beat of an AES-128 XTS read beside AES-256 writes and counter-mode bursts, over memory latency from its AR | at most 26 cycles (14 plus the lane turn's 12, unit contract) | 24 | `make test-top-lane-turn` |
| first beat of an AES-128 XTS read beside an AES-256 read stream while the commit queue is full | at most 26 cycles (unit contract) | 23 | `make test-top-commit-turn-full` |
| whole-page sweep, idle page / under traffic on the page | none stated | 962 / 1,061 cycles | `make test-top-sweep-time` |
| data lanes, issue to result, AES-128 / AES-256 | 11 / 15 cycles (unit contract) | 11 / 15 | `make test-aes-seed1` |
| pad lane, AES-128 / AES-256 | 12 / 16 cycles | 12 / 16 | `make test-aes-seed1` |
| GHASH and tag | 2 cycles, one line per cycle | 2, one per cycle | `make test-mac-seed1` |

Layout at 425 MHz on ASAP7, unit by unit, every net routed, no router DRC
violation, worst slack after extraction at the slow (WC) and fast (BC)
corners, from one `make pnr` run on the final RTL of this revision
(`make -k pnr-ang_tracker pnr eq`), each unit but `ang_tree` proved equal
to its RTL by `make eq-<unit>` in the same run; the proof of `ang_tree` had
not finished when this revision landed (details in `doc/layout.rst`):

| unit | cells after layout | setup WC / BC (ps) | hold WC / BC (ps) |
|---|---|---|---|
| ang_aes | 375,851 | 78.4 / 395.3 | 45.4 / 7.5 |
| ang_mac | 139,161 | 340.4 / 907.0 | 14.2 / 9.5 |
| ang_front | 35,334 | 400.5 / 674.8 | 23.0 / 9.3 |
| ang_mem | 43,774 | 201.5 / 506.4 | 20.1 / 8.5 |
| ang_policy | 31,256 | 309.1 / 1,158.4 | 18.3 / 9.8 |
| ang_regs | 21,453 | 251.3 / 597.8 | 34.5 / 9.4 |
| ang_err | 6,143 | 938.5 / 1,233.3 | 34.2 / 9.4 |
| ang_tree | 266,322 | 164.4 / 438.3 | 23.1 / 7.8 |
| ang_mcache | 76,048 | 43.1 / 415.0 | 30.5 / 9.1 |
| ang_reenc | 2,625 | 444.8 / 774.5 | 49.4 / 8.7 |

`ang_tree` (which contains `ang_mcache`) and `ang_mcache` are laid out with
an 8 KiB metadata cache (`McacheKiB` 8). `ang_tracker` does not pass layout.
On this revision's RTL (`make pnr-ang_tracker`, run as the first unit of one
`make pnr` run) its slack after global routing and its repair is -148 ps
over 103 endpoints at the slow corner, at `lane_issue_valid_o`, and the
detailed route leaves 2,465 violations beside its macros, so extraction
stops on shorts and no timing after extraction or equivalence check
exists. This revision drives `data_rd_req_o` from a register and keeps the
tracker's core 15 um inside its pins, and the router's violations no longer
lie along the die edges. Synthesis of the tracker
alone meets the clock with +171 ps (`make synth-unit UNIT=ang_tracker
FILES=rtl/tracker/tracker.f`).

Synthesized against the slow corner and timed before layout (`make synth`)
on the final RTL of this revision, the default build has 1,166,329 cells
with +206 ps setup slack and a hold slack that rounds to 0 ps (-0.23 ps),
and the minimal build 730,371 cells with +322 ps setup and +5 ps hold
slack. The worst setup path of the default build runs from `m_axi_rid_i`
into the lane start flags of `ang_aes`. The hold path runs from the MAC-bank
tag row register of the 32 KiB cache into its macro's write-data pin and is
left to the hold repair of layout, where the 8 KiB build of the same unit
met hold. Both netlists pass `make gls` (reset from unknown state,
`bypass_smoke` and `xts_random`, whose counts of `m_axi` requests by class
equal those of the RTL at the same seed), `doc/gate_level.rst`.

Line and branch coverage (`make coverage`, `doc/coverage.rst`) was measured
in full on the final RTL of this revision (`edadf5e`): three Verilator
builds side by side (2,041 to 2,200 s each on a loaded machine) and 112
runs, all passed, with `top-block-mac-fill` left out as a known failure.

| build | lines | branches | target |
|---|---|---|---|
| default | 98.6 % | 95.9 % | 90 % each |
| minimal, with its own exclusions | 99.7 % | 98.1 % | 90 % each |
| minimal, without them | 97.2 % | 91.6 % | 90 % each |
| all three builds together | 99.5 % | 97.5 % | none stated |

All 40 cover points were hit; 8 of them only by cases of the 8 KiB cache
build, which are listed in `doc/coverage.rst`. The minimal build's own
exclusions leave out 39 lines and 103 branches of counter-mode, sweep,
keystream and AES-256 paths that it elaborates but can never enter, each
with its reason.

## Known issues

One test is listed as failing in `dv/known_failures.txt`:

- `test-top-block-mac-fill`: the case it was written for, a counter block
  written back while its page's first MAC line has a fill outstanding (review
  row 16), no longer occurs in its traffic (0 of 343 write-backs), because a
  fill now holds the counter block of its read. Review row 16 gives the
  argument that no traffic can reach the case any more. The check that the
  case was reached fails. Spreading its traffic over all 96 pages first found
  the hang of review row 43, which is fixed.

Other known weaknesses and checks not yet run:

- `ang_tracker` fails layout (see Measured results): -148 ps setup after
  global routing at `lane_issue_valid_o`, and 2,465 router violations beside
  its macros. The path runs from `data_rd_rsp_valid_i` to
  `lane_issue_valid_o`, from input to output, and needs the returning
  tracker's fields selected by the response tag. A register on it would add
  a cycle to the first XTS read beat (15 and 19 cycles, over the limits),
  unless a new read's memory request left at its `rd_line` handshake, which
  has not been built. The macro placement of the tracker is automatic; the
  other units with many macros have placements of their own.
- Every wait of a parked operation in the metadata cache has a turn, a
  reservation or a claim with a bound in grants (reads that find no MSHR,
  operations that find no walk slot, overflows that find no sweep context,
  walks that wait long in admission, installs that find no tree-line
  write-back slot, and MAC-line allocations that have waited 256 cycles for
  one of the two MAC-line write-back slots, at most 9 grants to others) or
  in cycles (a replay waiting at the issue stage, 116 cycles), review rows
  44 to 50, 53 and 55. The bounds in grants do not fix a number of cycles,
  because each grant lasts until memory answers work already in flight. The
  tests of the turns and of the MAC-line claim pass on the RTL before these
  changes as well (`test-tree-mac-claim` measured a longest wait of 1,637
  cycles before the claim and 502 after it), so the rules rest on their
  assertions and on the park proof (at 4 park entries).
- A MAC-line allocation whose dirty victim a walk is fetching is refused
  until the walk installs that line (review row 56). No check or proof
  bounds that wait. While a MAC-line allocation in the pipeline has a line
  as its victim, walks are not admitted, even when the victim is clean.
- A first initialization now takes the install token before its first drop
  and keeps it until it ends (review row 54, the deadlock of deep trees that
  share one set, `test-tree-deep-set`), and no walk outside its group is
  admitted meanwhile. Its effect on traffic near a page initialization was
  not measured beyond the existing tests. A new hold on a cached block can
  start while the token holder waits, so that wait has no bound in cycles.
  A walk that starts over during its installs now gives back the child
  count of its last installed line, which no test reaches. A trial version
  of the write-back slot turn, not kept, once hung `test-tree-range36-seed5`
  on another held line in a traffic without first initializations. That
  hang was not traced, and no path to it was found on this RTL.
- An AES-128 XTS commit waiting on a full commit queue launches within 26
  cycles with queue room (review row 52), and the queue drains only as fast
  as memory takes writes, which the engine does not bound. The bound is
  checked by assertions in simulation only.
- A MAC line in the failed-write-back buffer is written back again from it
  in round robin, at most one at a time (review rows 46 and 49). While memory
  keeps failing that write, the line stays, is retried after each pause of
  1,023 cycles, and reads that need to fill it wait for each retry. The
  specification gives no time by which a buffered line is retried. A retried
  read that refetches such a line after a fill takes the buffered fields
  dirty, so the line can be written back and logged again (only seen as
  possible with tampering). A walk whose probe of a block MAC is in flight
  when that MAC line enters the buffer can fetch the stale block MAC, which
  fails once and passes on the retry.
- An `m_axi` R or B that arrives after reset for a request issued before it
  is taken as the response of whatever request holds that ID. The
  specification makes it the integrator's rule that the memory controller
  is reset with the engine; the engine has no guard.
- No directed test sends two writes to one write-once line from different
  IDs at the same time, so the rule of which one counts as the second rests
  on the line-lock order.
- The counter-mode stream is limited by the tree's pipeline, which takes one
  operation a cycle, so most reads still wait for their counter after their
  data has returned.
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
- No test reaches two retry passes in one cycle, the case in which
  `RETRY_COUNT` lost a count before the previous revision.
- The formal proofs run at reduced sizes, and the tracker's use of the lock
  table is assumed there. The held-line rule and the turns are proved one
  unit at a time, not through the wiring of `ang_tree`; `park_miss_bound`,
  the replay issue turn, the admission claim, the retried write-backs and
  the commit queue claim are not proved (`doc/formal.rst`). The walk
  admission proof did not finish at full size.
- The seeded regression (`make regress`, 440 runs) was not run on this
  revision's final RTL. On the RTL at the start of this revision it was
  stopped after 65 runs, all passed (xts-random and bypass-random at seeds
  1 to 20 and counter-random at seeds 1 to 25, default build), when the
  metadata cache's RTL changed; on the RTL of the previous revision's start
  402 of 440 runs had passed and none failed.
- `make model` passes on this revision (the protocol model in 155 to
  256 s, the pipeline model in 22 to 25 s, every cover hit). The protocol
  model now holds the retried write-backs of buffered MAC lines, the MSHR
  reservation and the admission claim; it does not hold the walk-slot,
  context and write-back slot turns, the MAC-line slot claim or the
  first-initialization token (`doc/metadata_protocol.rst`). `make gls`
  runs the 32 KiB cache only and without cell or wire delays. Register bits that synthesis turned into constants are not
  checked from unknown state.
- `ang_tracker`, `ang_front`, `ang_mem`, `ang_policy` and `ang_regs` have no
  unit testbench of their own; they are tested at the top level and, in
  parts, by the formal proofs.
- The equivalence proof of `ang_tree`'s routed netlist on this revision's
  RTL (`make eq-ang_tree`) had run 1,620 s of its 3,600 s budget without an
  answer when this revision landed, so the unit has no equivalence result
  on this RTL.
- `ang_tree` (904 lines) and `ang_tracker_ops` (793) are over 600 lines,
  but what they hold beyond about 100 and 350 lines of logic is ports,
  declarations and instance wiring. `ang_tree_walk` has 641 lines with its
  ports and assertions.
- `ang_tree_turn`, `ang_tree_wb_turn` and `ang_tree_mac_claim` repeat one
  core (one owner at a time, granted in round robin, with a grant-count
  check); one parameterized module could serve all three.
- The simulator's threaded mode at times restarts itself under heavy machine
  load and then runs far slower or stalls, so every run uses one thread
  (`SIM_THREADS`).
