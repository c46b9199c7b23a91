Coverage
========

Line and branch coverage of the RTL is collected in Verilator from the
top-level testbench, because the simulator of the flow counts neither. The
testbench is built twice, once for each shipped build, and one build runs
many test cases, each chosen at run time with ``+test=<case>``.

Collection
----------

``make coverage`` builds ``tb_top`` from ``dv/top/tb.f`` with
``--coverage-line`` and ``--coverage-user``, once with the default parameters
(``-GEnableTree=1 -GEnableAes256=1``) and once with the minimal ones
(``-GEnableTree=0 -GEnableAes256=0``). The cover points of
``dv/coverage/ang_cover_points.sv`` are bound into ``tb_top`` in these builds
only. The builds take ``TOP_VERILATOR_FLAGS`` of ``dv/top/top.mk``
(assertions on, variables started from random values). The generated C++
exceeds 100 MB per build. Its run-time code is compiled at ``-O1``
(``COV_OPT``) and its initialization code at ``-O0``, because at ``-O0`` the
tree cases ran more than five times longer, and optimizing code that runs once only
lengthens the build. Each build compiles with ``TOP_JOBS`` jobs and the runs
take ``JOBS`` at a time.

Each case runs in its own process and writes its own coverage file. A run
counts only when it exits cleanly, prints the testbench's pass line and
leaves its coverage file, so a failing check, a crash, a hang cut off by the
time-out (``COV_TIMEOUT``, one hour) or a missing run fails the target before
any figure is reported. ``verilator_coverage`` merges the runs of each build
and then the two builds.

The cases are taken from the lists of ``dv/top/top.mk``, on their first
seed. The default build runs the counter-mode and sweep cases
(``TOP_TREE``), the seeded page initialization and key retirement of counter
pages, and the base cases whose paths change with the tree (errors, error
log, write-once lines, registers, table race, reset and random state). The
minimal build runs every base case. The cases that need the 8 KiB metadata
cache (``TOP_TREE_SMALL``) are left out, because they rely on metadata being
evicted before the attacker acts. The two that were run at the shipped
32 KiB (``top-counter-tamper``, ``top-writeback-error``) failed. Tests
listed in ``dv/known_failures.txt`` are left out until they pass, because a
failing run fails the target.

Counting
--------

Only files under ``rtl/`` are counted, grouped by unit directory. A line is a
source line inside a procedural block that Verilator marks with a line point.
Continuous assignments carry no points, so they are not counted. A branch is
an arm of an ``if`` (the implicit ``else`` included) or of a ``?:`` inside a
procedural block, or an item of a ``case``. A line or branch counts as hit
when any specialization of its module hits it in either build, so code that
exists in one build only is judged on that build.

``dv/coverage/report.py`` prints the table, the exclusions that matched no
point, the cover points with their counts per build, and the target result.
A figure below 90 % is reported as ``TARGET MISSED`` with its value. It does
not fail the target, and it stands in the known issues of the README.

Cover points
------------

The cover points are cover properties in ``dv/coverage/ang_cover_points.sv``,
which observe the design through hierarchical references and never drive it.
Points under the tree exist only in the default build.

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
     - The memory port holds metadata back at its cap while other classes wait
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
     - All 16 MSHRs are in use
   * - ``write_back_failed_twice``
     - A write-back fails on its retry and its line moves to the failed
       write-back buffer
   * - ``failed_write_back_hit``
     - A lookup is served from the failed write-back buffer
   * - ``failed_write_back_dropped``
     - A line is dropped because the failed write-back buffer is full

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one range of lines a
row, as ``<file>:<first>[-<last>]`` followed by the reason. A row without a
reason, or naming a whole file, is refused. Every line and branch point in
the range is left out of both counts. The report lists rows that no longer
match any point, so a stale row is seen after the RTL moves.

Results
-------

The figures were measured by ``make coverage-report`` over 39 of the 65
runs of ``make coverage``, after both builds of the current RTL. Of the other
26, 3 failed (see below) and 23 were not made in time, so ``make coverage``
itself has not completed. Both totals are above the 90 %
target on this partial set.

.. list-table:: Lines and branches hit, after exclusions
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines
     - Branches
   * - ``rtl/aes``
     - 100.0% (139/139)
     - 100.0% (116/116)
   * - ``rtl/common``
     - 100.0% (23/23)
     - 97.8% (44/45)
   * - ``rtl/err``
     - 100.0% (9/9)
     - 100.0% (20/20)
   * - ``rtl/front``
     - 100.0% (124/124)
     - 100.0% (101/101)
   * - ``rtl/mac``
     - 100.0% (42/42)
     - 100.0% (27/27)
   * - ``rtl/mcache``
     - 97.3% (72/74)
     - 85.5% (59/69)
   * - ``rtl/mem``
     - 100.0% (87/87)
     - 97.7% (86/88)
   * - ``rtl/policy``
     - 100.0% (167/167)
     - 97.0% (159/164)
   * - ``rtl/reenc``
     - 100.0% (31/31)
     - 100.0% (26/26)
   * - ``rtl/regs``
     - 95.2% (276/290)
     - 93.3% (292/313)
   * - ``rtl/top``
     - 100.0% (8/8)
     - 95.8% (23/24)
   * - ``rtl/tracker``
     - 100.0% (580/580)
     - 98.4% (611/621)
   * - ``rtl/tree``
     - 94.2% (964/1023)
     - 87.9% (558/635)
   * - total
     - 97.1% (2522/2597)
     - 94.4% (2122/2249)

Of the cover points, 30 were hit and 10 missed: ``command_queue_full``,
``logged_meta_write``, ``logged_tree``, ``metadata_read_error``,
``metadata_refetch``, ``metadata_retry_passed``, ``mshrs_full``,
``write_back_failed_twice``, ``failed_write_back_hit`` and
``failed_write_back_dropped``. The metadata error points are reached by the
cases of ``TOP_TREE_SMALL``, which need the 8 KiB metadata cache, so a
coverage run of them needs a build with that cache or cases that evict
metadata at 32 KiB.

The default build took 2,421 s and the minimal build 2,771 s, built side by
side with two jobs each on an eight-core machine shared with other work (load
around 30). Most of each build is one file, the testbench classes, at
``-O1``. A default-build case took 40 s to 100 s and a minimal-build case
10 s to 20 s, two at a time. ``make coverage`` therefore does not fit in
eight minutes on eight cores and runs outside ``make ci``.

Known problems:

* ``top-counter-perf`` fails on its throughput target (0.500 beats per cycle
  against 0.60), which fails the target while it is not listed as a known
  failure.
* ``top-page-init-xts-minimal`` and ``top-page-init-write-once-minimal``
  failed in Verilator on a null class handle in the testbench, because
  Verilator evaluated both operands of ``||``. The check was rewritten to read
  the entry only where it exists, and these runs were not repeated.
