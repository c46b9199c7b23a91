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
- `doc/layout.rst`: the layout flow and its results.
- `sw/ang_ime_regs.h`: the register header for software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Building and testing

The test command, which continuous integration runs, is

    make ci

It runs `make lint` (Verilator -Wall and slang on both shipped builds),
`make test` (unit and top-level tests in the simulator and in Verilator,
default build first, then the minimal build), `make elab` (no latch,
combinational loop, undriven or multiply driven net) and `make mutants` (30
one-line faults over every unit, each against the test named in
`dv/mutants/mutants.tsv`; 29 are killed and one is waived as equivalent).
Tests listed in `dv/known_failures.txt` are reported and do not fail the
run. It took 22 minutes on 8 cores shared with other work (150 tests
passed, 4 listed failures).

Outside CI, `make regress` runs the random top-level tests of the default
build over 20 seeds each (xts-random, bypass-random and counter-random; all
60 runs passed at their last run), `make model` checks the two Murphi
models of the metadata protocol and the tracker pipeline (Debian package
rumur, `doc/metadata_protocol.rst`),
`make pnr-<unit>` and `make eq-<unit>` lay out a unit and prove it equal to
its RTL (`doc/layout.rst`), and `make synth-unit` synthesizes and times one
unit or the whole top.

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
  the sweep's progress;
- default-build write-once lines whose written state is their minor, and
  table lines under a counter-mode tag;
- read-modify-write of partial and narrow writes, the line-lock table with
  reserved ways for walks, sweeps and commands and one shared entry for the
  reads of a line, a 96-line reorder buffer and B only after every line's
  memory B;
- page and policy caches with a four-walk table walker;
- the register block with write-only key slots, the integrity key, the
  command queue (page initialization, table reads and writes, invalidation,
  key retirement), the 16-entry error log, containment, fail fast, the
  counter source and the interrupt;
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
| counter-mode page streams, two reads per write, user beats per cycle | at least 0.60 | 0.500 (missed) | `make test-top-counter-perf` |
| write-once lines, lines per cycle, write / read, minimal build | half a line per cycle (stated by the specification) | 0.504 / 0.502 | `make test-top-write-once-perf-minimal` |
| write-once lines, lines per cycle, write / read, default build | half a line per cycle | 0.527 / 0.529 | `make test-top-write-once-perf` |
| whole-page sweep, idle page / under traffic on the page | none stated | 969 / 1,068 cycles | `make test-top-sweep-time` |
| data lanes, issue to result, AES-128 / AES-256 | 11 / 15 cycles (unit contract) | 11 / 15 | `make test-aes-seed1` |
| pad lane, AES-128 / AES-256 | 12 / 16 cycles | 12 / 16 | `make test-aes-seed1` |
| GHASH and tag | 2 cycles, one line per cycle | 2, one per cycle | `make test-mac-seed1` |

Layout at 425 MHz on ASAP7, unit by unit, every net routed, no router DRC
violation, worst slack after extraction at the slow (WC) and fast (BC)
corners, each measured by `make pnr-<unit>` and proved equal to its RTL by
`make eq-<unit>` (details in `doc/layout.rst`):

| unit | cells after layout | setup WC / BC (ps) | hold WC / BC (ps) |
|---|---|---|---|
| ang_aes | 373,498 | 74.3 / 394.3 | 6.1 / 6.0 |
| ang_mac | 139,161 | 340.4 / 907.0 | 14.2 / 9.5 |
| ang_front | 35,188 | 434.1 / 641.2 | 18.7 / 9.5 |
| ang_mem | 43,521 | 137.8 / 478.5 | 18.8 / 8.9 |
| ang_policy | 30,865 | 494.6 / 1,178.1 | 19.9 / 9.3 |
| ang_regs | 21,005 | 168.4 / 565.4 | 24.2 / 9.6 |
| ang_err | 6,130 | 928.5 / 1,275.5 | 50.7 / 9.9 |
| ang_tree | 226,330 | 261.3 / 496.0 | 23.2 / 5.3 |
| ang_mcache | 73,110 | 100.2 / 444.7 | 28.9 / 8.7 |
| ang_reenc | 2,489 | 456.8 / 775.1 | 49.5 / 9.3 |

`ang_tree` (which contains `ang_mcache`) and `ang_mcache` are laid out with
an 8 KiB metadata cache (`McacheKiB` 8). `ang_tracker` has not been laid out.
Units whose RTL changed after their layout run (`ang_aes`, `ang_policy`,
`ang_regs`, `ang_err`, and `ang_tree` after its last pipeline
change) have not been laid out again.

The whole top, synthesized against the slow corner and timed before layout
(`make synth-unit UNIT=ang_top FILES=rtl/ang_top.f`, default parameters,
1,114,093 cells) meets 425 MHz with +52 ps of setup slack, the worst path
running from the `m_axi` read ID into the tracker's counter path. Hold shows
-0.23 ps at one place, the pipeline register of the 32 KiB cache's MAC-bank
tag row that drives its macro's write-data pin directly. Hold is repaired
after the clock tree in layout, where the 8 KiB build of the same unit met
hold, but the 32 KiB build has not been laid out. The minimal build was not
synthesized again after the counter-mode changes.

## Known issues

- Counter-mode page streams reach 0.500 user beats per cycle against the
  0.60 target (`test-top-counter-perf`). The tracker launches one action a
  cycle and a counter-mode line needs two (keystream and check or commit),
  so read trackers are held long after their data returns.
- `test-top-mdcap-share` fails because of the test: it counts bypass reads
  that wait in the front end behind protected reads, which the specification
  does not count as waiting at the memory port. The memory port's own
  assertion of the share passes. The test has to drive the metadata load
  without protected reads on AR before it can show the share at the port.
- Sweeps: sweep lines look their policy up like user lines instead of
  taking the key ID from the sweep context (review row 21), so
  `KEY_RETIRE` can complete while its key's page is half swept
  (`test-top-sweep-retire`) and a contained key ID stops its own sweep
  (`test-top-sweep-tamper-contain`). `test-top-sweep-random` failed on two
  tracker assertions under random bursts to a page under sweep before the
  last tracker changes and passes since, but the cause was not traced. Sweep memory traffic uses the data class of the memory port, not
  the re-encryption class. Page initialization waits for a sweep of its
  page (or group), but for `PAGE_INIT_FIRST` a write to a sibling page that
  overflows in the few cycles between that check and the counter step can
  still start a sweep just before the group's counters are reset. No test
  covers that window.
- Review row 25 has no test of its own yet, row 20 is covered only by hot
  reads mixed with writes, and the pipeline model has one reader, so shared
  read entries of the line-lock table are checked only in simulation.
- Line and branch coverage and formal proofs are not set up. The Verilator
  builds of the AES, tree and top-level testbenches run only under
  `make coverage-runs`. The gate-level test of the synthesized netlist and
  `ang_tracker`'s layout have not been run.
- `ang_tracker`, `ang_front`, `ang_mem`, `ang_policy` and `ang_regs` have no
  unit testbench of their own; they are tested at the top level.
