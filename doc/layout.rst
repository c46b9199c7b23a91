Layout
======

The block is laid out on ASAP7 one unit at a time, because every unit past
the first few is larger than 40,000 cells. Each unit is synthesized against
the slow corner with its RAM wrappers mapped to the platform's macros, and
the stock OpenROAD flow scripts then floorplan, place, build the clock tree,
route and finish it. The tools that run each step are listed in
``tools/README.rst``.

Running the flow
----------------

``make pnr-<unit>`` runs one unit and ``make pnr`` runs every unit that has a
configuration, one after another. Each run takes four threads. Outputs go to
``$(BUILD_DIR)/pnr/<unit>``, which holds the synthesized netlist and its
statistics, the flow's ``logs``, ``reports`` and ``results`` folders, the slack
file and a one-line summary. The target fails when any check below fails or
any figure is missing.

Synthesis reads the unit's file list with ``ANG_SYNTHESIS`` and
``ANG_ASAP7_MACROS`` defined and the default parameters of the unit, so the
default build is laid out. ``ang_regs`` is built with ``McacheKiB`` set to 8,
the metadata cache size used for layout.

Configuration
-------------

``syn/pnr/config.mk`` holds every setting, and the configuration of a unit
(``syn/pnr/<unit>/config.mk``) names the design and includes it. The
constraints are those of synthesis, ``syn/ang.sdc``.

==========================  ==================================================
setting                     value
==========================  ==================================================
platform                    ``asap7``, RVT cells
corners                     ``WC`` (SS, 0.63 V, 100 C) drives the repairs,
                            ``BC`` (FF, 0.77 V, 25 C) is also timed
macros                      ``fakeregfile_64x64``, ``fakeregfile_128x64``,
                            ``fakeram7_64x256``, ``fakeram7_256x256``
                            (``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``, added to
                            both corners' libraries)
macro halo                  2 um by 2 um
core utilization            45 %, aspect ratio 1
placement density           0.60
pin placement               every track of M4 and M5
hold margin                 10 ps
hold repair after the tree  up to 80 % more buffers (``syn/pnr/cts_hold.tcl``)
==========================  ==================================================

The flow's own hold repair after the clock tree stops once it has added a
fifth more buffers. Units with a register behind most port bits need more
than that at the fast corner, because the 50 ps uncertainty also applies to
hold, so the configuration runs the repair again with a larger budget.

The macro libraries are single-corner models, so a macro has the same timing
at both corners. The macros have no GDS, and the merge accepts them empty.

Constraints
-----------

The clock ``clk`` on ``clk_i`` has a period of 2,353 ps (425 MHz) and 50 ps of
uncertainty for setup and hold. Every input other than ``clk_i`` has a
maximum delay of 30 % and a minimum delay of 5 % of the period, and every
output the same, with a load of 2 fF. The asynchronous reset ``rst_ni`` is
released by a synchronizer outside the block, so paths from it are false.
Resets are not buffered in synthesis, and no reset pin is timed.

The port delays refer to a virtual clock, ``clk_ports``. From the floorplan
on, the router gives the virtual clock the earliest and latest arrival of the
clock at the unit's registers as its source latency, so that a port path is
timed against neighbours clocked by a tree like the unit's own. Against an
ideal edge, every registered input would fail hold by the insertion delay of
the tree, and every output would lose it from its setup budget. The command
that sets this up belongs to the router and is kept with the tool settings.

Sign-off checks
---------------

A unit passes only when all of the following hold.

========================  ====================================================
check                     source
========================  ====================================================
every net routed          signal nets with two or more pins and no wire in
                          the final database, counted by ``syn/pnr/report.tcl``
no router DRC violation   ``detailedroute__route__drc_errors`` of the routing
                          step's metrics
no antenna violation      ``detailedroute__antenna__violating__nets``, likewise
merged GDS                ``6_final.gds`` is written
setup slack not negative  worst setup slack at ``WC`` and ``BC``, with
                          parasitics extracted from the routed layout
hold slack not negative   worst hold slack at ``WC`` and ``BC``, likewise
========================  ====================================================

``syn/pnr/summary.py`` checks these and writes the summary. The report step
also writes the three worst setup and hold paths at each corner to
``timing.log`` in the unit's folder.

Equivalence of the routed netlist to the RTL and the gate-level test are not
part of ``make pnr``.

Results
-------

The figures below were measured by ``make pnr-<unit>`` on the default build
at 425 MHz. Cells after synthesis are those of the synthesized netlist. Cells
after layout are the standard cells of the finished layout without taps and
fillers, so they include clock, repair and hold buffers. Area is that of the
cells and macros, and slack is the worst at each corner after extraction.

==========  =======  =======  ======  ======  =====  ====  =======  ====  ===  ======
unit        cells,   cells,   macros  area    setup  hold  setup    hold  DRC  routed
            synth    layout           (um²)   WC     WC    BC       BC
                                              (ps)   (ps)  (ps)     (ps)
==========  =======  =======  ======  ======  =====  ====  =======  ====  ===  ======
ang_aes     333,376  373,498  12      50,164  74.3   6.1   394.3    6.0   0    all
ang_mac     123,520  139,161  0       16,020  340.4  14.2  907.0    9.5   0    all
ang_mem     25,368   42,450   0       5,195   320.2  27.7  571.8    8.6   0    all
ang_regs    14,111   21,005   0       2,777   168.4  24.2  565.4    9.6   0    all
ang_err     4,259    6,130    0       791     928.5  50.7  1,275.5  9.9   0    all
ang_policy  24,000   30,993   4       5,204   478.0  18.9  1,154.5  8.5   690  all
==========  =======  =======  ======  ======  =====  ====  =======  ====  ===  ======

No unit has an antenna violation. The dies are square, of 104,821 um²
(``ang_aes``), 33,925 um² (``ang_mac``), 8,791 um² (``ang_mem``), 5,176 um²
(``ang_regs``), 1,535 um² (``ang_err``) and 10,593 um² (``ang_policy``). The
key RAMs of ``ang_aes`` map to twelve ``fakeregfile_64x64`` macros. Its worst
setup paths at the slow corner run from the direction flag of the last stage
(``inverse_q``) through the final round to ``lane_result_o``, and from the
direction flag of stage 3 through a full round into stage 4. Those of
``ang_mac`` run from ``req_i`` through the first stage of the carry-less
multipliers into ``product_q``.

``ang_policy`` fails. Its four ``fakeregfile_128x64`` line RAMs are placed
in a row along the lower edge of a 103 um die, and the router leaves 690
spacing faults on M4 (metal, end-of-line and corner spacing) at the macro
edges, against the power straps and the clock. A run with a 4 um halo was
worse (836 faults, and extraction refused the layout), so the shared halo was
kept. The macros need a placement of their own.

``ang_front`` and ``ang_tracker`` have configurations but have not been run
through the flow, and ``make pnr`` over every unit has not been run as one
command. ``ang_tree``, ``ang_mcache`` and
``ang_reenc`` have no configuration yet.

Macro models
------------

``dv/macros`` contains simulation models of the four macros, with the pin
names of their Liberty files. A register file writes the bits selected by
``wmask_in`` at ``wclk`` when ``wen_in`` is asserted, and returns the word at
``raddr_in`` on ``rdata_out`` after ``rclk`` when ``ren_in`` is asserted. A
single-port RAM writes ``wd_in`` when ``ce_in`` and ``we_in`` are asserted and
reads to ``rd_out`` when ``ce_in`` alone is asserted. In both kinds, read data
holds until the next read, and a read of the word being written in the same
cycle returns the old word. An unknown enable or address makes the words it
may have written, and the read data, unknown.

``dv/macros/tb_ang_ram_macros.sv`` runs both RAM wrappers over the models, at
shapes of one and two tile rows and with a padded column, against plain
arrays in the testbench (``dv/macros/tb.f``).
