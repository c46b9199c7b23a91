Coverage
========

Line and branch coverage of the RTL is collected in Verilator from the
top-level testbench, because the simulator of the flow counts neither. The
testbench is built three times, once for each shipped build and once for the
default build with the 8 KiB metadata cache. Each build is shared by all of
its cases, and each case is chosen at run time with ``+test=<case>``.

Collection
----------

``make coverage`` builds ``tb_top`` from ``dv/top/tb.f`` with
``--coverage-line`` and ``--coverage-user`` in three parameter sets:

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Build
     - Parameters
     - Cases
   * - ``default``
     - ``-GEnableTree=1 -GEnableAes256=1``
     - ``TOP_TREE``, the first seed of ``TOP_TREE_SEEDED``, and the base
       cases whose paths change with the tree
   * - ``minimal``
     - ``-GEnableTree=0 -GEnableAes256=0``
     - ``TOP_BASE`` and the first seed of ``TOP_SEEDED``
   * - ``small_cache``
     - ``-GEnableTree=1 -GEnableAes256=1 -GMcacheKiB=8``
     - ``TOP_TREE_SMALL``

The case lists are those of ``dv/top/top.mk``, and the ``small_cache`` build
takes the parameters of ``top_small_cache`` there. Its cases rely on metadata
being evicted before the attacker acts, so they run with the 8 KiB cache as
they do in the simulator. The cache size is a parameter that sizes the
cache's arrays, so these cases cannot run in the default build with a
run-time choice, and the third build stays. The base cases of the default
build are errors, read and write errors, the error log, write-once lines,
register rules, the table race, reset and random state.

The cover points of ``dv/coverage/ang_cover_points.sv`` are bound into
``tb_top`` in these builds only. The builds take ``TOP_VERILATOR_FLAGS`` of
``dv/top/top.mk`` (assertions on, variables started from random values) and
the configuration file ``dv/coverage/coverage.vlt``, which turns coverage off
in the testbench, the reference model and the S-box functions (see
Exclusions). The generated C++ is split into files and functions of at most
20,000 statements (``COV_SPLIT``) and compiled file by file over ``COV_JOBS``
jobs (4 by default). Verilator's grouping of these files into one unit per
job is turned off with ``--output-groups 0``. Run-time code is compiled at
``-O1`` (``COV_OPT``) and the code that runs once at ``-O0``. At ``-O0`` the
tree cases ran more than five times longer. ``make coverage`` makes
``COV_PARALLEL_BUILDS`` builds at a time (one by default), and the runs then
take ``COV_RUN_JOBS`` (by default ``COV_JOBS``) at a time.

Each case runs in its own process and writes its own coverage file. A run
counts only when it exits cleanly, prints the testbench's pass line and
leaves its coverage file, so a failing check, a crash, a hang cut off by the
time-out (``COV_TIMEOUT``, one hour) or a missing run fails the target before
any figure is reported. Each run's log ends with Verilator's report of its wall
time and processor time.
``verilator_coverage`` merges the runs of each build and then the three
builds. Tests listed in ``dv/known_failures.txt`` are left out until they
pass, because a failing run fails the target, and the report names every run
left out this way.

Counting
--------

Only files under ``rtl/`` are counted, grouped by unit directory. A line is a
source line inside a procedural block that Verilator marks with a line point.
Continuous assignments carry no points, so they are not counted. A branch is
an arm of an ``if`` (the implicit ``else`` included) or of a ``?:`` inside a
procedural block, or an item of a ``case``.

The target is 90 % of lines and 90 % of branches in every build, each build
judged on the code it contains. A build below the target fails ``make
coverage`` after the report is printed. The table of units merges the three
builds, and there a line or branch counts as hit when any specialization of
its module hits it in any build.

``dv/coverage/report.py`` prints the table of units, the exclusions, the
cover points with their counts per build, the runs left out as known
failures, the figures of each build and the target result. It also writes
every line and branch not hit to ``holes.txt`` in the build folder, and
those of each shipped build after its own exclusions to
``holes-<build>.txt``.

Cover points
------------

The cover points are cover properties in ``dv/coverage/ang_cover_points.sv``,
which observe the design through hierarchical references and never drive it.
Points under the tree exist only in the two builds with the tree. Every
point must be hit in some build, or be listed with its reason in the table
below. A point that is not hit and not listed fails the target, and a listed
point that is hit is reported so that the table can be corrected.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Behaviour reached
   * - ``logged_<type>``
     - An error of each of the 14 types enters the log (or finds it full)
   * - ``log_full_drop``
     - An event is dropped because the log holds 16 entries
   * - ``command_<name>``
     - Each of the seven commands completes with ``OK``
   * - ``command_queue_full``
     - The command queue holds 8 commands
   * - ``read_poisoned``
     - A read beat returns with poison set
   * - ``read_refused``, ``write_refused``
     - A burst that breaks an AXI4 rule is answered with DECERR
   * - ``interrupt``
     - ``irq_o`` is asserted
   * - ``data_mac_retry_passed``
     - A data MAC check fails once and passes on its retry
   * - ``read_trackers_full``, ``write_trackers_full``
     - Every user read tracker (64) or write tracker (32) is busy
   * - ``metadata_share_capped``
     - The metadata share holds back the metadata and re-encryption reads
       while a bypass or data read waits on ``m_axi`` AR
   * - ``minor_overflow``
     - A minor counter overflows and a sweep starts
   * - ``sweep_contexts_busy``
     - Both sweep contexts are busy
   * - ``metadata_refetch``
     - A metadata line that failed its check is fetched again
   * - ``metadata_read_error``
     - A metadata fetch gets an error response
   * - ``metadata_retry_passed``
     - A metadata check or fetch passes on its retry
   * - ``mshrs_full``
     - All 16 MSHRs of the metadata cache are busy
   * - ``write_back_failed_twice``
     - A write-back fails on its retry and its line moves to the failed
       write-back buffer
   * - ``failed_write_back_hit``
     - A lookup is served from the failed write-back buffer
   * - ``failed_write_back_dropped``
     - A line is dropped because the failed write-back buffer is full

The points in the table below are reached by cases of ``TOP_TREE_SMALL``,
which run in the small-cache build only, so the two shipped builds need not
hit them.
The table holds the points that the two shipped builds of revision
``06fb348`` did not hit (see Results). The report judges a listed point over
all three builds, so it prints each of these points as listed but hit
whenever the small-cache build reaches it, as it did on revision
``7df6522``. A row is removed once a case of a shipped build reaches its
point.

.. list-table:: Cover points not hit in the shipped builds
   :header-rows: 1
   :widths: 34 66

   * - Cover point
     - Cases that reach it (8 KiB cache)
   * - ``write_back_failed_twice``
     - ``writeback-error``, ``mac-writeback-twice``
   * - ``failed_write_back_hit``
     - ``mac-buffer-retry``
   * - ``failed_write_back_dropped``
     - ``writeback-buffer-full``, ``write-back-dropped``
   * - ``logged_meta_write``
     - ``writeback-error``
   * - ``metadata_refetch``
     - ``metadata-refetch``
   * - ``metadata_read_error``
     - ``meta-read-error``, ``node-meta-errors``
   * - ``metadata_retry_passed``
     - ``meta-read-error``
   * - ``logged_tree``
     - ``counter-tamper``, ``node-tamper``

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one range of lines a
row, as ``<file>:<first>[-<last>]``, the text of the first line in double
quotes, and the reason. A row without the text or a reason, or naming a whole
file, is refused. Every line and branch point in the range, and every line of
a branch arm that starts in it, is left out of both counts. The report lists
rows that match no point.

A row follows its code when the RTL moves. If its first line no longer holds
the quoted text, the row is placed on the one line of its file that does, and
its last line moves by the same number of lines. The report lists every row
moved this way, so that the file can be brought up to date. A row whose text
is no longer in its file is stale, and a row whose text is on several lines of
its file is ambiguous. Both are named with their row number, and the report
fails before it prints any figure, because a row that cannot be placed is
never dropped. The text is matched as a substring of the line, so a row must
quote enough of its line to be unique once it moves.

Exclusions of one build
~~~~~~~~~~~~~~~~~~~~~~~

The minimal build elaborates the procedural code of the counter mode, the
tree, sweeps, keystreams and AES-256 keys, but a parameter or a tie-off of
its top rules these paths out. Their points are left out of the minimal
build's figure by the rows of ``dv/coverage/exclusions_minimal.txt``, which
are read for that build's target only. The table of units and the default
build keep them, because the default build reaches them. A row is written
only where the build provably cannot enter the path, and its reason names
the parameter or tie-off that rules it out (``EnableTree`` or
``EnableAes256`` at 0, or a signal that the top or the unit ties to a
constant without the tree).

Rows have the format of ``exclusions.txt``, with one addition. The first
line can be followed by the name of one arm (``:if``, ``:elsif``, ``:else``,
``:case``, ``:cond_then`` or ``:cond_else``), and then only that arm of the
first line is left out, with its own lines and every point on the lines
below it in the range. This leaves out the unreachable arm of a branch whose
other arm is reached. An ``if`` that is followed by ``else if`` carries its
taken arm as ``elsif``, and the last ``if`` of a chain carries the taken arm
as ``if`` and the final ``else``, written or not, as ``else``, all on the
line of that ``if``. A ``?:`` carries ``cond_then`` and ``cond_else`` on
the line that Verilator gives it, which for an expression over two lines is
the second one.

A row of this file claims that the build never reaches its points, so the
report fails if the build hits any point that the rows leave out. Points hit
only before the first reset, from the random initial state, count as hit.
Such an arm cannot be excluded, and it counts as hit although it is never
entered after reset (two are named under Results).

The rule moves a range as a whole, so it cannot see an arm that has grown or
shrunk. A moved row is therefore written back by hand with the first and last
line of its arm, so that the range covers the same arm and no more. Where the
branch itself has changed, the reason is checked again against the new code,
and the new range is checked against
``holes-minimal.txt`` in the build folder, which lists every line and branch
that the minimal build misses after its exclusions. A range that takes in a
reached point is refused by the check above. Rows are kept on the line of
the ``if``, ``case`` item or ``?:`` of the excluded arm, because those lines
move least. One row stands on a line whose text appears twice in its file
(``end else if (keystream_load) begin`` in ``ang_tracker_launch``). It holds
while its line stays put, and is reported ambiguous as soon as it moves.

Ranges of the RTL can also be kept out of the builds by ``coverage_off``
lines in ``dv/coverage/coverage.vlt``. Each one needs its lines and a comment
with the reason directly above it, or the report refuses the file, and the
report prints every such range with its reason. There is one:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Range
     - Reason
   * - ``rtl/aes/ang_aes_sbox.sv:22-86``
     - The field arithmetic and basis changes of the S-box are fixed
       functions of one byte. They are inlined and their loops unrolled into
       each of the S-box copies, so their points made 85 % of the coverage
       increments of the generated code. The S-box's two direction branches
       (lines 91 to 101) stay counted. The range also holds the check of the
       basis tables, which runs only at elaboration.

Build time
----------

The figures below are processor seconds of the default build, measured
object by object on an eight-core machine that other work kept at a load of
40 to 70, with at most four jobs for these builds. Processor time is given
because wall time on that machine was two to five times longer and varied
with the load. Before is the configuration of the previous revision, in which
the generated C++ was compiled file by file for the measurement. After is the
present one, measured in ``make coverage``.

.. list-table:: Default build, processor seconds
   :header-rows: 1
   :widths: 46 27 27

   * - Part
     - Before
     - After
   * - Verilator passes (elaboration to C++)
     - 147
     - 120
   * - generated C++ of the design, run-time code at ``-O1``
     - 882 (112 MB)
     - 705 (93 MB)
   * - generated C++ of the design, code run once at ``-O0``
     - 172 (72 MB)
     - 142 (58 MB)
   * - testbench classes
     - 135 (2.6 MB)
     - 132 (2.2 MB)
   * - reference model classes
     - 22
     - 24
   * - Verilator runtime, precompiled header and main
     - 47
     - 44
   * - DPI-C model (``-O2``)
     - 0.4
     - 0.4
   * - C++ total
     - 1,259
     - 1,046

No single Verilator pass dominates. The largest in the earlier build were the
C++ emitter (14 s) and the DFG, ordering and scheduling passes (5 to 6 s
each). The minimal build takes 91 s in Verilator and 854 s of C++.

The long builds of the previous revision came from Verilator's grouping of
output files. Since Verilator 5.036 the generated files are concatenated into
as many units as there are build jobs, and each unit is compiled at ``-O1``
on one core. With four jobs the run-time units held 22 to 26 MB of generated
code each. In a trial of that grouped build on the loaded machine, none of
the four units had finished after seven minutes, and the trial was stopped.
The same code compiled file by file takes 705 processor seconds in all. The
steps and their effects:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Step
     - Effect
   * - ``--output-groups 0``, files compiled one by one over ``COV_JOBS``
     - The compile spreads over every job. The default build took 847 s of
       wall time with four jobs (718 s of it the C++), and the minimal build
       711 s, against 4,907 s and 5,741 s before (three builds side by side
       with three jobs each).
   * - ``coverage_off`` on ``dv/top`` and ``dv/model``
     - 2,410 fewer points, the testbench C++ from 2.6 MB to 2.2 MB. The
       effect on the compile is within the noise of the machine.
   * - ``coverage_off`` on the S-box functions
     - Coverage increments in the generated code from 438,645 to 67,773,
       generated C++ from 185 MB to 153 MB, design compile from 1,054 to
       847 processor seconds.
   * - ``--output-split-cfuncs 20000``
     - Not measured alone.
   * - code run once at ``-O0``
     - Already in place before. Not measured against ``-O1``.
   * - one build per configuration, shared by its cases
     - Already in place before.
   * - builds made one at a time over every job
     - The three builds no longer share the cores.

The test cases are split like the rest of the code. The largest object of
the default build is a file of the design, at 52 processor seconds. Three
cases ran with 10 % to 14 % less processor time in the present build than
in the earlier one (``counter_smoke`` 27.6 s to 24.7 s, ``errors`` 26.3 s to
23.1 s, ``xts_random`` 29.7 s to 25.5 s).

Place in CI
-----------

``make coverage`` runs outside ``make ci``. Coverage of the two shipped
builds (``make coverage-shipped``) was run inside ``make ci`` for a time,
beside the tests, elaboration and mutants, but by the figures below it would
keep CI at about 30 minutes on eight cores and near 90 on two, the limits of
CI, with no margin for new tests. It is therefore to be run in full, with
the small-cache build, on the final RTL of every revision that changes RTL,
with its figures under Results.

``make ci`` without coverage took 3,076 s (51 minutes) on two cores, as
``make -j4 lint``, ``make test JOBS=2``, ``make elab``, ``make mutants
MUTANT_JOBS=2``, ``make formal`` and ``make formal-sim`` one after the other
on a fresh clone of revision ``315a1e5``, pinned with ``taskset -c 2,3``
while other jobs ran on the other cores. The run was raised to the highest
scheduling priority from its tenth minute on, so its lint step (605 s) ran
slowed by those jobs. The steps took 605 s, 1,985 s, 7 s, 356 s, 108 s and
15 s. The projection below adds 32 minutes for coverage of both shipped
builds on two cores, which gives about 83 minutes on that revision, and
later revisions have more tests. On revision ``edadf5e``, with 223 tests,
``.ci/run`` pinned to two cores with ``taskset -c 0,1`` from its start, while
every other job was kept on the other six cores, took 3,952 s (66 minutes),
so coverage of both shipped builds would take it to about 98 minutes.

Two runs of ``.ci/run`` with coverage inside ``make ci``, pinned to two
cores, did not finish. The first, on revision ``105fb9e``, was stopped after
47 minutes with 55 of 195 tests done, while other work kept each of its
processes at 15 % to 20 % of a core. The second, on revision ``315a1e5``,
ran at normal priority for its first 32 minutes and was stopped after 56
minutes, with lint passed in 174 s, 103 of 195 tests done, and 49 of 257
(default) and 139 of 220 (minimal) objects of the coverage builds compiled.

The runs of the full pass of revision ``7df6522`` (see Results) took these
processor times:

.. list-table::
   :header-rows: 1
   :widths: 25 15 30 30

   * - Build
     - Runs
     - Processor time, all runs
     - Longest run
   * - ``default``
     - 46
     - 3,935 s
     - 413 s (``top-sweep-init-first``)
   * - ``minimal``
     - 41
     - 736 s
     - 63 s (``top-table-race-minimal``)
   * - ``small_cache``
     - 35
     - 12,088 s
     - 900 s (``top-mac-wb-fail-pressure``)

The pass of revision ``edadf5e`` had 37, 30 and 25 runs, which took 1,299 s,
231 s and 2,824 s of processor time. The cases run on both revisions also
took longer in this pass (``counter_smoke`` took 24.7 s in the measurement
under Build time and 46.6 s here).
Whether this comes from the RTL or from the load of the machine was not
measured. The projection below is that of revision ``edadf5e``. With the run
times of ``7df6522`` the runs of the two shipped builds alone would take
about 580 s on eight cores and 2,340 s on two, against 191 s and 765 s, so
the projection is now low. Builds were not measured in processor time on
``7df6522``.

On an idle machine every part except the Verilator passes scales with the
cores, so the two shipped builds with all their cases take about 640 s on
eight cores (Verilator 211 s, C++ 238 s, runs 191 s) and about 1,930 s on
two (Verilator 211 s, C++ 950 s, runs 765 s). That is 11 and 32 minutes.
Each link takes under a second of processor time. The small-cache build
would add about 11 minutes on eight cores (Verilator 123 s, C++ 156 s, runs
353 s) and 36 on two.

Only the runs of the minimal build were measured pinned to two cores
(``taskset -c 0,1``, two jobs, on the shared machine). Its 30 runs took
144 s of wall time and 216 s of processor time, against the 116 s that the
projection gives them. The builds and the other runs were not measured
pinned.

Results
-------

``nice -n 15 make coverage COV_BUILDS="default minimal" COV_JOBS=2
COV_RUN_JOBS=3 COV_PARALLEL_BUILDS=2`` was run on the RTL of revision
``06fb348``, with the fully associative line-lock table, on a machine that
ran two equivalence checks beside it. Its builds took 596 s (``default``)
and 444 s (``minimal``), and its 99 runs all passed. The run of
``test-top-write-cap-minimal`` was added from a coverage build of the same
RTL, and ``make coverage-report`` then read all 100 runs. The small-cache
build was not built or run, so the default build is judged here without
its runs. No run is left out as a known failure.

.. list-table:: Lines and branches hit in each shipped build, after exclusions
   :header-rows: 1
   :widths: 30 35 35

   * - Build
     - Lines
     - Branches
   * - ``default``, without the small-cache runs
     - 96.7 % (3066/3169)
     - 93.2 % (2576/2764)
   * - ``minimal``, with its own exclusions
     - 99.5 % (1667/1676)
     - 97.8 % (1577/1612)
   * - ``minimal``, ``exclusions.txt`` only
     - 97.4 % (1667/1712)
     - 91.9 % (1577/1716)

Both shipped builds meet the target, and no row of
``exclusions_minimal.txt`` takes in a point that the minimal build hit.
Of the 48 cover points, 40 were hit by the two shipped builds, among them
the eight of the line-lock table (``lock_write_cap`` only by
``test-top-write-cap-minimal``). The other eight are those of the table
under Cover points, which the small-cache cases reach.

.. list-table:: Lines and branches hit in the two shipped builds together, after exclusions
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines
     - Branches
   * - ``rtl/aes``
     - 100.0 % (112/112)
     - 100.0 % (131/131)
   * - ``rtl/common``
     - 100.0 % (23/23)
     - 97.8 % (44/45)
   * - ``rtl/err``
     - 100.0 % (9/9)
     - 100.0 % (20/20)
   * - ``rtl/front``
     - 100.0 % (116/116)
     - 100.0 % (122/122)
   * - ``rtl/mac``
     - 100.0 % (42/42)
     - 100.0 % (27/27)
   * - ``rtl/mcache``
     - 97.9 % (94/96)
     - 86.2 % (75/87)
   * - ``rtl/mem``
     - 100.0 % (100/100)
     - 100.0 % (102/102)
   * - ``rtl/policy``
     - 100.0 % (167/167)
     - 97.6 % (160/164)
   * - ``rtl/reenc``
     - 100.0 % (31/31)
     - 100.0 % (26/26)
   * - ``rtl/regs``
     - 99.0 % (287/290)
     - 97.8 % (311/318)
   * - ``rtl/top``
     - 100.0 % (8/8)
     - 100.0 % (24/24)
   * - ``rtl/tracker``
     - 99.4 % (900/905)
     - 97.8 % (849/868)
   * - ``rtl/tree``
     - 94.6 % (1202/1270)
     - 88.9 % (738/830)
   * - total
     - 97.5 % (3091/3169)
     - 95.1 % (2629/2764)

The default build misses 103 lines and 188 branches. The sorting below was
made on revision ``d2556bc``, where it missed 98 and 180. By unit, then, ``rtl/tree``
holds 68 of the lines and 91 of the branches, ``rtl/regs`` 15 and 24,
``rtl/tracker`` 13 and 45, ``rtl/mcache`` 2 and 12, ``rtl/policy`` none and
6, and ``rtl/common`` and ``rtl/mem`` one branch each. The list was read
far enough to sort the misses, not to settle every point:

* Most misses of ``rtl/tree`` and ``rtl/mcache`` lie on the metadata error
  paths that the small-cache cases drive: failed fetches and refetches in
  ``ang_tree_walk_slot`` and ``ang_tree_walk_fill``, write-back retries and
  the failed write-back buffer in ``ang_tree_wb``, ``ang_tree_fetch``,
  ``ang_tree_exec_mac``, ``ang_tree_exec_node`` and ``ang_mcache_fwb``, and
  the MSHR retry in ``ang_mcache_mshr``.
* Some are ruled out by the default build's own parameters: the one-set
  arms of the ``Sets > 1`` choices of the set index in ``rtl/tree``, and in
  ``rtl/tracker`` the MAC-line path, the mode refusal without the tree and
  the MAC-line clear of ``ang_tracker_tag``, which the minimal build hits.
* The others lie on paths that a test could reach and no case of the
  default build drives. The most notable are the commit-queue claim of the
  AES-128 turn in ``ang_tracker_launch`` (a turn's commit held by a full
  commit queue and handed back), the saturated wait counters there, the
  tree tops of protected ranges of 2^28 to 2^33 bytes in
  ``ang_tree_layout``, the park's wake with a fault in ``ang_tree_park``, a stale or overtaken walk
  slot that restarts in ``ang_tree_walk_slot``, the page cache's aborted
  install, the walker's covered slot, the command engine's refusals of
  table and range commands and the waits of its requests in
  ``ang_regs_cmd`` and ``ang_regs_keys``, and the ``default`` arms of state
  machines whose state is only ever loaded with a legal value.

These points are not excluded.

Exclusions of the minimal build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before the pass, 20 of the 55 rows of ``exclusions_minimal.txt`` no longer
stood on their line, in ``ang_tracker_requests``, ``ang_tracker_launch``,
``ang_tracker_ops``, ``ang_tracker_lanes``, ``ang_tracker_intake`` and
``ang_aes_keys``. Each quoted text was on exactly one line, and each arm had
kept its length, so the rows were written back with their new lines. The
reasons of the rows in the changed tracker files were read again against
the present RTL and still hold. The row of the keystream load of
``payload_data_q`` in ``ang_tracker_lanes`` named the ``if`` arm, where
the keystream arm is that of an ``if`` followed by ``else if``, so it
matched no point. It now names ``elsif``.

Eleven rows were added. Eight cover the points that the previous pass
found on ruled-out paths: the AES-256 arm of the first round constant in
``ang_aes_pipeline`` and both arms of its ``?:``, both arms of the ``?:`` in
the ``EnableTree`` arm of the first line of a page initialization and the
``else`` arm of its sweep-on-page wait in ``ang_regs_cmd``, and the two
``port_ctr`` arms of the counter path's start index and slot in
``ang_tracker_ops``. Three cover code of the tracker rework that the
minimal build cannot enter: the sweep hold of ``ang_tracker_intake``, and
the shown-request arm of the counter pick and its pass counter in
``ang_tracker_requests``. In this pass the 66 rows left out 40 lines and
105 branches of the minimal build, none of them hit, and every row matched
at least one point.

One row was added to ``exclusions.txt``: the arm of
``ang_tracker_requests`` that clears ``pick_in_order``, which feeds only the
assertion of claim order, so reaching it is that assertion's failure.

The minimal build misses 4 lines and 28 branches after its exclusions. They
are the points that the previous pass named as reachable or as ``default``
arms (the clear of ``ang_fifo``, the metadata cap of 0 in ``ang_mem_arb``,
the page cache's aborted install, the walker's covered slot, the waits of
the command engine and key unit, the tracker's early failures, saturated
counters and pad holds), and the ``default`` arm of the lock's class decode.

The ``default`` arms of state machines whose state register is reset and
only ever loaded with a legal state cannot be reached. They are not excluded,
because they are few and no build falls below the target with them counted.
