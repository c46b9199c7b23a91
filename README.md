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
- `doc/known_issues.rst`: the known issues, one list, and CI run times.
- `sw/ang_ime_regs.h`: the register header for software.
- `tools/README.rst`: which tool runs each step, and their versions.

## Building and testing

The test command, which continuous integration runs, is

    make ci

It runs `make lint` (Verilator -Wall and slang on both shipped builds),
`make test` (unit and top-level tests in the simulator, the longest
top-level tests first, then the rest of the default build, the minimal
build and the unit tests), `make elab` (no latch, combinational loop,
undriven or multiply driven net), `make mutants` (31 one-line faults, 30
drawn by `dv/mutants/draw.py` and one reported against the suite, each
against the test named in `dv/mutants/mutants.tsv` and ended at its first
error), `make formal` (SymbiYosys proofs) and `make formal-sim` (the same
properties as concurrent assertions in the simulator). Every step runs, and
the failed ones are named at the end with each step's time. `CI_JOBS` sets
the jobs, and each simulation is held to one processor of its own
(`tools/README.rst`). Tests listed in `dv/known_failures.txt` are reported
and do not fail the run. CI run times are in `doc/known_issues.rst`.

Outside CI: `make coverage` (lines, branches and cover points of three
builds, `doc/coverage.rst`), `make regress` (the random top-level tests at
many seeds, and seeds 2 and 3 of the page initialization and key
retirement tests, which CI runs at seed 1 only), `make model` (the Murphi models, Debian package rumur,
`doc/metadata_protocol.rst`), `make pnr` and `make eq` (layout and
equivalence unit by unit, `doc/layout.rst`), `make boundary` and
`make boundary-pins` (unit port paths against the unit boundary budgets,
and pins of the block that reach another unit, `doc/layout.rst`),
`make synth-unit`, and
`make synth` and `make gls` (the whole top for both builds and its netlists
in simulation, `doc/gate_level.rst`). `tools/README.rst` names the tool
that runs each step.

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
  MAC lines kept from eviction while memory answers a walk's fetch of them,
  an install token that a first initialization holds to its end and that
  passes in round robin over the walk slots, with no new hold in the tree
  bank starting while its holder waits for a way, walks started over when a
  line of their path was installed by another walk after their probe, and a
  failed-write-back
  buffer for counter blocks, nodes and MAC lines, whose MAC lines are
  written back again from it;
- re-encryption sweeps of overflowed pages in two contexts, served against
  the sweep's progress, run under the key ID and key size kept in their
  context, with their memory traffic on the re-encryption class under the
  metadata share, and with sweep reads and writes retried once after a
  memory error;
- default-build write-once lines whose written state is their minor, and
  table lines under a counter-mode tag;
- read-modify-write of partial and narrow writes, a fully associative
  line-lock table of 256 entries in pools for user operations, walks, sweeps
  and commands, with one shared entry for the reads of a line and the
  holders of a line granted in turn, a 96-line reorder buffer and B only
  after every line's memory B;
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
  handling, metadata write-backs retried once;
- every `m_axi` R beat and B response registered at the memory port before
  any unit uses it, and no `s_axi` or APB input pin reaching a unit other
  than the one that owns the port.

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
| first read beat over memory latency, isolated XTS reads between bursts of mixed modes, reordered and gapped R beats and `s_axi` R backpressure, AES-128 / AES-256 | at most 14 / 18 cycles | 14 / 18 | `make test-top-read-burst-mix` (14 in `-minimal`) |
| XTS lines at a 4 KiB stride over 64 pages, one-line reads / one-line writes / four-line reads / 16-line writes, beats per cycle | at least 0.95 | 1.000 / 0.998 / 1.000 / 1.000 | `make test-top-lock-stride` (also `-minimal`) |
| XTS line operations in flight at random lines of 32 warm pages, memory holding every response, reads / writes | 64 / 32 (sizes driven to full, stated by the specification) | 64 / 32 in each of four rounds | `make test-top-full-in-flight` (also `-minimal`) |
| the same for 96 lines that share one set index of 32 (crafted), reads / writes | 64 / 32 | 64 / 32 | `make test-top-one-set-in-flight` (also `-minimal`) |
| XTS one-line writes / reads of 512 different random lines of 32 warm pages, beats per cycle, four draws | at least 0.95 | 0.998 / 1.000 in every draw | `make test-top-random-line-writes`, `make test-top-random-line-reads` (also `-minimal`) |
| the same for 512 lines that share one set index of 32 (crafted), writes / reads | at least 0.95 | 0.998 / 1.000 | `make test-top-one-set-stream` (also `-minimal`) |
| XTS reads of one line from four initiators, AES-128 / AES-256 | at least 0.95 | 1.000 / 1.000 | `make test-top-hot-read` |
| first read beat over memory latency, counter mode with hits | at most 8 cycles | 8 | `make test-top-counter-perf` |
| counter-mode page streams, two reads per write, user beats per cycle | at least 0.60 | 0.710 | `make test-top-counter-perf` |
| write-once lines, lines per cycle, write / read, minimal build | half a line per cycle (stated by the specification) | 0.506 / 0.502 (about 0.49 written over a long stream, `doc/known_issues.rst`) | `make test-top-write-once-perf-minimal` |
| write-once lines, lines per cycle, write / read, default build | half a line per cycle | 0.528 / 0.509 | `make test-top-write-once-perf` |
| first beat of an AES-128 XTS read beside AES-256 writes and counter-mode bursts, over memory latency from its AR | at most 26 cycles (14 plus the lane turn's 12, unit contract) | 25 | `make test-top-lane-turn` |
| first beat of an AES-128 XTS read beside an AES-256 read stream while the commit queue is full | at most 26 cycles (unit contract) | 23 | `make test-top-commit-turn-full` |
| whole-page sweep, idle page / under traffic on the page | none stated | 982 / 1,045 cycles | `make test-top-sweep-time` |
| data lanes, issue to result, AES-128 / AES-256 | 10 / 14 cycles (unit contract) | 10 / 14 | `make test-aes-seed1` |
| pad lane, AES-128 / AES-256 | 11 / 15 cycles | 11 / 15 | `make test-aes-seed1` |
| GHASH and tag | 2 cycles, one line per cycle | 2, one per cycle | `make test-mac-seed1` |

Layout at 425 MHz on ASAP7, unit by unit, worst slack after extraction at
the slow (WC) and fast (BC) corners, each corner timed against the insertion
delay of its own clock tree (`doc/layout.rst`). The release of `rst_ni` is
timed as recovery and removal at every reset pin, and as setup and hold
where it gates a ready. Each unit below was laid out with `make pnr-<unit>`
on the revision given, routed every net with no router DRC violation, and
was proved equal to its RTL with `make eq-<unit>`.

| unit | revision | cells after layout | setup WC / BC (ps) | hold WC / BC (ps) | recovery / removal WC (ps) |
|---|---|---|---|---|---|
| ang_front | `1623d65` | 40,574 | 51.5 / 208.0 | 74.2 / 9.0 | 1,278.1 / 141.5 |
| ang_mem | `ec4f2b8` | 47,043 | 3.3 / 158.9 | 77.2 / 9.5 | 1,371.3 / 158.5 |
| ang_aes | `ac628d9` | 383,979 | 5.7 / 251.3 | 67.1 / 7.6 | 952.7 / 246.1 |
| ang_mac | `1218e0d` | 140,271 | 116.3 / 622.6 | 75.4 / 10.0 | 1,488.9 / 136.4 |
| ang_reenc | `1218e0d` | 2,669 | 95.4 / 354.3 | 75.6 / 9.9 | 1,400.6 / 83.1 |
| ang_err | `1218e0d` | 6,136 | 497.9 / 818.2 | 75.7 / 9.3 | 1,482.7 / 117.9 |
| ang_regs | `1218e0d` | 21,553 | 83.5 / 256.8 | 72.5 / 8.5 | 936.8 / 133.9 |
| ang_policy | `1218e0d` | 31,189 | 226.9 / 502.2 | 75.4 / 8.7 | 1,273.2 / 152.7 |
| ang_mcache | `1218e0d` | 71,228 | 124.6 / 504.5 | 75.0 / 9.0 | 785.6 / 314.2 |
| ang_tree | `1218e0d` | 268,155 | 46.3 / 296.6 | 67.0 / 5.5 | 330.1 / 199.1 |

`ang_tree` (which contains `ang_mcache`) and `ang_mcache` are laid out with
an 8 KiB metadata cache (`McacheKiB` 8). `make pnr` lays out every unit and
proves the routed netlist of each unit whose layout passes, going on past a
failed unit and failing at the end. The layouts in the table were made
before the layout's repairs timed each corner in a mode of its own, and were
not made again with the present flow, except `ang_mem`, `ang_front` and
`ang_aes`, which passed with it on the RTL of `c46a681` but were not proved.
`make pnr-ang_tree` on `c46a681`, with the earlier flow, passed again
(+46.3 ps setup at WC).

`ang_tracker` does not pass layout, so `make pnr` fails.
`make pnr-ang_tracker` on revision `a89882e` routes every net with no router
DRC or antenna violation and meets hold (+48.9 ps at WC, +8.2 ps at BC),
every reset check and setup at BC (+171.2 ps), but misses setup at WC by
-151.7 ps on 170 ends (from the policy pick to `pol_req_o`, and on other
port paths of the lock table, the line intake and the metadata response),
with 723,126 cells after layout. The same target on `c46a681` missed by
-237.9 ps on 4,076 ends. The routed netlist is not proved equal to its RTL:
of the two steps of `make eq-ang_tracker`, the RTL against the synthesized
netlist had no answer within its memory budget (`doc/layout.rst`, Layout of
ang_tracker and Equivalence; `doc/known_issues.rst`).

Synthesized against the slow corner and timed before layout (`make synth`)
on the RTL of `a89882e`, with the reset release timed, the default build has
1,263,930 cells with +249.8 ps setup slack, a hold slack of -0.2 ps,
recovery +1,609.6 ps and removal +24.8 ps, and the minimal build 799,233
cells with +297.5 ps setup and +3.2 ps hold slack. On the RTL of `3db98c8`
the default build's hold path of -0.2 ps ran from the MAC-bank tag row
register of the 32 KiB cache into its macro's write-data pin, which is left
to the hold repair of layout, where the 8 KiB build of the same unit met
hold. The path was not traced again on `a89882e`. The netlists of `3db98c8`
pass `make gls` (reset from unknown state, `bypass_smoke` and `xts_random`,
whose counts of `m_axi` requests by class equal those of the RTL at the
same seed), `doc/gate_level.rst`. `make gls` was not run on `a89882e`.

`make boundary-pins` passed on the synthesized default top of `3db98c8`: no
input pin of the block reaches a unit other than the one that owns its port
(1,340 input bits; only APB select, enable and write reach `apb_pready_o`
and `apb_pslverr_o`, pin to pin inside `ang_regs`). `make boundary` over the
ten units on the same RTL found no path over its budget, listed or not, and
no missed reset check. The least margin is +64 ps (`ang_mem`, write
response), and +135 ps in `ang_tracker` (line intake).

Line and branch coverage was measured in full with `make coverage` on the
RTL of revision `7df6522`, in three Verilator builds and 122 runs. Every run
passed, and three known failures were left out.

| build | lines | branches | target |
|---|---|---|---|
| default | 98.6 % | 96.1 % | 90 % each |
| minimal, with its own exclusions | 99.8 % | 97.8 % | 90 % each |
| minimal, without them | 97.5 % | 92.4 % | 90 % each |
| all three builds together | 99.4 % | 97.9 % | none stated |

All 40 cover points were hit, 8 of them only by cases of the 8 KiB cache
build (Coverage, Results).

On the RTL of `06fb348` the two shipped builds measured
96.7 % of lines and 93.2 % of branches in the default build, without the
runs of the 8 KiB cache build, which were not made, and 99.5 % and 97.8 %
in the minimal build with its own exclusions. 40 of the 48 cover points
were hit, the other 8 being those that only the 8 KiB cache cases reach
(`make coverage`, Coverage, Results).

## Known issues

The open items, one line and a reason each, are listed in
`doc/known_issues.rst`.
