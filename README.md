# Angrboda-IME

Angrboda-IME is an inline memory encryption and integrity engine for one
DDR5 subchannel. It sits between the coherent fabric and one memory
controller, with 512-bit AXI4 ports on both sides and an APB4 register port,
and runs on one clock (425 MHz target on ASAP7).

```
                 +-------------------------------------------------------------+
  s_axi  ------> | ang_front ---- bypass ------------------------> ang_mem     | ------> m_axi
  (AXI4 sub)     |   |  decode, split, per-ID order                  ^  ^       |  (AXI4 mgr)
                 |   v                                               |  |       |
                 | ang_tracker -- data lines ------------------------+  |       |
                 |   |  |  |   line locks, RMW, reorder buffer          |       |
                 |   |  |  +-- MAC lines (uncached path) --------------+       |
                 |   |  +----- ang_aes  (4 data lanes, pad lane, keys)         |
                 |   +-------- ang_mac  (GHASH, tags)                           |
                 |   ang_policy (page and policy caches, walker)               |
                 |   ang_err (containment, error log)                          |
  apb    ------> | ang_regs (registers, keys, command queue)  ------> irq_o    |
                 +-------------------------------------------------------------+
```

The tree (`ang_tree`), the metadata cache (`ang_mcache`) and re-encryption
(`ang_reenc`) are not built yet.

## Documents

- `doc/interface.rst`: the specification of everything seen at the ports and
  registers.
- `doc/units.rst`: the contracts between units.
- `doc/design_review.rst`: review findings, their fixes and the tests that
  cover them.
- `sw/ang_ime_regs.h`: the register header for software.
- `doc/metadata_protocol.rst`: the rules of the metadata protocol as the
  models check them.
- `doc/layout.rst`: the layout flow and its results.
- `tools/README.rst`: which tool runs each step, and their versions.

## Building and testing

The test command, which continuous integration runs, is

    make ci

It runs `make lint` (Verilator -Wall and slang on both shipped builds),
`make test` (unit and top-level tests in the simulator and in Verilator),
`make elab` (no latch, combinational loop, undriven or multiply driven net)
and `make mutants` (one-line faults of every built unit, each against the
test named in `dv/mutants/mutants.tsv`). It takes about 7 minutes on 8
cores.

Outside CI, `make model` checks the two Murphi models of the metadata
protocol and the tracker pipeline (it needs the Debian package rumur, and
takes 3 to 4 minutes; see `doc/metadata_protocol.rst`), `make pnr-<unit>`
and `make eq-<unit>` lay out a unit and prove it equal to its RTL
(`doc/layout.rst`), and `make synth-unit` synthesizes and times one unit or
the whole top.

## Features

Built and exercised by the top-level tests in the two builds without the
tree (`EnableTree = 0`, with `EnableAes256` 1 and 0):

- bypass of every address outside the protected range and the metadata
  region, with per-ID order kept across the bypass and protected paths;
- the full AXI4 subordinate: INCR, WRAP and FIXED bursts, narrow sizes,
  strobes, W before AW, refusal of illegal bursts and of the table and
  metadata regions;
- XTS pages (AES-128 and AES-256, 64 key slots), bypass-mode pages in the
  default build, and write-once pages with address-bound MACs and written
  flags;
- read-modify-write of partial and narrow writes, the line-lock table with
  reserved ways for walks, sweeps and commands and one shared entry for the
  reads of a line, a 96-line reorder buffer and B only after every line's
  memory B;
- page and policy caches with a four-walk table walker, table lines under an
  address-bound MAC;
- the register block with write-only key slots, the integrity key, the
  command queue (page initialization, table reads and writes, invalidation,
  key retirement), the 16-entry error log, containment, fail fast and the
  interrupt;
- MAC checks retried once, poison on `RUSER[0]`, memory error handling.

Not built yet: the counter tree, the metadata cache and re-encryption
(`ang_tree`, `ang_mcache`, `ang_reenc`). The default build elaborates and is
linted, but until those units land it refuses counter-mode pages and keeps
write-once and table lines in the minimal build's form.

## Measured results

Each figure names the make target that measured it. Targets are the
requirements' figures, measured with a 60-cycle memory model and no
backpressure, in the minimal build and in the build with AES-256 (both
without the tree).

| figure | target | measured | make target |
|---|---|---|---|
| XTS reads, R beats per cycle, AES-128 / AES-256 | at least 0.95 | 1.000 / 1.000 | `make test-top-perf`, `make test-top-perf-aes256` |
| XTS writes, W beats per cycle, AES-128 / AES-256 | at least 0.95 | 1.000 / 1.000 | same |
| first read beat over memory latency, XTS AES-128 / AES-256 | at most 14 / 18 cycles | 14 / 18 | same |
| XTS reads of one line from four initiators, R beats per cycle, AES-128 / AES-256 | at least 0.95 | 1.000 / 1.000 | `make test-top-hot-read-minimal`, `make test-top-hot-read-aes256-notree` |
| write-once lines, lines per cycle, write / read | half a line per cycle (stated by the specification) | 0.504 / 0.502 | `make test-top-write-once-perf-minimal` |
| counter regions, user data share; first beat with hits | at least 60 %; at most 8 cycles | not measured: counter mode is not built | |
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

`ang_tracker` has not been laid out. The whole top, synthesized against the
slow corner and timed before layout, meets 425 MHz in both shipped
parameter sets: +12 ps setup and +5 ps hold with the default parameters
(`make synth-unit UNIT=ang_top FILES=rtl/ang_top.f`) and +91 ps setup and
+9 ps hold in the minimal build (the same with
`PARAMS='-GEnableTree=0 -GEnableAes256=0'`). Both worst paths start at the
`m_axi` read ID, which reaches the data lanes and the line-lock releases in
the same cycle. Units whose RTL changed after their layout run (`ang_aes`,
`ang_policy`, `ang_regs`, `ang_tracker`, small changes) have not been laid
out again.

## Known issues

- The counter tree, the metadata cache and re-encryption are not built, so
  counter-mode pages are refused in both builds and the counter-region
  targets are not measured.
- `test-top-write-once-perf` fails: in the default build, where the written
  flags of write-once lines are kept in the counter tree, write-once writes
  run at 0.056 lines per cycle against the half line per cycle that the
  specification states. The minimal build reaches 0.504.
- `test-top-page-init-xts` fails: `PAGE_INIT_FIRST` of an XTS page under
  read and write traffic on that page can hang the engine.
  `test-top-page-init-write-once` passes at its seed but hangs at seed 2 for
  the same reason.
- The Verilator builds of the AES unit testbench (`test-aes-verilator`,
  about 3 minutes) and of the top-level testbench
  (`test-top-xts-random-verilator`, over 20 minutes) run only under
  `make coverage-runs`, outside continuous integration. Line and branch
  coverage, formal proofs and the gate-level test of the synthesized netlist
  are not set up yet.
- `ang_tracker`, `ang_front`, `ang_mem`, `ang_policy` and `ang_regs` have no
  unit testbench of their own; they are tested at the top level.
- The pipeline model has one reader, so the shared read entries of the
  line-lock table are checked only in simulation.
