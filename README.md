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
formal-sim` (the same properties as concurrent assertions in the
simulator). Tests listed in `dv/known_failures.txt` are reported and do not
fail the run. Its last run, on a fresh clone, took 28 minutes on 8 cores
shared with a coverage run: 165 tests passed and the one listed test failed,
29 mutants were killed and one waived, and every proof and simulator run of
the formal properties passed.

Outside CI, `make coverage` builds the top-level testbench in Verilator for
both shipped builds and reports line and branch coverage and the cover points
(`doc/coverage.rst`); its two builds take about 40 minutes each, so it is
not part of CI. `make regress` runs the random top-level tests of the default
build over 20 seeds each (xts-random, bypass-random and counter-random; all
60 runs passed on the current RTL),
`make model` checks the two Murphi models of the metadata protocol and the
tracker pipeline (Debian package rumur, `doc/metadata_protocol.rst`), `make
pnr-<unit>` and `make eq-<unit>` lay out a unit and prove it equal to its RTL
(`doc/layout.rst`), and `make synth-unit` synthesizes and times one unit or
the whole top.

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
`ang_regs`, `ang_err`, `ang_mem`, `ang_tree` and `ang_reenc`) have not been
laid out again.

The whole top, synthesized against the slow corner and timed before layout
(`make synth-unit UNIT=ang_top FILES=rtl/ang_top.f`, default parameters,
1,133,274 cells) meets 425 MHz with +82 ps of setup slack, the worst path
running from the `m_axi` read ID into the tracker's read entries. Hold shows
-0.23 ps at one place, the pipeline register of the 32 KiB cache's MAC-bank
tag row that drives its macro's write-data pin directly. Hold is repaired
after the clock tree in layout, where the 8 KiB build of the same unit met
hold, but the 32 KiB build has not been laid out.

Line and branch coverage (`make coverage`, `doc/coverage.rst`) has not yet
completed a full pass. On 39 of its 65 runs, made on the RTL before the
sweep write retry and the bounded lane waits, it counted 97.1 % of lines and
94.4 % of branches, with the metadata cache at 85.5 % and the tree at 87.9 %
of branches, and 30 of the 40 cover points hit.

## Known issues

One test is listed as failing in `dv/known_failures.txt`, and it shows a
hang:

- `test-top-writeback-buffer-full` (8 KiB cache) hangs in its last step,
  six whole-page counter-mode reads of pages whose counter blocks failed
  their write-backs. Two sets of the MAC bank hold seven dirty MAC lines
  that carry only stored MAC fields and were never filled, plus one clean
  way. The victim choice prefers the clean way, so every MAC-line fill
  replaces the previous one before the counter reads parked on it replay,
  and the dirty lines are never written back to make room. The tree's
  victim choice must protect a fresh fill until a waiting read has used
  it, or pick a dirty way. The fault is in the tree and was exposed when
  the tracker's keystream launch path changed the timing of the reads.

Other known weaknesses and checks not yet run:

- `make coverage` is outside CI because its two Verilator builds take about
  40 minutes each. Its cases leave out the tests that need the 8 KiB metadata
  cache, so the cover points of metadata read errors, refetches, a full MSHR
  file and the failed-write-back buffer are not reached there (those
  behaviours are exercised by `test-top-meta-read-error`,
  `test-top-writeback-buffer-full` and `test-top-mcache-thrash` in the
  simulator).
- An AES-128 step of the tracker that meets AES-256 keystreams or returning
  AES-256 reads on the same result cycle of the data lanes has no stated
  bound on its wait (Unit interfaces, ang_tracker).
- The counter-mode stream is now limited by the tree's pipeline, which takes
  one operation a cycle, so most reads still wait for their counter after
  their data has returned.
- `ang_tracker` alone has +2 ps of setup slack before layout (`make
  synth-unit UNIT=ang_tracker FILES=rtl/tracker/tracker.f`), on the path
  from the re-encryption class's read response into the lane request, and
  it has never been laid out.
- `test-top-sweep-random` once failed on two tracker assertions, before the
  tracker changes of an earlier revision. It has passed at seeds 1 to 20
  since and the failure was never reproduced, so its cause was not traced.
- The metadata share on `m_axi` AW is checked only while the user traffic is
  bypass only (`test-top-sweep-share`, `test-top-mdcap-share`). The second
  test counts a bypass write as waiting 4 cycles later than its latencies
  alone give, because the hold of a bypass AW until its W beats are next is
  not visible at the ports.
- No test makes a line of a table page fail while the page is under sweep
  (review row 29).
- The formal proofs of the order table, the line-lock table and the reorder
  buffer run at reduced sizes, and the tracker's use of the lock table is
  assumed there, not proved (`doc/formal.rst`).
- The gate-level test of the synthesized netlist has not been run, and the
  minimal build was not synthesized again after the counter-mode changes.
- `ang_tracker`, `ang_front`, `ang_mem`, `ang_policy` and `ang_regs` have no
  unit testbench of their own; they are tested at the top level and, in
  parts, by the formal proofs.
- A MAC line whose write-back fails twice goes back into the cache dirty, so
  a line that keeps failing logs a new type 6 at every later eviction.
- `make test` runs about 170 tests; on a 2-core machine CI may take over an
  hour. `ang_tree_pipe` and `ang_tree_walk` are each just over 600 lines of
  logic.
