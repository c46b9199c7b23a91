Known issues
============

This is the one list of what remains open in the block: failing tests,
targets not met, waits whose bound is not a number of cycles, and checks
that were not run on the final RTL. Each entry gives the reason. Tests that
fail are also named in ``dv/known_failures.txt``, which keeps them out of the
pass count of ``make test``.

Open items
----------

- ``make ci`` is not shown to run within 90 minutes on 2 cores. On 8
  cores with no other run beside it, ``.ci/run`` of ``5c7211a`` took
  1,564 s, within the 30 minutes, and used 10,705 s of processor time,
  which two cores would need about 89 minutes for if both were kept busy.
  No two-core run was made on this revision (Run times of CI). Every
  default-build test spends about 25,000 cycles bringing up its keys,
  tables and pages through the engine's own commands, and the longest
  tests drive the traffic that their checks need.
- ``ang_tracker`` does not pass layout, because it misses setup at ``WC``,
  so ``make pnr`` fails. ``make pnr-ang_tracker`` on revision ``a89882e``
  (the check pad registered before the entries, the reorder buffer's own
  last select of the lane result, and the repairs timing each corner in a
  mode of its own) routed every net with no router DRC or antenna
  violation, met hold at both corners (+48.9 ps at ``WC``, +8.2 ps at
  ``BC``), every reset check at all 34,168 reset pins and setup at ``BC``
  (+171.2 ps), but missed setup at ``WC`` by -151.7 ps, with 530,382 cells
  after synthesis, 723,126 after layout and 63 macros. 170 ends miss at
  ``WC``, against 4,076 in the layout of ``c46a681`` run the same day
  (-237.9 ps). The worst paths run from the policy pick's round-robin state
  to ``pol_req_o`` (-151.7 ps, through the 112-way select of a tracker's
  page), from the lock table's freed entry to ``data_rd_req_o`` (-127.6 ps),
  from ``rd_line_i`` through the intake's choice to ``wr_beat_ready_o``
  (-118.6 ps) and the other readies of the line intake (-73.6 to -81.3 ps)
  and into the entries (-88.8 ps), from ``meta_rd_rsp_i`` into the retry
  count (-44.2 ps) and the entries (-33.0 ps), and to ``ctr_req_o``
  (-51.7 ps) and ``mac_req_o`` (-24.7 ps). Closing them needs further RTL
  changes on these paths. The routed netlist is not proved equal to its
  RTL. ``make eq-ang_tracker`` proves it in two steps: the routed netlist
  against the synthesized one passed in 37 s on the layout of ``c46a681``,
  but the RTL against the synthesized netlist had no answer within its
  memory budget of 8 GB (exit status 2 after 1,045 s). Neither step was run
  on the layout of ``a89882e`` (``doc/layout.rst``, Equivalence).
- ``make boundary`` over the ten units on the RTL of ``3db98c8`` met every
  split and every reset check (least +64 ps in ``ang_mem``). Hold across a
  unit boundary has no budget, and the check times without wires.
  ``pad_req_ready_o`` of ``ang_aes`` stays combinational through the pad
  lane's crypto share in the top, because the requesters count on the fixed
  pad latency, and the crypto share and the pad pick in the top hold logic
  that no unit's layout times.
- The release of ``rst_ni`` is timed as recovery and removal at every reset
  pin and as setup and hold where it gates a ready (review row 80). Every
  unit was laid out with it timed, routed every net with no router DRC
  violation and meets every reset check at both corners. Every unit but
  ``ang_tracker`` was also proved equal to its RTL (``doc/layout.rst``,
  Layouts of every unit but the tracker), and the tracker's reset figures are
  those of the first entry above. Of the other units, the least reset
  margins are removal +77.3 ps in ``ang_reenc`` at ``BC`` and recovery
  +330.1 ps in ``ang_tree`` at ``WC``, whose reset net is a chain of 18
  buffers of about 1,260 ps. No layout times the wiring of ``rst_ni`` from
  the pin of the block to the units.
- The layout and its report time each corner against the insertion delay
  of the unit's own tree at that corner. This rests on the tree of the block
  delivering the clock to every unit within the spread of the unit's own
  tree, which no layout checks, because the block is laid out one unit at a
  time. In the layouts that Layout lists for every unit but the tracker,
  made while the repairs timed both corners in one mode, ``ang_mem``
  (+3.3 ps, read beat) and ``ang_aes`` (+5.7 ps, read beat, and +7.0 ps on
  the integrity key) meet setup at ``WC`` by a few picoseconds. With a mode
  per corner in the repairs, ``ang_mem`` meets it by +7.4 ps and ``ang_aes``
  by +66.1 ps (Layout, Constraints). These newer layouts were not proved
  equal to their RTL and do not replace those of that table.
- A counter-mode read with counter and MAC hits returns its first beat
  exactly at the limit of 8 cycles over memory latency
  (``make test-top-counter-perf``), because the memory port's register
  takes a cycle. Bypass reads, B responses and metadata reads take that
  cycle too, with no target on them.
- ERR_POP is decoded in the APB setup phase, so the log pop relies on the
  APB rule that an access phase follows its setup phase with the same
  signals. Two assertions check the rule in simulation.
- ``make regress`` ran on the RTL of ``d2556bc`` at five seeds a group
  (``REGRESS_SEEDS`` and ``REGRESS_TREE_SEEDS`` set to 1 to 5, each group
  through ``REGRESS_ONLY``), and all 30 random runs passed. Seeds 2 and 3 of
  the page initialization and key retirement tests (24 targets) passed on
  the same RTL. The default counts of 20 and 100 seeds were not run on it.
- ``make model`` passed with the chained line-lock table in the pipeline
  model, with every cover point hit: the protocol model took 221 s and the
  pipeline model 195 s on a machine with a load average of 9 to 12. Neither
  model holds the intake hold (``ctr_crowded``) or the cap on user-write
  lock entries (``doc/metadata_protocol.rst``).
- ``make coverage`` on the RTL of revision ``06fb348`` has figures for the
  two shipped builds only: 96.7 % of lines and 93.2 % of branches in the
  default build without the small-cache runs, and 99.5 % and 97.8 % in the
  minimal build with its own exclusions. The small-cache build was not run,
  so the eight cover points that only its cases reach were not measured on
  this revision.
- The default build misses lines and branches on paths that a test could
  reach and no case drives, among them the commit-queue claim of the
  AES-128 turn in ``ang_tracker_launch``, the tree tops of the larger
  protected ranges, a walk slot that restarts as stale or overtaken, and the
  command engine's refusals (Coverage, Results). Its list of misses was
  sorted by unit but not settled point by point.
- Write-once lines of the minimal build are written at about 0.49 lines
  per cycle over a long stream, because each of the 32 write trackers is
  held for about 65 cycles over its MAC-line read.
  ``make test-top-write-once-perf-minimal`` measures 0.506 lines per cycle
  over 512 lines, whose first write falls at the start of a round of the 32
  trackers. The specification gives half a line per cycle as the most these
  lines can reach and sets no target on them.
- ``test-top-block-mac-fill`` fails (listed). The case it was written for, a
  counter block written back while its page's first MAC line has a fill
  outstanding (review row 16), no longer occurs in its traffic (0 of 349
  write-backs), because a fill now holds the counter block of its read.
  Review row 16 gives the argument that no traffic can reach the case any
  more, and the test's check that the case was reached fails.
- Every wait of a parked operation in the metadata cache has a turn, a
  reservation or a claim with a bound in grants (reads that find no MSHR,
  operations that find no walk slot, overflows that find no sweep context,
  walks that wait long in admission, installs that find no tree-line
  write-back slot, and MAC-line allocations that have waited 256 cycles for
  one of the two MAC-line write-back slots, at most 9 grants to others) or
  in cycles (a replay waiting at the issue stage, 116 cycles), review rows 44
  to 50, 53 and 55. A bound in grants is no number of cycles, because each
  grant lasts until memory answers work already in flight. The tests of the
  turns and of the MAC-line claim pass on the RTL before these rules as well
  (``test-tree-mac-claim`` measured a longest wait of 1,637 cycles before the
  claim and 502 after it), so the rules rest on their assertions and on the
  park proof (at 4 park entries).
- A walk's fetch keeps its cached MAC line from being a victim only until
  memory answers the read (review row 65). A MAC line that a store or block
  MAC allocates while such a fetch is outstanding stays marked as filling
  until the walk's fill, after its installs. While an allocation in the
  pipeline has a line as its victim, walks of that line are not admitted,
  even when the victim is clean.
- A first initialization takes the install token before its first drop and
  keeps it until it ends (review row 54), and no walk outside its group is
  admitted meanwhile. Its effect on traffic near a page initialization was
  not measured beyond the existing tests. While the token holder waits for a
  way, no hold starts (review row 66), except a read's kept walk hold moving
  to its fill and the MSHR reservation owner's fill, so the wait ends once
  the holds it found have ended. A read turned away meanwhile is offered
  again at the next walk, fill or write-back end and can be turned away by a
  later wait. The token passes in round robin over the walk slots, so a walk
  that waits for it sees at most 3 others take it (review row 68, proved at 2
  walk slots, a bound in grants). The holder's fill of its MAC line can still
  wait for new MAC-line holds, because the no-new-hold rule covers the tree
  bank only, so that wait has no bound (review row 69). An extension of the
  rule to the MAC bank was tried and made ``test-tree-write-errors`` fail with
  fault 2 before the fix of review row 71, and was not tried again after it.
  ``test-tree-mac-fill-hold``, written for the case, does not reach it and is
  listed in ``dv/known_failures.txt``.
  The rule stops walk holds and read fills across the whole cache during
  every refused install, and its cost in throughput was not measured beyond
  the tests. The owner's exemption came from reasoning and no test reaches
  it. The new hold assertions run in simulation only.
- An AES-128 XTS commit waiting on a full commit queue launches within 26
  cycles once the queue has room (review row 52). The queue drains only as
  fast as memory takes writes, which the engine does not bound. The bound is
  checked by assertions in simulation only.
- A MAC line in the failed-write-back buffer is written back again from it in
  round robin, at most one at a time (review rows 46 and 49). While memory
  keeps failing that write, the line stays, is retried after each pause of
  1,023 cycles, and reads that need to fill it wait for each retry. The
  specification gives no time by which a buffered line is retried. A retried
  read that refetches such a line after a fill takes the buffered fields
  dirty, so the line can be written back and logged again (seen as possible
  only with tampering). A walk whose probe of a block MAC is in flight when
  that MAC line enters the buffer can fetch the stale block MAC, which fails
  once and passes on the retry.
- An ``m_axi`` R or B that arrives after reset for a request issued before it
  is taken as the response of whatever request holds that ID. The
  specification makes it the integrator's rule that the memory controller is
  reset with the engine, and the engine has no guard.
- The counter-mode stream is limited by the tree's pipeline, which takes one
  operation a cycle, so most reads still wait for their counter after their
  data has returned.
- The metadata share on ``m_axi`` AW is checked with protected writes in the
  traffic (``test-top-mdcap-share-writes``) only for waiting bypass writes.
  The ports do not show when a protected write's data AW is ready, so a
  waiting data request (tag 1) cannot be counted, and the bypass count starts
  only after every older protected write's own AW, which leaves the cap
  lightly exercised (at most three capped AWs in any 16).
- ``test-top-mdcap-share`` counts a bypass AW as waiting at the memory port
  from its ``s_axi`` AW and first W beat, without the exclusion of the
  ``MDCAP`` description for a request held behind an older protected write
  in the one ``s_axi`` AW path. It passes because the intake holds user
  writes during the counter crowd only while it also holds a user read, and
  the test has no protected reads. A change that holds protected writes
  there without a read would make the test fail on traffic that the
  specification allows.
- At the end of a test, a counter block in memory that does not pair with its
  MAC fails only when its MAC line was written after the block. Otherwise the
  MAC may still be in a dirty MAC line of the metadata cache, which has no
  flush command, and the block is counted as held on chip. Most tests with
  the 32 KiB cache write back no metadata, so the write-back checks of the
  default build are reached mainly by the tests with the 8 KiB cache.
- ``test-top-retry-pass-pair`` makes the retried write of a sweep line and
  the retried read of a corrupted counter-mode line answer at ``m_axi`` at
  offsets of -5 to +5 cycles, once in the same cycle, and ``RETRY_COUNT``
  counts both each time. Whether the two passes fall in one cycle inside the
  engine cannot be seen at the ports.
- A walk whose check fails after another walk installed a line of its path
  starts over (review row 71), with no bound on how often this repeats while
  other walks go on installing lines of that path.
- The formal proofs run at reduced sizes, and the tracker's use of the lock
  table is assumed there. The held-line rule and the turns are proved one
  unit at a time, not through the wiring of ``ang_tree``. ``park_miss_bound``,
  the replay issue turn, the admission claim, the retried write-backs and the
  commit queue claim are not proved (``doc/formal.rst``). The walk admission
  proof did not finish at full size.
- ``make model`` holds the retried write-backs of buffered MAC
  lines, the MSHR reservation and the admission claim. It does not hold the
  walk-slot, context and write-back slot turns, the MAC-line slot claim or
  the first-initialization token (``doc/metadata_protocol.rst``).
- ``make gls`` runs the 32 KiB cache only and without cell or wire delays.
  Register bits that synthesis turned into constants are not checked from
  unknown state.
- A completion that needs no lane enters the completion timeline within 38
  cycles of its turn (review row 72), and a plain step waiting behind k
  others launches within about 40k cycles while each keeps its queue room.
  Each gap costs a full-rate read stream one lane slot, and the returning
  lines that the gap turns away are delivered later through the AES-128
  turns: beside a stream of one line a cycle, a ``TABLE_READ`` cost 12
  R beats over about 100 cycles and a walk 7
  (``test-top-plain-stream-walk-minimal``, whose stream measures 0.960 after
  the operations against the 0.95 it checks). The specification sets no
  limit on that cost. The bound is checked by assertions in simulation only.
- The B list picks a finished burst before 128 other picks have passed
  (review row 73), a bound in picks because each pick waits for the
  initiator to take its B. The per-ID order of the B list has no formal
  proof, only the simulation assertion ``border_id_order``.
- A user write that finds 120 user-write entries taken waits in the user
  holding register, and the user reads behind it wait with it, although
  their own entries are free. With the 60-cycle memory model a write stream
  holds about 90 entries, so no target is affected, but with a memory
  latency past about 130 cycles a full-rate write stream reaches the cap and
  the reads of other initiators then wait about one B latency at a time.
  With every B held, ``test-top-write-cap`` (also ``-minimal``) has 125
  writes taken on ``s_axi``, 96 of them at ``m_axi``, and of 64 reads sent
  behind them 4 taken and none at ``m_axi`` until the Bs return. The
  specification allows this, because it promises reads beside 32 writes
  in flight, not beside more. A separate holding register for reads would
  let them pass.
- Under MAC-line write-back pressure with 300-cycle memory (the
  long-latency phase of ``test-top-mac-wb-pressure`` and
  ``test-top-mac-wb-fail-pressure``), the slowest request can wait longer
  than the testbench's limit of 20,000 cycles. Over seeds 1 to 4
  (``TOP_SEED``) it takes 13,271 to 16,193 cycles in
  ``test-top-mac-wb-pressure`` and 17,654 to 21,277 in
  ``test-top-mac-wb-fail-pressure``. The latter fails at seed 4 (``make
  TOP_SEED=4 test-top-mac-wb-fail-pressure``) with a write and a read of one
  initiator still open after 20,000 cycles. CI runs seed 1, at which the
  two tests pass with 13,271 and 19,484 cycles. The specification gives no
  bound, so the failure at seed 4 is against the testbench's own limit.
  The wait comes from the user operations queued behind the tree's counter
  port, which ``CtrWaitLimit`` bounds at the intake, and a lower limit
  shortens it at the cost of counter-mode throughput (Unit interfaces,
  ang_tracker).
- One row of ``dv/coverage/exclusions_minimal.txt`` quotes a line whose
  text appears twice in ``ang_tracker_launch``, so the report cannot place
  it by its text and fails on it as ambiguous once its line moves. It must
  then be moved by hand.
- Deleting each of 72 reset assignments of state that software or the ports
  can see was tried one line at a time on copies of the RTL, against
  ``test-top-reg-warm-reset`` and six older top-level tests (register-map,
  reset, reset-mid-traffic, error-log, command-refusals, errors). Eight of
  these faults pass every test run: ``cfg_q.meta_cap`` and ``cmd_cfg_q``
  (``ang_regs``), ``cmd_q`` (``ang_regs_cmd``), ``key_size_q``
  (``ang_regs_keys``), ``int_rsp_valid_q`` and ``int_rsp_client_q``
  (``ang_tracker_resp``), ``report_lock_q`` (``ang_tree_wb``) and
  ``swept_q`` (``ang_tree_ctx``). Each is reloaded in the first cycle after
  reset or read only together with a bit that is reset, so no port is
  expected to show it, but this was argued from the RTL and not proved. In
  the runs of ``test-top-reg-warm-reset``, 46 of the caught faults failed on
  an unknown value that the four-state simulator keeps from the start, not
  on a value kept through a reset, so a two-state run (the coverage build)
  may not see them.
- ``ang_tracker``, ``ang_front``, ``ang_mem``, ``ang_policy`` and ``ang_regs``
  have no unit testbench of their own. They are tested at the top level and,
  in parts, by the formal proofs.
- ``ang_tree`` (931 lines), ``ang_tracker_ops`` (795), ``ang_mem`` (745)
  and ``ang_tree_walk`` (737) are over 600 lines with their ports,
  declarations, instance wiring and assertions, and were not split. Without
  those, about 90, 220, 400 and 340 lines of logic are left, counted by a
  line filter that was not committed.
- The simulator's threaded mode at times restarts itself under heavy machine
  load and then runs far slower or stalls, so every run uses one thread
  (``SIM_THREADS``).

Run times of CI
---------------

``.ci/run`` installs what it needs and runs ``make ci`` on a fresh clone.
The requirement is 30 minutes on 8 cores and 90 minutes on 2.

.. list-table::
   :header-rows: 1

   * - run
     - revision
     - cores
     - time
   * - ``.ci/run`` on a fresh clone
     - ``a9a5273``
     - 8, beside ``make coverage`` at lower priority with three jobs, the
       equivalence check of the tracker and other simulations, load
       average 10 to 13; passed
     - 3,280 s (55 minutes)
   * - ``.ci/run`` on a fresh clone
     - ``b500ba6``
     - 8, beside no other run; failed: every test passed but the seven
       listed, but mutant 23 was not run (its line had moved onto a text
       found twice) and the reorder buffer's proof and its two simulator
       runs failed (the harness left the buffer's new data ports open).
       ``62a0813`` mends both; on it ``make formal-tracker-rob
       formal-tracker-rob-cover`` and the two simulator runs pass, and the
       mutants and the whole CI run were not run again.
     - 4,172 s (70 minutes)
   * - ``.ci/run`` on a fresh clone
     - ``5d41312``
     - 8, beside the layout of ``ang_tracker``, its equivalence check and
       top-level simulations, load average 40 to 47
     - 3,853 s (64 minutes)
   * - ``.ci/run`` on a fresh clone
     - ``e3405a4``
     - 8, with no layout or synthesis beside it
     - 1,605 s (27 minutes)
   * - ``.ci/run`` on a fresh clone
     - ``377e1a6``
     - 8, beside the layouts of ``ang_tracker`` and five other units, the
       equivalence check of the tracker and synthesis of the top, load
       average 30 to 46
     - 2,481 s (41 minutes)
   * - ``.ci/run`` on a fresh clone
     - ``553577b``
     - 8, beside ``make synth``, ``make gls`` and ``make boundary-pins``
     - 1,693 s (28 minutes)
   * - ``.ci/run`` on a fresh clone
     - ``edadf5e``
     - 8, beside ``make coverage`` of three builds, ``make pnr`` and
       ``make synth``
     - 2,328 s (39 minutes)
   * - ``.ci/run`` on a fresh clone
     - ``5f2ab46``
     - 8, beside ``make coverage`` of three builds at lower priority
     - 1,473 s (25 minutes)
   * - ``.ci/run`` on a fresh clone
     - ``edadf5e``
     - 2 (``taskset -c 0,1``), other jobs kept on the other six cores
     - 3,952 s (66 minutes)
   * - ``.ci/run`` on a fresh clone, empty ``HOME``
     - ``5c7211a``
     - 8, beside no other run
     - 1,564 s (26 minutes)

The run of ``5c7211a`` passed 254 tests with the two listed tests failing
(``top-block-mac-fill`` and ``tree-mac-fill-hold``), elab, 30 killed
mutants with one waived, all 36 proofs and all 24 simulator runs of the
formal properties. Its steps took 97 s (lint), 1,238 s (tests), 9 s (elab),
91 s (mutants) and 129 s (proofs).

The run of ``5d41312`` passed every test but the seven listed
(``tree-mac-fill-hold``, ``top-block-mac-fill``, ``top-capped-turns``,
``top-lock-stride``, ``top-lock-stride-minimal``, ``top-full-in-flight`` and
``top-full-in-flight-minimal``), elab, 29 killed mutants with one waived,
all 36 proofs and all 24 simulator runs of the formal properties. Its steps
took 136 s (lint), 3,307 s (tests), 10 s (elab), 290 s (mutants) and 110 s
(proofs). It ran over the limit of 30 minutes on a machine whose other jobs
held most of its cores, so it does not show the time of a run on eight free
cores, and no run on a quiet machine or on two cores was made on this
revision. The later commits change the tracker's macro placement script,
which no CI step runs, and documents.

The run of ``e3405a4`` passed 246 tests with the five listed tests failing
(``tree-mac-fill-hold``, ``top-block-mac-fill``, ``top-capped-turns``,
``top-lock-stride`` and ``top-lock-stride-minimal``), elab, 29 killed mutants
with one waived, all 36 proofs and all 24 simulator runs of the formal
properties. Its steps took 104 s (lint), 1,208 s (tests), 12 s (elab), 177 s
(mutants) and 104 s (proofs). No two-core run was made on this revision.
The later commits that change the R merge of ``ang_front``, the key store
and lane start of ``ang_aes``, the constraints and the layout report were
not given a CI run. On revision ``1218e0d`` ``make test JOBS=3`` passed 246
tests with the same five listed tests failing, and ``make lint`` and
``make elab`` passed. Mutants and proofs were not run on it.

The run of ``377e1a6`` passed 234 tests with the two listed tests failing
(``top-block-mac-fill`` and ``tree-mac-fill-hold``), elab, 29 killed mutants
with one waived, all 34 proofs and all 22 simulator runs of the formal
properties. Its steps took 124 s (lint), 1,916 s (tests), 10 s (elab), 303 s
(mutants) and 127 s (proofs). It ran over the limit of 30 minutes, on a
machine whose other jobs held more than five of its eight cores and, for a
time, all but 1 GB of its memory, so it does not show the time of a run on
eight free cores. No run on a quiet machine or on two cores was made on this
revision. Commits after ``377e1a6`` change documents, the tracker's layout
scripts and one shared task of two tree unit tests, which were run again
after it (``test-tree-install-hold`` passes and ``test-tree-mac-fill-hold``
fails as listed, each with the figures of the CI run).

The run of ``553577b`` passed 227 tests with the two listed tests failing,
elab, 29 killed mutants with one waived, all 34 proofs and all 22 simulator
runs of the formal properties. Its steps took 110 s (lint), 1,287 s
(tests), 9 s (elab), 186 s (mutants) and 100 s (proofs). No two-core run was
made on this revision; the two-core run of ``edadf5e`` below had 222 tests.
Later commits of this revision change only documents.

The eight-core run of ``edadf5e`` ran beside a full ``make coverage``, the
layout of the tracker and synthesis of the top, which kept the machine's load
average between 14 and 54, so it took longer than the run of ``5f2ab46``,
which had 208 tests and lighter company. Its steps took 128 s (lint), 1,654 s
(tests), 23 s (elab), 325 s (mutants) and 198 s (proofs). The two-core run of
the same revision, pinned to two cores from its start while every other job
of the machine was kept on the other six, took 126 s (lint), 3,331 s
(tests), 8 s (elab), 378 s (mutants) and 109 s (proofs).

The simulator keeps a second thread busy beside every run that may use more
than one processor, so each run is held to one processor of its own and one
build thread (``tools/README.rst``). Side by side on a shared machine, with
the same test started once as before and once held to one processor, the
processor time fell as follows.

.. list-table::
   :header-rows: 1

   * - test
     - before
     - held to one processor
   * - ``xts_random``, default build
     - 94 s
     - 60 s
   * - ``sweep_init_first``, default build
     - 359 s
     - 238 s
   * - ``errors``, minimal build
     - 28 s
     - 18 s
   * - ``bypass_smoke``, default build
     - 32 s
     - 12 s

Held to one processor, ``make -j3`` on revisions ``a4e3b94`` and
``725e045`` gave these processor times for single tests: 6 s for
``tree-random`` and ``tree-random-small``, 17 to 28 s for each of the ten
minimal-build and AES-256 tests run, 41 to 58 s for 12 tests of the default
build (among them ``top-xts-random``, ``top-counter-random`` and
``top-sweep-traffic``), 64 to 118 s for ``top-mcache-thrash``,
``top-capped-turns``, ``top-perf``, ``top-replay-subtree-root``,
``top-metadata-pressure``, ``top-dirty-evict``, ``top-lock-order``,
``top-counter-tamper``, ``top-lanes-mixed-aes`` and ``top-stride-pressure``,
138 to 150 s for ``top-mac-buffer-retry``, ``top-lock-order-counter`` and
``top-mac-wb-pressure``, and 238 s for ``top-sweep-init-first``. Counted by
group (41 tree tests of the default build at about 62 s, 40 with the 8 KiB
cache at about 88 s, 54 other tests of the default build at about 55 s, 61
of the minimal build at about 20 s and the unit tests at about 400 s in
all), the test step takes about 10,700 s of processor time, against about
27,700 s (3,463 s on 8 cores) in the run of ``b500ba6``. That is about 23
minutes on 8 cores and about 93 minutes on 2 for the test step alone. With
the other steps (about 720 s of processor time for the mutants, whose 30
runs took 255 s with three jobs) a two-core run would take about 105
minutes, so the two-core limit is not met. No full ``make test`` and no CI
run were made on these revisions. The longest test,
``top-sweep-init-first``, spends most of its time in 3,048 counter-mode
writes that bring 24 lines to minor 127 before the races begin.

The run of ``5a9dfae`` passed 252 tests with the two listed tests failing
(``tree-mac-fill-hold`` and ``top-block-mac-fill``), elab, 29 killed
mutants with one waived, all 36 proofs and all 24 simulator runs of the
formal properties, with four jobs (``CI_JOBS=4``) beside the tracker's
equivalence check. Its steps took 108 s (lint), 2,660 s (tests), 7 s
(elab), 148 s (mutants) and 105 s (proofs), 3,028 s in all. No two-core run
was made on this revision. Later commits change documents only.

The run of ``12f6293`` passed 250 tests with the two listed tests failing
(``tree-mac-fill-hold`` and ``top-block-mac-fill``), elab, 29 killed
mutants with one waived, all 36 proofs and all 24 simulator runs of the
formal properties. It ran with four jobs (``CI_JOBS=4``) beside the
tracker's layout and equivalence check, a load average of 10 to 13, and its
steps took 127 s (lint), 3,043 s (tests), 8 s (elab), 142 s (mutants) and
91 s (proofs), 3,411 s in all, so it does not show the time of a run on
eight free cores. No two-core run was made on this revision. Later commits
change documents and take ``top-capped-turns``, which passed in that run,
off the known failures.

The run of ``a9a5273`` passed 231 tests with the five listed tests
failing (``tree-mac-fill-hold``, ``top-block-mac-fill``,
``top-capped-turns``, ``top-full-in-flight`` and
``top-full-in-flight-minimal``), elab, the mutants and the proofs. Its steps
took 184 s (lint), 2,702 s (tests), 13 s (elab), 186 s (mutants) and 195 s
(proofs), and the whole run used 14,437 s of processor time. Seeds 2 and 3
of the page initialization and key retirement tests no longer run in CI
(``make regress``). On two cores that processor time gives about
120 minutes, so neither the limit of 30 minutes on 8 cores nor that of
90 minutes on 2 is shown to be met. No run on a quiet machine or on two
cores was made on this revision. Later commits of this revision change
documents, the coverage exclusions and the tracker's layout scripts, which
no CI step runs.

Tests start longest first (``TOP_LONG`` in ``dv/top/top.mk``), and the unit
tests last, so that no long test starts while the others are ending. The
mutant runs end each test at its first error or failed assertion
(``FIRST_ERROR=1``).

Coverage is not part of ``make ci``. By the build and run times measured on
revision ``edadf5e`` it would add about 11 minutes on 8 cores and 32 on 2 for
the two shipped builds, which would take the two-core run from 66 to about
98 minutes, over the limit of 90 (Coverage, Place in CI). The runs of
revision ``7df6522`` took three to four times the processor time of those of
``edadf5e``, so the addition is now larger.
