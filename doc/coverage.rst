Coverage
========

Line and branch coverage of the RTL is collected in Verilator from the
top-level testbench, because the simulator of the flow counts neither. The
testbench is built three times, once for each shipped build and once for the
default build with the 8 KiB metadata cache, and each build runs many test
cases, each chosen at run time with ``+test=<case>``.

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
they do in the simulator. The base cases of the default build are errors,
read and write errors, the error log, write-once lines, register rules, the
table race, reset and random state.

The cover points of ``dv/coverage/ang_cover_points.sv`` are bound into
``tb_top`` in these builds only. The builds take ``TOP_VERILATOR_FLAGS`` of
``dv/top/top.mk`` (assertions on, variables started from random values). The
generated C++ exceeds 100 MB per build. Its run-time code is compiled at
``-O1`` (``COV_OPT``) and its initialization code at ``-O0``, because at
``-O0`` the tree cases ran more than five times longer, and optimizing code
that runs once only lengthens the build. The three builds run side by side,
each compiling with ``TOP_JOBS`` jobs, and the runs take ``COV_RUN_JOBS``
(by default ``JOBS``) at a time.

Each case runs in its own process and writes its own coverage file. A run
counts only when it exits cleanly, prints the testbench's pass line and
leaves its coverage file, so a failing check, a crash, a hang cut off by the
time-out (``COV_TIMEOUT``, one hour) or a missing run fails the target before
any figure is reported. ``verilator_coverage`` merges the runs of each build
and then the three builds. Tests listed in ``dv/known_failures.txt`` are left
out until they pass, because a failing run fails the target, and the report
names every run left out this way.

Counting
--------

Only files under ``rtl/`` are counted, grouped by unit directory. A line is a
source line inside a procedural block that Verilator marks with a line point.
Continuous assignments carry no points, so they are not counted. A branch is
an arm of an ``if`` (the implicit ``else`` included) or of a ``?:`` inside a
procedural block, or an item of a ``case``. A line or branch counts as hit
when any specialization of its module hits it in any build, so code that
exists in one build only is judged on that build.

``dv/coverage/report.py`` prints the table, the exclusions that matched no
point, the cover points with their counts per build, the runs left out as known
failures, and the target result. It also writes every line and branch not
hit to ``holes.txt`` in the build folder.
A figure below 90 % is reported as ``TARGET MISSED`` with its value. It does
not fail the target, and it stands in the known issues of the README.

Cover points
------------

The cover points are cover properties in ``dv/coverage/ang_cover_points.sv``,
which observe the design through hierarchical references and never drive it.
Points under the tree exist only in the two builds with the tree.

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

The figures below were measured by one full pass of ``make coverage`` on the
RTL of commit ``cf50cf2``. Every one of its 80 runs passed (35 in the
default build, 30 in the minimal build and 15 in the small-cache build), and
one run was left out as a known failure (``top-writeback-buffer-full`` of the
small-cache build). Both totals and every unit are above the 90 % target.
The RTL has changed since then (the tree's victim choice and the forwarding
of MAC fills), and that change has not been measured.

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
     - 100.0% (74/74)
     - 97.1% (67/69)
   * - ``rtl/mem``
     - 100.0% (87/87)
     - 98.9% (87/88)
   * - ``rtl/policy``
     - 100.0% (167/167)
     - 97.0% (159/164)
   * - ``rtl/reenc``
     - 100.0% (31/31)
     - 100.0% (26/26)
   * - ``rtl/regs``
     - 95.2% (276/290)
     - 94.6% (296/313)
   * - ``rtl/top``
     - 100.0% (8/8)
     - 100.0% (24/24)
   * - ``rtl/tracker``
     - 100.0% (612/612)
     - 98.0% (646/659)
   * - ``rtl/tree``
     - 97.7% (999/1023)
     - 93.7% (595/635)
   * - total
     - 98.6% (2591/2629)
     - 96.5% (2208/2287)

Of the 40 cover points, 37 were hit and 3 were not:

* ``command_queue_full``, because no case queues 8 commands before the
  engine takes the first.
* ``failed_write_back_dropped``, because the only case that fills the
  failed write-back buffer (``top-writeback-buffer-full``) was left out.
* ``metadata_refetch``, because no case corrupts a metadata line so that it
  fails its check and is fetched again. The metadata cases inject read
  errors or alter data lines instead.

The lines and branches not hit fall into a few groups:

* ``rtl/regs``: the refusals of page initialization and table commands
  issued before the configuration lock or the integrity key (result
  ``CodeNotReady``), or with a table address outside the tables or a zero
  mask (``CodeBadArg``), an unknown opcode, and a read of ``KEY_SIZE_HI``.
* ``rtl/tree``: in the execution stage, a counter read whose MAC is served
  from a cached MAC line, the merge of a MAC line restored from the failed
  write-back buffer into a cached line, and the fault arm of an unknown
  counter operation. In the walker, a drop that the pipeline refuses and
  retries after a delay, and the restart of a stale walk.
* ``rtl/tracker``, ``rtl/policy``, ``rtl/mcache``, ``rtl/mem`` and
  ``rtl/common``: single branches, most of them the else arm of a condition
  that every case meets, and ``default`` arms of fully decoded state
  machines.

The ``default`` arms of state machines whose state register is reset and
only ever loaded with a legal state cannot be reached. They are not excluded,
because they are few and no unit falls below the target with them counted.

The three builds took 4,907 s (default), 5,741 s (minimal) and 4,894 s
(small cache), built side by side with three jobs each on an eight-core
machine shared with other work. Most of each build is the testbench classes
at ``-O1``. With three to five runs at a time, a default-build case took
37 s to 420 s, a minimal-build case 5 s to 132 s, and a small-cache case
157 s to 897 s. ``make coverage`` therefore does not fit in the time of ``make ci``
and runs outside it.
