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

``make pnr-<unit>`` runs one unit. ``make pnr`` runs every unit that has a
configuration, one after another, and proves with ``make eq-<unit>`` the
routed netlist of each unit whose layout passes. It goes on past a unit that
fails, prints every summary and proof result, and fails at the end if any
unit failed. Each run takes four threads unless ``PNR_THREADS`` says
otherwise. Outputs go to ``$(BUILD_DIR)/pnr/<unit>``, which holds the
synthesized netlist and its statistics, the flow's ``logs``, ``reports`` and
``results`` folders, the slack file and a one-line summary. The target fails
when any check below fails or any figure is missing.

``make place-<unit>`` synthesizes a unit the same way and runs the flow only
up to global placement, in ``$(BUILD_DIR)/place/<unit>``. It then times the
placed design at each corner alone, with wires estimated from the placement
and ideal clocks, and lists the worst slack of the paths through each port in
``place_WC.txt`` and ``place_BC.txt`` (``syn/pnr/place_report.tcl``). The
tracker takes about 15 minutes to get there on four threads. The repairs
after placement are not run, so these slacks are lower than those of a
routed layout on paths inside the unit, but a port path whose pins lie far
from its logic shows its wires already.

``make eq-<unit>`` proves the routed netlist of a unit equal to its RTL, and
``make eq`` does so for every unit. Each needs the results of
``make pnr-<unit>`` in the same build folder, including the stages that
synthesis writes beside the netlist to guide the proof, and fails without
them. The job runs in ``$(BUILD_DIR)/pnr/<unit>/eq`` on four threads (or
``EQ_THREADS``) with a budget of one hour, and writes its status, run time
and peak memory to ``result.txt`` there. ``ang_tracker`` is proved in two
steps, each in a folder of its own below that one (Equivalence).

Synthesis reads the unit's file list with ``ANG_SYNTHESIS`` and
``ANG_ASAP7_MACROS`` defined and the default parameters of the unit, so the
default build is laid out. ``ang_regs``, ``ang_mcache`` and ``ang_tree`` are
built with ``McacheKiB`` set to 8, the metadata cache size used for layout.

Configuration
-------------

``syn/pnr/config.mk`` holds every setting, and the configuration of a unit
(``syn/pnr/<unit>/config.mk``) names the design and includes it. The
constraints are those of synthesis, ``syn/ang.sdc``.

==========================  ==================================================
setting                     value
==========================  ==================================================
platform                    ``asap7``, RVT cells
corners                     ``WC`` (SS, 0.63 V, 100 C) and ``BC`` (FF,
                            0.77 V, 25 C), each timed in a mode of its own
                            from the clock tree on
                            (``syn/pnr/corner_modes.tcl``), ``WC`` alone
                            before it
macros                      ``fakeregfile_64x64``, ``fakeregfile_128x64``,
                            ``fakeram7_64x256``, ``fakeram7_256x256``
                            (``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``, added to
                            both corners' libraries)
macro halo                  2 um by 2 um
core utilization            45 %, aspect ratio 1, but 40 % for
                            ``ang_mcache`` and ``ang_tree``
placement density           0.60
pin placement               every track of M4 and M5, and for
                            ``ang_tracker`` the ports of two listed paths on
                            the top edge and those of the line intake on the
                            left edge (``syn/pnr/ang_tracker/pins.tcl``)
hold margin                 10 ps on estimated wires, 5 ps on routed ones
hold repair after the tree  up to 80 % more buffers (``syn/pnr/cts_hold.tcl``)
hold repair after routing   on the extracted wires of the detailed route
                            (``syn/pnr/route.tcl``)
macro placement             automatic, but ``ang_policy`` is placed by
                            ``syn/pnr/ang_policy/macros.tcl``,
                            ``ang_mcache`` and ``ang_tree`` by
                            ``syn/pnr/ang_mcache/macros.tcl``, and
                            ``ang_tracker`` by
                            ``syn/pnr/ang_tracker/macros.tcl``
second detailed route       for the nets left with violations, up to three
                            rounds (``syn/pnr/route.tcl``)
==========================  ==================================================

The flow's own hold repair after the clock tree stops once it has added a
fifth more buffers. Units with a register behind most port bits need more
than that at the fast corner, because the 50 ps uncertainty also applies to
hold, so the configuration runs the repair again with a larger budget.

Every hold repair times both corners, and hold is tightest at ``BC``. The
repairs after the tree and after global routing see wires estimated from the
placement or the global routes, and the detailed route can take more than
their margin back. After the detailed route the wires are therefore
extracted as for the sign-off report, hold is repaired again at both corners
to a margin of 5 ps, and the nets that the repair changed are routed again.
This repair may give up setup slack at an end that misses hold, because a
hold miss fails at any clock, and it does not repair setup. Where hold is met
by 5 ps at both corners it changes nothing. The violations of the wires as
they then stand are counted, and the nets that they name lose their wires and
are routed again with another seed, for up to three rounds. The router keeps
every other wire. Nets routed in these rounds are not timed again before the
sign-off report.

The macro libraries are single-corner models, so a macro has the same timing
at both corners. The macros have no GDS, and the merge accepts them empty.

Macro placement of ang_policy
-----------------------------

The four ``fakeregfile_128x64`` line RAMs of the page cache are placed in
two columns of two, 18 um inside the left and right core edges, so that the
rows between the core edge and a column stay long enough for taps. The left
column is mirrored (``MY``) and the right one is not (``R0``), so every pin
edge faces the middle of the die. The two RAMs of a column are 2 um apart and
the pair is centred vertically.

Every signal pin of these macros is a 24 nm M4 rectangle on the macro edge,
and the M4 power bars inside the macro start 24 nm behind it. The script
shifts each macro by less than one track so that every pin lies on an M4
track and halfway between two M5 tracks. The router then reaches the pins on
M4 from outside the macro. Where an M5 track crosses a pin, the router lands a
via on it, and the via's M4 pad comes within spacing of the power bars. The
automatic placement ignores the M5 tracks: it left a track across the pins of
two of the four macros, and the 690 M4 spacing faults of that layout lay
exactly along the pin edges of those two.

Macro placement of ang_mcache and ang_tree
------------------------------------------

At a cache size of 8 KiB the line array of each bank maps to two
``fakeram7_64x256`` macros and the MSHR line store to eight
``fakeregfile_64x64`` macros. The tag rows of 8 sets stay in flops. Every
signal pin of these macros lies on the left edge of the macro, and those of
``fakeram7_64x256`` take every M4 track of it (521 pins over 46.8 um).

The line RAMs are placed in two columns, one bank in each, 18 um inside the
left and right core edges, with the left column mirrored so that both pin
edges face the middle. The register files are placed in two stacks of four,
back to back at the centre of the core, with their pin edges facing out.
Each pin edge of a RAM column thus faces that of a stack across a channel
of about 30 um in ``ang_mcache`` and 80 um in ``ang_tree``. Columns and
stacks are centred vertically, with 2 um between macros, and every macro
gets the same track alignment as in ``ang_policy``. ``ang_tree`` contains
the cache and uses the same script. Both units have a core utilization of
40 %.

The automatic placement put a RAM of the MAC bank 4 um from the left core
edge. Global routing then had to carry 1,078 port nets through that strip,
which holds 658 tracks, and stopped with congestion.

Macro placement of ang_tracker
------------------------------

The 63 macros of the tracker are the tiles of nine memories, each split into
columns of 64 bits:

==================================================  =======================  =====
memory                                              macro                    tiles
==================================================  =======================  =====
``u_crypto.gen_sweep_store.u_sweep_store``          ``fakeregfile_64x64``    8
``u_crypto.gen_tag_queue.u_tag_data``               ``fakeregfile_64x64``    11
``u_crypto.u_commit_data``                          ``fakeregfile_64x64``    8
``u_ops.gen_ctr.u_ctr.u_keystream``                 ``fakeregfile_128x64``   8
``u_ops.gen_ctr.u_ctr.u_pad``                       ``fakeregfile_128x64``   2
``u_ops.u_lanes.u_buffer``                          ``fakeregfile_64x64``    8
``u_ops.u_lanes.u_park``                            ``fakeregfile_128x64``   8
``u_ops.u_lanes.u_tweak``                           ``fakeregfile_128x64``   2
``u_rob.u_data``                                    ``fakeregfile_128x64``   8
==================================================  =======================  =====

The tiles are placed in four rows across the core. The lowest row starts
18 um above the bottom core edge, the highest ends 18 um below the top one,
and the rows between are spaced evenly, which leaves about 86 um of standard
cells between two rows. Each row is centred horizontally. Within a row the
tiles go in pairs: the first is mirrored (``MY``) and the second is not
(``R0``), so that both pin edges of a pair face one channel of 22 um between
them, and a pair stands back to back with the next, 3 um apart. The rows
hold, from the bottom:

=====  ==============================================================  =====
row    memories                                                        tiles
=====  ==============================================================  =====
1      ``u_sweep_store``, ``u_tag_data``                               19
2      ``u_commit_data``, ``u_rob.u_data``                             16
3      ``u_keystream``, ``u_pad``                                      10
4      ``u_buffer`` and ``u_park`` alternating, then ``u_tweak``        18
=====  ==============================================================  =====

The write buffer and the line park both feed the lane payload and the read
data of ``prot_r_o``, bit for bit, so their tiles alternate in the top row:
column c of the buffer and column c of the park form one pair, and the select
of line bits 64c to 64c+63 lies in the channel between them, below the ports
of those bits (Pin placement of ang_tracker). The tweak store's pair ends the
row. In the other rows a memory's tiles stand side by side, so its address
and control nets run along the row. Every macro gets the same track
alignment as in ``ang_policy``.

Every signal pin of a tile has a single access point, on M4 outward from the
pin edge, so the wire of each pin must leave M4 for M3 or M5 close to the
edge. The M5 straps of the power grid come in pairs 0.192 um apart, every
5.4 um. A pair closer than 0.6 um to a pin edge takes the pins' way up to
M5. Where a pair crosses the rails of a row, its via stacks down to M2 have
M4 pads every 0.27 um, which count as wide metal and fence off M4 across the
channel. The rows beside a tile end 2.05 um from its edge, at the halo. The
script therefore moves each tile by whole M5 tracks, by at most about 1 um,
until the nearest pair on the channel side of its pin edge lies 0.6 to
1.5 um out, inside the halo where no rail runs, or at least 3.6 um out, and
the nearest pair over the tile at least 0.6 um inside. On the die of the
tracker every channel then keeps more than 21.5 um and every back-to-back
pair more than 2 um.

In ``fakeregfile_128x64`` the M4 power bars start 48 nm behind the pin edge
and the M4 obstruction 100 nm behind it, and the track alignment leaves an
M5 track 36 nm inside the edge. A via from that track touches the pin, but
its M4 pad, patched out to the minimum area of M4, reaches the power bars or
comes within end-of-line spacing of the obstruction. The router takes that
track for pins whose wires go up over the tile. The script therefore blocks
V4 over a strip of every tile, from 34 nm (one cut spacing) to 100 nm
behind its pin edge, along the whole edge, which leaves each pin its access
from outside the tile. The M4 bars of ``fakeregfile_64x64`` start 96 nm
behind the edge, and its tiles get the same strip.

The macros block M1 to M4 only. A row is therefore crossed on M5 and M7 over
the tiles and on M3 through the channels, and the nets along a row run in
the standard cells between rows. The earlier versions of the script stacked
each memory in a column across the height of the core, which left M6 as the
only layer for the nets between the two sides of a column, and global
routing stopped with congestion along the widest pair. A channel of 22 um
leaves rows of more than 17 um between the halos, long enough for taps.

The script stops with an error if a macro is not a register file, if a
memory has no row, if memories that alternate have different tile counts, if
a row is wider than the core less 18 um on each side, if the rows would be
less than 18 um apart, or if no shift brings a pin edge into a strap window.

Pin placement of ang_tracker
----------------------------

The pins of every unit are placed by the router for the least wire length,
on every track of M4 and M5. Each unit is laid out alone, so any edge can
take any port. In the tracker, two listed paths cross the unit on a small
share of the period: the read data, from the payload registers and the
tiles of the write buffer and the line park to ``lane_payload_o`` (10 %
from ``data_rd_rsp_*``), and the last round, from ``lane_result_*`` to
``prot_r_*`` (20 %). Their ports are therefore placed on the top edge of the
die, next to the top macro row, by ``syn/pnr/ang_tracker/pins.tcl`` before
the router places the pins. The line intake runs on 28 % from any of its four
sources through the intake arbiter to the readies of the others, so the same
script gives all of its ports the upper half of the left edge. The fields that
the arbiter reads and the readies share a band of 40 um at the bottom of that
half, so that the arbiter lies beside every end of the path, and the data and
strobes of the internal requests, which only pass the claim select, take the
rest. Within its span, bit b of the lane result and bit b of ``prot_r_o``
form an ordered pair of neighbouring pins, so that the last select of that
bit can sit between them.

===============================  ===============================================
ports                            place
===============================  ===============================================
line bits 64c to 64c+63 of       top edge, over the x span of buffer tile c and
``data_rd_rsp_i``,               park tile c
``reenc_rd_rsp_i``,
``lane_payload_o``,
``lane_result_i`` and
``prot_r_o``
tweak of ``lane_payload_o``      top edge, over the two tweak tiles
other bits of these ports,       top edge, anywhere
``data_rd_rsp_valid_i``,
``reenc_rd_rsp_valid_i``,
``lane_issue_valid_o``,
``lane_issue_o``,
``lane_result_valid_i``,
``prot_r_valid_o``
``rd_line_*``, ``wr_line_*``,    left edge, 0 to 40 um above the middle
``wr_beat_valid_i``,
``wr_beat_ready_o``, the
valids and readies of
``walk_req``, ``cmd_req`` and
``sweep_req``,
``init_hold_valid_i``,
``init_hold_page_i``, and the
operation, line, key and tag
of ``walk_req_i``,
``cmd_req_i`` and
``sweep_req_i``
data and strobes of              left edge, from 40 um above the middle to the
``walk_req_i``, ``cmd_req_i``    top
and ``sweep_req_i``
every other port                 any edge
===============================  ===============================================

The script finds the tiles by their instance names and checks the width of
each port it splits, because the offset of the line data inside each port
follows from the port's struct. It stops with an error if a tile is missing,
a width differs or an intake port is missing. About 2,700 pins go to the top
edge, 320 of them over each pair of about 39 um, and 348 and 1,728 to the two
parts of the left edge.

Constraints
-----------

The clock ``clk`` on ``clk_i`` has a period of 2,353 ps (425 MHz) and 50 ps of
uncertainty for setup and hold. Every pin of the block other than ``clk_i``
has a maximum delay of 30 % and a minimum delay of 5 % of the period, and
outputs have a load of 2 fF. The ports of a unit get the maximum delays of
Unit boundaries below and the same minimum delay.

The reset ``rst_ni`` is asserted asynchronously and released on a rising edge
of ``clk_i`` by the SoC's reset synchronizer. Only its assertion, the falling
edge, is a false path. Its release is timed as recovery and removal at every
reset pin, and as setup and hold where it is logic: in the readies of
``ang_front``, ``ang_mem``, ``ang_tree`` and ``ang_reenc``, and in the APB
access of ``ang_regs``. The pin drives every unit directly, so ``rst_ni`` keeps
the delays of a block pin (30 % and 5 %) in every unit. Under the unit rule of
50 % the sweep start ready of ``ang_reenc``, which is ``rst_ni`` itself, would
have had no time left.

Synthesis leaves the reset net unbuffered, together with the logic that reads
it, and the router buffers it in its repair after placement. Timed before
layout, the reset is therefore an ideal net from the pin, and the recovery
slack of a synthesized netlist is the time left for the buffers that layout
adds. The release paths through logic are timed on the gates that synthesis
built.

The port delays refer to a virtual clock, ``clk_ports``. From the floorplan
on, the router gives the virtual clock the earliest and latest arrival of the
clock at the unit's registers as its source latency, so that a port path is
timed against neighbours clocked by a tree like the unit's own. Against an
ideal edge, every registered input would fail hold by the insertion delay of
the tree, and every output would lose it from its setup budget. The command
that sets this up belongs to the router and is kept with the tool settings.

A chip runs at one corner at a time, and the units on both sides of a port
are clocked by trees of the same chip at that corner, so the far side sees
the insertion delay of that corner, not that of the other one. The layout and
its sign-off report therefore time each corner as a mode of its own. In each
mode ``clk_ports`` gets, as early and late source latency, the earliest and
latest rising arrival of ``clk`` at the unit's registers at that corner. A
path into the unit is launched at the latest arrival and a path out of it is
captured at the earliest, so the spread of the unit's own tree counts against
the port budget on both sides, and hold is checked the other way round.

The flow reads its constraints into one mode. From the clock tree on, the
steps that repair timing (the tree with its hold repair, global routing, the
detailed route with its hold repair on extracted wires) and the final report
first copy the constraints into one mode per corner
(``syn/pnr/corner_modes.tcl``), and the router then aligns ``clk_ports`` in
each mode to the tree of its corner. Before the tree the clock is ideal, the
latency is zero at both corners, and the steps read ``WC`` alone. The
sign-off report (``syn/pnr/report.tcl``) sets the latencies itself from the
routed tree, and it stops with an error when a path to an output is not
captured at the latency that it set. The latencies of each corner are written
to the slack file and the summary.

This rests on the tree of the block bringing the clock to the registers of
every unit within the spread of each unit's own tree at the same corner. No
layout of the block checks that, because the block is laid out one unit at a
time.

Before the repairs had a mode per corner, both corners shared one latency of
``clk_ports``: the earliest arrival at ``BC`` and, as late value, the latest
of the earliest arrivals at ``WC``. After the tree of ``ang_mem`` that was
103.1 ps and 191.8 ps, where the tree delivered the clock at 188.4 to
203.7 ps at ``WC`` and at 103.1 to 115.4 ps at ``BC``. At ``WC`` a path from
an input was launched 85 ps earlier than the sign-off launches it for hold
and 12 ps earlier for setup, and a path to an output was captured 85 ps
earlier for setup. The hold repair therefore padded paths from inputs at
``WC`` that the sign-off does not need, and the setup repair worked on
output paths that the sign-off passes, while it saw input paths a little
short of their sign-off length. The two flows gave these layouts.

Both flows ran on the RTL of ``c46a681`` with
``make pnr-<unit> PNR_THREADS=2``, the one-mode flow as ``c46a681`` has it
and the other with the hooks that followed it. The run of ``ang_aes`` with a
mode per corner was killed by the machine's memory limit in its clock tree
step and was taken on from that step by the same flow call. Hold buffers are
those that the repairs inserted after the tree (with
``syn/pnr/cts_hold.tcl``), after global routing and on the routed wires.
Slack is in ps.

=========  ========  =======  ===========================  =====  ====  =====  ====
unit       repairs   cells    hold buffers                 setup  hold  setup  hold
                     after    (tree, global                WC     WC    BC     BC
                     layout   route, routed
                              wires)
=========  ========  =======  ===========================  =====  ====  =====  ====
ang_mem    one mode  47,087   9,858 (9,495, 319, 44)       3.3    78.1  158.9  10.2
ang_mem    per mode  46,331   8,962 (8,924, 18, 20)        7.4    52.4  163.3  10.1
ang_front  one mode  40,623   8,884 (8,464, 371, 49)       53.8   74.2  208.0  9.2
ang_front  per mode  39,700   8,073 (7,909, 75, 89)        48.0   71.2  205.8  9.9
ang_aes    one mode  384,105  27,308 (21,632, 5,550, 126)  5.7    72.8  251.3  10.0
ang_aes    per mode  369,245  14,953 (13,662, 1,092, 199)  66.1   15.0  285.3  10.0
=========  ========  =======  ===========================  =====  ====  =====  ====

Every run passed the sign-off checks. In the one-mode layout of ``ang_aes``,
timed as the sign-off times it, 7,942 hold buffers lay on a worst hold
path at ``WC`` that starts at an input, each with at least 150 ps of hold
slack at ``WC``, and 11,504 hold buffers in all had at least
75 ps on their worst hold path at both corners. In the layout with a mode
per corner these counts are 1,258 (78 of them with 150 ps or more) and 139.
The worst setup path at ``WC`` of ``ang_aes`` moved from the lane issue into
``lane_ecb_q`` (+5.7 ps) to the read data into the round state
(``u_lanes.state_q``, +66.1 ps). In ``ang_mem`` most hold buffers serve
paths between registers at ``BC``, and 856 lay on paths from inputs before
the change, against 8 after it. ``ang_front`` lost 5.8 ps of setup slack at
``WC`` on its worst path, from ``prot_r_valid_i`` into the R merge, which
was not looked into further.

Unit boundaries
---------------

Every unit is synthesized and laid out alone, so its constraints must leave
room for the logic on the far side of each port. A port between two units
gets half the period on each side: its input or output delay is 50 % of the
period. The logic of two units that meet on one wire then fits one period
less the uncertainty, whichever side holds the register. A unit port that is
a pin of the block keeps the 30 % of the block (``s_*`` of ``ang_front``,
``m_*`` of ``ang_mem``, and the APB ports and ``irq_o`` of ``ang_regs``).

A path from an input to an output of one unit counts in every unit it
crosses, and under this rule the middle unit has no time left for it. Such a
path meets its budget only when its ports have a split of their own. The
shares of one split add up to the period, and a port named in a split has
that delay for every path through it. The listed paths are these.

==========  ===========  =============================================  =========  =====  ===========================
path        unit         ports                                          budget     share  partner
                                                                        (ps)
==========  ===========  =============================================  =========  =====  ===========================
read beat   ang_mem      ``data_rd_rsp_valid_o``, ``data_rd_rsp_o``,    471        20 %   ``ang_tracker``
                         ``reenc_rd_rsp_valid_o``, ``reenc_rd_rsp_o``
read beat   ang_tracker  from ``data_rd_rsp_*`` and ``reenc_rd_rsp_*``  1,294      55 %   ``ang_mem``, ``ang_aes``
                         to ``lane_issue_valid_o``, ``lane_issue_o``
read beat   ang_aes      ``lane_issue_valid_i``, ``lane_issue_i``       588        25 %   ``ang_tracker``
read data   ang_mem      as the read beat                               471        20 %   ``ang_tracker``
read data   ang_tracker  from ``data_rd_rsp_*`` and ``reenc_rd_rsp_*``  235        10 %   ``ang_mem``, ``ang_aes``
                         to ``lane_payload_o``
read data   ang_aes      ``lane_payload_i``                             1,647      70 %   ``ang_tracker``
last round  ang_aes      ``lane_result_valid_o``, ``lane_result_o``     1,459      62 %   ``ang_tracker``
last round  ang_tracker  from ``lane_result_*`` to ``prot_r_valid_o``,  471        20 %   ``ang_aes``, ``ang_front``
                         ``prot_r_o``
last round  ang_front    ``prot_r_valid_i``, ``prot_r_i``               424        18 %   ``ang_tracker``
intake      ang_front    ``rd_line_valid_o``, ``rd_line_o``             941        40 %   ``ang_tracker``
intake      ang_policy   ``walk_req_valid_o``, ``walk_req_o``           941        40 %   ``ang_tracker``
intake      ang_regs     ``cmd_req_valid_o``, ``cmd_req_o``             941        40 %   ``ang_tracker``
intake      ang_reenc    ``sweep_req_valid_o``, ``sweep_req_o``         941        40 %   ``ang_tracker``
intake      ang_tracker  from ``rd_line_*``, ``walk_req_*``,            659        28 %   the units on either side
                         ``cmd_req_*`` and ``sweep_req_*`` to
                         ``wr_beat_ready_o``, ``walk_req_ready_o``,
                         ``cmd_req_ready_o``, ``sweep_req_ready_o``
intake      ang_front    ``wr_beat_ready_i``                            753        32 %   ``ang_tracker``
intake      ang_policy   ``walk_req_ready_i``                           753        32 %   ``ang_tracker``
intake      ang_regs     ``cmd_req_ready_i``                            753        32 %   ``ang_tracker``
intake      ang_reenc    ``sweep_req_ready_i``                          753        32 %   ``ang_tracker``
write rsp   ang_mem      ``data_wr_rsp_*``, ``reenc_wr_rsp_*``,         353        15 %   ``ang_tracker``
                         ``meta_wr_rsp_*`` (valid and response)
write rsp   ang_tracker  from the three write responses to their        353        15 %   ``ang_mem``
                         readies
write rsp   ang_mem      ``data_wr_rsp_ready_i``,                       1,647      70 %   ``ang_tracker``
                         ``reenc_wr_rsp_ready_i``
policy      ang_tracker  ``pol_req_valid_o``, ``pol_req_o``             1,412      60 %   ``ang_policy``
policy      ang_policy   ``req_valid_i``, ``req_i``                     941        40 %   ``ang_tracker``
integrity   ang_regs     ``integrity_key_valid_o``,                     471        20 %   ``ang_aes``
                         ``integrity_key_o``
integrity   ang_aes      ``integrity_key_valid_i``,                     1,882      80 %   ``ang_regs``
                         ``integrity_key_i``
pad         ang_tracker  ``pad_req_valid_o``, ``pad_req_o``             941        40 %   ``ang_aes``
pad         ang_tree     ``pad_req_valid_o``, ``pad_req_o``             941        40 %   ``ang_aes``
pad         ang_aes      from ``pad_req_valid_i``, ``pad_req_i`` to     635        27 %   ``ang_tracker``, ``ang_tree``
                         ``pad_req_ready_o``
pad         ang_tracker  ``pad_req_ready_i``                            776        33 %   ``ang_aes``
pad         ang_tree     ``pad_req_ready_i``                            776        33 %   ``ang_aes``
memory req  ang_front    ``byp_ar_valid_o``, ``byp_aw_valid_o``,        1,059      45 %   ``ang_mem``
                         ``byp_w_valid_o``
memory req  ang_tracker  ``data_*_req_valid_o``,                        1,059      45 %   ``ang_mem``
                         ``reenc_*_req_valid_o``,
                         ``meta_*_req_valid_o``
memory req  ang_tree     ``meta_rd_req_valid_o``,                       1,059      45 %   ``ang_mem``
                         ``meta_wr_req_valid_o``
memory req  ang_mem      from the nine request valids to the nine       353        15 %   the units on either side
                         request readies
memory req  ang_front    ``byp_ar_ready_i``, ``byp_aw_ready_i``,        941        40 %   ``ang_mem``
                         ``byp_w_ready_i``
memory req  ang_tracker  ``data_*_req_ready_i``,                        941        40 %   ``ang_mem``
                         ``reenc_*_req_ready_i``,
                         ``meta_*_req_ready_i``
memory req  ang_tree     ``meta_rd_req_ready_i``,                       941        40 %   ``ang_mem``
                         ``meta_wr_req_ready_i``
config      ang_regs     ``cfg_o``, ``init_hold_valid_o``,              424        18 %   every unit with ``cfg_i``
                         ``init_hold_page_o``
config      ang_tracker  ``cfg_i``, ``init_hold_valid_i``,              1,929      82 %   ``ang_regs``
                         ``init_hold_page_i``
config      others       ``cfg_i`` of ``ang_front``, ``ang_policy``,    1,929      82 %   ``ang_regs``
                         ``ang_mem``, ``ang_tree``, ``ang_reenc``
==========  ===========  =============================================  =========  =====  ===========================

The read beat leaves ``ang_mem`` from its port register through the fall-through
of the response queues, so the memory port needs only a small share. The tracker
selects the returning tracker's fields by the tag and decides the lane issue,
and ``ang_aes`` addresses its key RAM and sets its lane start flag. The data of
the same beat passes the tracker's payload select into the first cipher stage
of ``ang_aes``, which holds the whitening and the first round. The last round
runs from the final cipher stage of ``ang_aes`` through the tracker's result
slot into the R register of ``ang_front``. There the line selects its slot
in the R merge with one gate, because the merge decides the protected turn
from registers and the bypass input alone. ``make boundary-ang_front`` met
the front's side of the last round with +119 ps on revision ``1623d65``,
where the earlier merge had +20 ps. The shares were sized from the
worst slack of each side in the runs below.

The intake, write response and policy request splits cover the tracker's
misses of the run on ``9dabdd3`` below. A user read line, a walk, a command
or a sweep request passes the tracker's intake arbiter into the readies of
the other sources in the same cycle. A write response passes the tracker's
response select into the ready of another response class. The policy
request leaves from an entry's request register through the pick. Their
shares were sized from the worst port paths of each side in the netlists of
that run, timed again with the new shares: the front's ``rd_line_valid_o``
takes 844 ps, the tracker's intake 473 ps, ``ang_reenc``'s
``sweep_req_ready_i`` 650 ps, and every other side less. The tracker then
meets every port path of that netlist with +21 ps. On the present revision
``make boundary-ang_tracker`` met every side of the three (least +24 ps)
before the splits below were added.

The pad request runs from the request register of the tracker or the tree
through the pad pick of ``ang_crypto_share`` into ``ang_aes``, whose ready
reads the key size of the requested slot to keep the pad lane's result cycles
apart, and back into the requester's load enable. The requesters rely on the
fixed pad latency, so the check stays in ``ang_aes``. The memory request
runs from the request valids of ``ang_front``, the tracker and the tree
through the class arbitration of ``ang_mem`` into the readies of every class.
Both splits were sized from the worst port path of each side in the netlists
of this revision: the tree's ``pad_req_o`` takes 744 ps (from its pad queue),
the pad ready inside ``ang_aes`` 261 ps (393 ps after layout, where the
clock tree of the unit adds its spread of about 100 ps to a path between two
ports), the tracker's ``pad_req_ready_i`` 511 ps, the tracker's request valids 858 ps, its readies 821 ps
(``reenc_wr_req_ready_i``), and the arbitration inside ``ang_mem`` 133 ps.
The configuration and the page initialization hold leave ``ang_regs`` from
registers (``cfg_q``, with the epoch from the command unit's ``epoch_q``,
``hold_q`` and ``cmd_q``), so that unit needs only a small share. The
receivers get the rest, which the tracker needs for the paths from
``cfg_i`` and ``init_hold_valid_i`` through its intake into
``wr_beat_ready_o``. In the netlist of ``ang_regs`` the hold page takes
228 ps, because ``cmd_q`` also drives the command logic.
The integrity key leaves ``ang_regs`` from registers (``ikey_load_q`` and
the state of its load), and ``ang_aes`` runs one key step on it on the way
into its register of round key 1. With the ordinary 50 % that path missed
by 32.1 ps at ``WC`` in the layout of revision ``74bd4e3``. On revision ``ac628d9`` ``make boundary-ang_regs`` met the
regs side with +246 ps and ``make boundary-ang_aes`` the aes side with
+412 ps.

The read data split gives ``ang_aes`` 70 %. Its first stage needed 63 % in
synthesis, and its layout at 64 % (revision ``1623d65``), timed at each corner against that
corner's own tree (Constraints), missed at ``WC`` by 71.8 ps on this path,
because the layout adds wires and the 106 ps spread of the unit's tree.
``make boundary-ang_aes`` met the new share with +222 ps on revision
``ac628d9``, and ``make boundary-ang_tracker`` met the tracker's side with
+228 ps on revision ``74bd4e3`` (whose tracker and constraints of the
tracker equal those of ``ac628d9``), from its payload source register
(``payload_source_q``) to ``lane_payload_o``. Every other side of the
tracker met its share in that run too, the least being +83 ps (line
intake, from ``rd_line_i``).

The constraints tell the block from a unit by the name of the current
design: ``ang_top`` takes 30 % on every pin, and any other design the unit
rule. Synthesis and the router read the same file, and gave the same required
times at the ports of ``ang_mem``. Every port named in a split or in the pins
of a unit must exist with the given direction, or reading the constraints
fails, and synthesis ends with an error when any constraint fails to run.
``ang_mcache`` is laid out alone only on the way to ``ang_tree``, whose
layout times the ports of the cache inside it, so it keeps 30 % on every port
and is not checked.

The minimum delays stay at 5 % on both sides of every port, so hold across a
unit boundary has no budget: each unit assumes that the far side adds 118 ps.
The layout results above were measured with 30 % on every unit port, before
this rule.

``make boundary`` synthesizes every laid-out unit but ``ang_mcache`` with
these constraints (file lists and parameters as for layout), times it at the
slow corner without wires, and lists each port path that misses its budget,
by start and end group with the worst slack. A miss is unlisted when the path
starts or ends at a port without a split, and listed otherwise. The target
fails on a miss of either kind and on a unit without a complete report. It
also gives the worst slack on each side of every split, met or not. Only the
worst path to each endpoint is seen, so a second failing start of the same
endpoint shows once the first is fixed. It runs outside CI, because the ten
units take about 45 minutes on two threads.

``make boundary-pins`` takes the default top of ``make synth`` and lists every
register, macro and output pin that an input pin reaches through logic alone
outside the unit that owns the pin (``s_axi_*`` in ``ang_front``, ``m_axi_*``
in ``ang_mem``, ``apb_*`` in ``ang_regs``). Clock and reset are not checked,
and output pins are listed but pass. The target fails on any endpoint in
another unit.

The first ``make boundary`` ran on revision ``1e06bf0``, before the memory
port registered its responses. There the R inputs of ``ang_mem`` reached the
tracker's read ports in the same cycle and missed by 463 ps, and
``make boundary-pins`` found the ``m_axi`` R inputs in ``ang_tracker``,
``ang_aes``, ``ang_tree`` and ``ang_front``, ``s_axi_rready_i`` in the bypass
R queue of ``ang_mem``, and the APB inputs in the error log of ``ang_err``.
On revision ``9dabdd3``, which registers the memory responses and captures
the s_axi and APB inputs, no input pin reaches another unit in the
synthesized top (1,166,978 cells, 499 s of synthesis on two threads). The APB select, enable and write
reach ``apb_pready_o`` and ``apb_pslverr_o`` through ``ang_regs``, which
passes.

The misses below are those of ``make boundary`` on revision ``9dabdd3``,
which holds both changes, with the shares of that revision. The netlist of
``ang_aes`` was synthesized with 60 % for its read data and timed again at
62 %. The ten units took about 20 minutes in two parallel halves of two
threads each (the first run, one unit at a time on a loaded machine, took
46 minutes). Synthesis of ``ang_tracker`` and ``ang_aes`` found the clock
out of reach because of their worst path, and then stops improving the
other paths, so their smaller misses may shrink once the worst one is fixed.

===========  ===========  ==============================  ===============================  =======================================
unit         slack (ps)   from                            to                               units crossed
===========  ===========  ==============================  ===============================  =======================================
ang_aes      -879         ``lane_issue_i``                ``lane_issue_ready_o``           tracker, ``ang_aes``, tracker
ang_front    -848         ``prot_r_valid_i``              ``byp_r_ready_o``                tracker, ``ang_front``, ``ang_mem``
ang_tracker  -460 to      ``rd_line_i``                   ``wr_beat_ready_o``,             ``ang_front``, tracker, and
             -372                                         ``sweep_req_ready_o``,           ``ang_front``, ``ang_reenc``,
                                                          ``walk_req_ready_o``,            ``ang_policy`` or ``ang_regs``
                                                          ``cmd_req_ready_o``
ang_aes      -317         ``pad_req_i``                   ``pad_req_ready_o``              tracker or tree, the crypto share
                                                                                           of the top, ``ang_aes``, and back
ang_tree     -309         ``mac_store_i``                 ``ctr_req_ready_o``              tracker, ``ang_tree``, tracker
ang_tree     -291         ``ctr_req_i``                   ``mac_store_ready_o``            tracker, ``ang_tree``, tracker
ang_front    -280         ``byp_r_valid_i``               ``byp_r_ready_o``                ``ang_mem``, ``ang_front``, ``ang_mem``
ang_mem      -206 to      ``cfg_i``                       the nine request readies         ``ang_regs``, ``ang_mem``, its clients
             -167
ang_reenc    -125         ``sweep_start_i``               ``sweep_start_ready_o``          ``ang_tree``, ``ang_reenc``, ``ang_tree``
ang_tracker  -114         ``reenc_wr_rsp_valid_i``        ``meta_wr_rsp_ready_o``          ``ang_mem``, tracker, ``ang_mem``
ang_tracker  -95          ``data_wr_rsp_valid_i``         ``reenc_wr_rsp_ready_o``         ``ang_mem``, tracker, ``ang_mem``
ang_tracker  -89, -58     ``data_wr_rsp_valid_i``         ``u_resp.int_rsp_q``,            ``ang_mem``, tracker
                                                          ``u_crypto.stored_q``
ang_tree     -86          ``cfg_i``                       ``sweep_page_o``                 ``ang_regs``, ``ang_tree``, ``ang_regs``
ang_regs     -75          ``key_zero_ready_i``            ``contain_clear_valid_o``        ``ang_aes``, ``ang_regs``, ``ang_err``
ang_tracker  -16          ``pol_request_q`` of an entry   ``pol_req_o``                    tracker, ``ang_policy``
===========  ===========  ==============================  ===============================  =======================================

Every side of the listed splits meets its share, with the least slack +7 ps
(``ang_aes``, last round), +22 ps (``ang_mem``, read beat), +24 ps
(``ang_aes``, read data) and +92 ps (``ang_front``, last round). The tracker
keeps more than 200 ps on each of its sides. ``ang_mac``, ``ang_policy`` and
``ang_err`` have no port path over budget, but on the first run the wire
estimate of synthesis missed 81 ps on the path of ``ang_mac`` from ``req_i``
into ``product_q``. All 27 misses are unlisted, so ``make boundary`` fails.

Every miss of ``ang_aes``, ``ang_front``, ``ang_mem``, ``ang_reenc`` and
``ang_regs`` in that table has since been removed. The lane issue ready of
``ang_aes``, the bypass R ready of ``ang_front``, the sweep start ready of
``ang_reenc`` and the containment clear of ``ang_regs`` now come from
registers, and ``ang_mem`` takes the metadata share from a register. Once the
configuration paths of ``ang_mem`` were gone, the request valids of every
class showed up behind them on the same readies (up to -183 ps), and these
and the pad ready of ``ang_aes`` got the pad and memory request splits.
``make boundary-ang_aes boundary-ang_front boundary-ang_mem
boundary-ang_reenc boundary-ang_regs`` then passed with no miss of either
kind (about 10 minutes on two threads, one unit at a time), and again for
the last four after the configuration split was added. The least slack
of each unit's splits is +82 ps (``ang_aes``, pad ready, at the first share
of 18 %, and +294 ps when the netlist is timed again at 27 %), +20 ps
(``ang_front``, last round, +69 ps in the first run), +61 ps (``ang_mem``,
write response), +121 ps (``ang_reenc``, intake) and +148 ps (``ang_regs``,
configuration). The netlists of
``ang_tracker`` and ``ang_tree`` from the same revision, timed again with the
new splits without a new synthesis, meet both new splits on their sides, with
the least slack +69 ps (the tracker's ``reenc_wr_req_ready_i``) and +147 ps
(the tree's ``pad_req_o``), and +215 ps for the tracker's
``pad_req_ready_i`` at 33 %. The tracker misses only at ``cfg_i`` into the
request registers of its entries (-17 ps), and the tree kept its three
misses of the table (-339, -323 and -86 ps), which its request holding
registers and registered range base then removed (design review, row 70).

``make boundary`` over all ten units on the RTL of ``377e1a6`` (254 s on a
quiet machine, five units at a time) found no unlisted path and one listed
split missed: ``reenc_wr_req_ready_i`` of ``ang_tracker`` reaches the pick
mask of the sweep store with -74 ps against the 40 % of the memory request
that the requester gets. In the same run ``ang_mem`` has +114 ps on its 15 %
and the tracker's request valids +97 ps on their 45 %, so the shares can be
balanced to fit. They were left as they are because ``ang_mem`` was laid
out with them. Every other split meets its budget, the least being +20 ps
(``ang_front``, last round), +61 ps (``ang_mem``, write response) and +79 ps
(the tracker's intake).

The units were then laid out with these constraints, and the results are
in Layouts of every unit but the tracker.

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
recovery and removal      worst recovery and removal slack at every reset
slack not negative        pin, at ``WC`` and ``BC``, likewise
release slack not         worst setup and hold slack of the paths from the
negative                  rising edge of ``rst_ni`` through logic, at ``WC``
                          and ``BC``, where the unit has such paths
every reset pin timed     the reset pins that ``rst_ni`` reaches all have a
                          recovery check
port clock latency        each corner's earliest and latest arrival of
                          ``clk`` at the unit's registers, set and checked
                          by ``syn/pnr/report.tcl`` (Constraints)
========================  ====================================================

``syn/pnr/summary.py`` checks these and writes the summary. Setup and hold
there leave out recovery and removal, which have columns of their own. The
summary also gives the wall time of the whole target (``wall_s``) and of the
routing step with its hold repair and second route (``route_s``). The
report step also writes the three worst paths of each kind at each corner,
and those from the rising edge of ``rst_ni``, to ``timing.log`` in the unit's
folder.

The timing of a synthesized netlist (``make synth`` and
``make synth-unit``) and ``make boundary`` give the same reset figures at the
slow corner and fail when one is negative or a reset pin is left untimed.

Equivalence is checked by its own target, described below. The gate-level
test of the synthesized netlist is not part of ``make pnr``.

Reset release
-------------

Every figure of this section was measured on the RTL of revision
``3db98c8``, with the fully associative line-lock table of the tracker.
Slack is in ps.

Synthesized and timed at the slow corner (``make synth-default``,
``SYN_THREADS=3``), the default top has 1,264,138 cells and 56,928 reset
pins, every one of them timed. The reset net is ideal there, so the recovery
slack is the time left for the buffers that layout adds to it.

==============================  =======
check                           slack
==============================  =======
setup                           +287.8
hold                            -0.2
recovery                        +1609.6
removal                         +24.8
release through logic, setup    +699.9
release through logic, hold     +101.3
==============================  =======

``make synth-minimal`` gives the minimal build 792,769 cells and 30,070
reset pins, all timed, with +335.9 ps setup, +6.1 ps hold, +1,609.6 ps
recovery, +24.8 ps removal and +553.6 ps and +144.6 ps on the release paths.

The hold path runs from a tag row register of the MAC bank of the 32 KiB
metadata cache into its macro (``u_mac_bank.tag_row4_q``) and does not
involve the reset. ``make boundary`` on the same RTL found no port path over
budget and no missed reset check in any of the ten units.
``ang_tracker`` meets every reset check of ``make boundary-ang_tracker``
with the reset net ideal (34,422 reset pins, recovery +1,609.6 ps, removal
+24.8 ps, no release path through logic).

Layouts of every unit but the tracker
-------------------------------------

Every unit but ``ang_tracker`` was laid out with the release of ``rst_ni``
timed and with each corner timed against its own tree (Constraints), one
unit at a time with ``make pnr-<unit> PNR_THREADS=4`` and then
``make eq-<unit> EQ_THREADS=4``, on a machine shared with other jobs. The
revision is the commit whose RTL and constraints the run read. The RTL of
the units of earlier revisions is the same at ``1218e0d`` but for comments
and formatting. ``ang_mcache`` and ``ang_tree`` have an 8 KiB cache. Cells
after layout are standard cells without taps and fillers, and the proof
time is its wall time.

==========  ===========  ========  ======  ===  ======  =========
unit        revision     cells     reset   DRC  result  proof
                         after     pins                 (exit,
                         layout                         time)
==========  ===========  ========  ======  ===  ======  =========
ang_front   ``1623d65``  40,574    750     0    pass    0, 28 s
ang_mem     ``ec4f2b8``  47,043    230     0    pass    0, 12 s
ang_aes     ``ac628d9``  383,979   383     0    pass    0, 172 s
ang_mac     ``1218e0d``  140,271   6       0    pass    0, 25 s
ang_reenc   ``1218e0d``  2,669     46      0    pass    0, 2 s
ang_err     ``1218e0d``  6,136     190     0    pass    0, 3 s
ang_regs    ``1218e0d``  21,553    2,379   0    pass    0, 5 s
ang_policy  ``1218e0d``  31,189    1,124   0    pass    0, 10 s
ang_mcache  ``1218e0d``  71,228    2,586   0    pass    0, 13 s
ang_tree    ``1218e0d``  268,155   11,955  0    pass    0, 1,218 s
==========  ===========  ========  ======  ===  ======  =========

The latency is the earliest and latest rising arrival of ``clk`` at the
unit's registers, which the report gives the port clock. Slack is in ps.

==========  ======  ===========  ======  =====  ========  =======  =======  =======
unit        corner  latency      setup   hold   recovery  removal  release  release
                                                                   setup    hold
==========  ======  ===========  ======  =====  ========  =======  =======  =======
ang_front   WC      165.2/187.4  51.5    74.2   1278.1    141.5    408.5    261.5
ang_front   BC      92.4/107.9   208.0   9.0    1441.7    97.1     755.5    156.4
ang_mem     WC      172.6/194.1  3.3     77.2   1371.3    158.5    343.1    213.7
ang_mem     BC      94.3/109.2   158.9   9.5    1481.8    107.2    499.8    132.1
ang_aes     WC      301.1/411.9  5.7     67.1   952.7     246.1    none     none
ang_aes     BC      182.3/245.9  251.3   7.6    1270.2    148.9    none     none
ang_mac     WC      169.9/186.1  116.3   75.4   1488.9    136.4    none     none
ang_mac     BC      97.9/109.1   622.6   10.0   1539.1    98.9     none     none
ang_reenc   WC      69.7/79.4    95.4    75.6   1400.6    83.1     279.5    258.6
ang_reenc   BC      36.7/42.2    354.3   9.9    1494.5    77.3     354.3    162.2
ang_err     WC      109.9/122.2  497.9   75.7   1482.7    117.9    none     none
ang_err     BC      59.0/66.9    818.2   9.3    1538.8    93.2     none     none
ang_regs    WC      149.1/165.8  83.5    72.5   936.8     133.9    576.1    348.2
ang_regs    BC      78.7/90.0    256.8   8.5    1274.3    99.3     736.6    202.0
ang_policy  WC      170.4/193.3  226.9   75.4   1273.2    152.7    none     none
ang_policy  BC      96.1/110.8   502.2   8.7    1433.8    110.6    none     none
ang_mcache  WC      230.1/260.8  124.6   75.0   785.6     314.2    none     none
ang_mcache  BC      126.9/155.6  504.5   9.0    1197.7    182.4    none     none
ang_tree    WC      265.5/370.7  46.3    67.0   330.1     199.1    192.1    199.5
ang_tree    BC      155.1/217.5  296.6   5.5    984.5     126.7    296.6    182.8
==========  ======  ===========  ======  =====  ========  =======  =======  =======

Every unit routed every net with no router DRC violation and no antenna
violation, every reset pin that ``rst_ni`` reaches was timed, and every
reset check is met at both corners. The worst setup path at ``WC`` of each
unit is a port path but in ``ang_policy``:

==========  ======  ===========================================  ====================================
unit        slack   from                                         to
==========  ======  ===========================================  ====================================
ang_front   +51.5   ``prot_r_valid_i``                           ``u_rmerge.u_refused.count_q``
ang_mem     +3.3    ``gen_r_queue[3].u_r_queue.u_fifo.count_q``  ``reenc_rd_rsp_o``
ang_aes     +5.7    ``lane_issue_valid_i``                       ``lane_ecb_q``
ang_mac     +116.3  ``req_i``                                    ``product_q``
ang_reenc   +95.4   ``sweep_start_i``                            ``table_q``
ang_err     +497.9  ``retry_pass_i``                             ``retry_q``
ang_regs    +83.5   ``retry_count_i``                            ``u_retry_count.value_q``
ang_policy  +226.9  ``u_walker.state_q``                         ``u_walker.req_line_q``
ang_mcache  +124.6  ``mshr_blocked_i``                           ``walk_alloc_idx_o``
ang_tree    +46.3   ``pad_rsp_i``                                ``u_walk.gen_slot[2].u_slot.slot_q``
==========  ======  ===========================================  ====================================

``ang_mem`` and ``ang_aes`` pass by a few picoseconds, on the read beat of
each. In ``ang_aes`` the next are the integrity key into its round key 1
(+7.0 ps) and the lane issue into the registered key id of the size lookup
(+8.5 ps). The router builds the reset net as chains of buffers that repair
slew and load, not as a balanced tree, so its delay grows with the die. At
``WC`` it takes about 190 ps in ``ang_reenc``, 680 ps in ``ang_regs``,
640 ps in ``ang_aes`` (17 buffers), 820 ps in ``ang_mcache`` and 1,260 ps
in ``ang_tree`` (18 buffers each), against a recovery budget of about
1,600 ps. ``ang_tree`` therefore has the least recovery margin, +330.1 ps
at ``WC``.

Timed with one latency over both corners, as the report did before, the
same layouts fail or pass by less where a port path meets the tree of the
other corner. The report of ``7df6522``, run by hand on the routed results
of the tables above, gives ``ang_mem`` -75.0 ps at ``WC`` (as the same
layout gave before), ``ang_aes`` -44.3 ps and ``ang_mcache`` +36.2 ps,
against +3.3, +5.7 and +124.6 ps with each corner alone. The layout of
``ang_front`` on revision ``7df6522`` (43,056 cells, before the change of
its R merge) went the other way, from -10.7 ps to -24.3 ps, because a path
from an input is now launched at the latest arrival of the tree (191.0 ps),
not at the router's 177.4 ps. Before the changes of Unit boundaries and of
its key store, ``ang_aes`` missed at ``WC`` by 71.8 ps with 64 % for its
read data, and by 46.0 ps with 70 %, from round key 1 of the tweak key
(-46.0 ps), the integrity key (-32.1 ps), the lane's key size (-17.6 ps)
and the read data (-12.9 ps), 51 endpoints in all.

Results with the reset untimed
------------------------------

The figures of this section were measured while ``rst_ni`` was a false
path, so no reset check was made, and with one latency of the port clock
over both corners. For every unit but ``ang_tracker`` they are replaced by
Layouts of every unit but the tracker. Every figure in the table below was
measured by one run of ``make pnr`` on the RTL of revision ``edadf5e``, on
the default build at 425 MHz, with the tracker laid out first
(``make -k pnr-ang_tracker pnr eq``). Cells after synthesis are those of the synthesized netlist. Cells
after layout are the standard cells of the finished layout without taps and
fillers, so they include clock, repair and hold buffers. Area is that of the
cells and macros, and slack is the worst at each corner after extraction.
``ang_tracker`` failed in that run and has no row (see Placement of
ang_tracker).

==========  =======  =======  ======  ======  =====  ====  =======  ====  ===  ======
unit        cells,   cells,   macros  area    setup  hold  setup    hold  DRC  routed
            synth    layout           (um²)   WC     WC    BC       BC
                                              (ps)   (ps)  (ps)     (ps)
==========  =======  =======  ======  ======  =====  ====  =======  ====  ===  ======
ang_aes     334,211  375,851  12      50,379  78.4   45.4  395.3    7.5   0    all
ang_mac     123,520  139,161  0       16,020  340.4  14.2  907.0    9.5   0    all
ang_front   23,086   35,334   0       4,391   400.5  23.0  674.8    9.3   0    all
ang_mem     25,632   43,774   0       5,272   201.5  20.1  506.4    8.5   0    all
ang_policy  24,245   31,256   4       5,256   309.1  18.3  1,158.4  9.8   0    all
ang_regs    14,397   21,453   0       2,821   251.3  34.5  597.8    9.4   0    all
ang_err     4,258    6,143    0       793     938.5  34.2  1,233.3  9.4   0    all
ang_tree    192,237  266,322  12      41,921  164.4  23.1  438.3    7.8   0    all
ang_mcache  38,935   76,048   12      17,056  43.1   30.5  415.0    9.1   0    all
ang_reenc   2,009    2,625    0       255     444.8  49.4  774.5    8.7   0    all
==========  =======  =======  ======  ======  =====  ====  =======  ====  ===  ======

Every unit in the table passes the sign-off checks, and none has an antenna
violation. The run took about 35 minutes for the ten units after the
tracker, on four threads, on a machine shared with other jobs. Units whose
RTL did not change since their earlier runs gave the same figures again.

The dies are square, of 104,980 um² (``ang_aes``), 33,925 um² (``ang_mac``),
7,861 um² (``ang_front``), 8,837 um² (``ang_mem``), 10,688 um²
(``ang_policy``), 5,265 um² (``ang_regs``), 1,536 um² (``ang_err``),
89,933 um² (``ang_tree``), 35,368 um² (``ang_mcache``), 578 um²
(``ang_reenc``) and 204,104 um² (``ang_tracker``).

The key RAMs of ``ang_aes`` map to twelve ``fakeregfile_64x64`` macros. Its
worst setup paths at the slow corner run from the state and the direction
flag of stage 3 (``state_q``, ``inverse_q``) through a full round into the
state of stage 4. The worst setup paths of ``ang_mac`` at the slow corner
run from ``req_i`` through the first stage of the carry-less multipliers into
``product_q``. Those of ``ang_front`` are port paths, from the write and
address channel inputs into the skid buffers and from the write router to
``wr_beat_o``, and those of ``ang_policy`` run from the walker state into its
request line. In ``ang_mem`` the worst path runs from the head of the engine
write ID pool (``u_id_pool.head_valid_q``) into its next head, and in ``ang_regs``
from the configuration registers into the table offset of the command queue
(``u_cmd.table_offset_q``).

The worst setup paths of ``ang_mcache`` at the slow corner run from
``mshr_blocked_i``, the MSHRs that parked operations still wait on and
that are kept from a new allocation, through the allocation into the MSHR
lines (``u_mshr.line_q``). Such a
path starts at an input and has only 70 % of the period left after the input
delay. In ``ang_tree`` the worst paths run from the park's MAC-line marks
(``u_park.mac_mark_id_q``) into a walk slot's copy of the MSHR lines
(``u_walk.gen_slot[w].u_slot.mshr_q``). Those of ``ang_reenc`` run from
``sweep_swept_i`` into the next-line pointer (``next_q``). Hold buffers make
up a third of the cells of ``ang_mcache`` after layout (24,285), because
nearly every port bit of the cache ends at a register or a macro pin.

Placement of ang_tracker
------------------------

``make pnr-ang_tracker`` synthesizes the tracker to 436,880 cells and 63
macros (28 ``fakeregfile_128x64`` and 35 ``fakeregfile_64x64``) on a die of
177,896 um². The run was stopped in the setup repair after the clock tree,
because the unit was far from closing. That repair started from a worst setup
slack of -916 ps at the slow corner, with 9,906 failing endpoints, and
reached -680 ps and 8,608 endpoints after five passes. The tracker fails the
setup check, and the fix is in its RTL.

The worst paths of the placed design fall into these groups:

* from ``reenc_rd_rsp_valid_i``, which selects between the two classes of
  read data, through the decode of the response tag into the readers of the
  line-lock table (``u_lock.readers_q``) and the wait masks and
  ``discard_q`` of the entries. The same paths start from the tag bits more
  than 400 ps later, so the select and its fanout over the data bits cost
  most of the time.
* from ``wr_line_i`` through the page compare against the held
  initialization and the source arbiter, into the write buffer macros, the
  beat flags of the entries and the ready outputs.
* from ``pad_rsp_i`` into the metadata FIFO of the crypto stage.
* from the entry state (``op_q``, ``beats_done_q``, ``live_q``) through the
  request picks to ``data_rd_req_o``, ``pol_req_o`` and ``ctr_req_o``, and
  from the policy pick (``u_ops.u_pol_pick.stuck_idx_q``) through about 60
  levels of logic into ``u_crypto.pad_q``.

After that run, the tag and error of the read response were given the data
class valid as their select, which takes the first group off the wide data
select.

Synthesis of the tracker alone (``make synth-unit UNIT=ang_tracker
FILES=rtl/tracker/tracker.f``) is timed at the slow corner without wires.
Before the changes below it missed the clock by 25 ps on the first group,
from ``data_rd_rsp_valid_i`` through the tag decode and the release of a
read's line lock into the lock table's wait masks and the entries'
``discard_q``. A path of the same kind runs from the write responses through
the crypto stage's release of the line lock. Three changes were made to the
RTL:

* the release of a read delivered from the memory port reaches the lock
  table a cycle after the data leaves, while the tracker is still freed at
  once;
* the release of a written line's lock follows its last write response by a
  cycle in the same way;
* the line and MAC line address of a commit tag are looked up when its pad
  request leaves and wait in issue order in a FIFO, so ``pad_rsp_i`` only
  takes the oldest entry on its way into the metadata FIFO.

A lock is held for one more cycle, and no latency or throughput figure of
the tests changed.

================================  =========  ==========  ==========  ==========
revision                          cells      setup       setup       hold
                                             worst (ps)  total (ps)  worst (ps)
================================  =========  ==========  ==========  ==========
before the changes                436,547    -25         -136        +7
after the changes                 435,745    +97         0           +7
================================  =========  ==========  ==========  ==========

The worst path in synthesis now runs from the step launch's register
(``u_ops.act_idx``) into the entries' ``discard_q``. The groups from
``wr_line_i`` through the intake, from the entry state through the request
picks to ``data_rd_req_o``, ``pol_req_o`` and ``ctr_req_o``, and from the
policy pick into ``u_crypto.pad_q`` have not been changed. A register stage
after the read request pick would add a cycle to the first read beat, which
is at its 14-cycle limit in XTS regions, so that group needs its request
vectors registered in the entries instead.

``make pnr-ang_tracker`` was run again on these changes. After the clock
tree, its setup repair started from -619 ps at the slow corner with 2,847
failing endpoints and ended at -216 ps, with 301 failing endpoints and
-20.4 ns in total. The worst paths run from the entry state through the read
request pick to ``data_rd_req_o``, and from the read pick's held index
(``u_ops.u_rd_pick.stuck_idx_q``) into the step launch's choice
(``u_ops.pick_kind_q``). Global routing had not finished when these figures
were taken.

The RTL was then changed on the paths of that run:

* the policy, line read, MAC-line and counter requests of every tracker are
  registered, loaded from the tracker's next state as it stands before its
  own launch. A launch that ends them (a delivery, merge, commit or failure)
  clears them behind the register. The request picks over the 112 trackers
  start from flops, and the first read beat takes no extra cycle;
* the tweak request of a write reads the write's own flags rather than its
  next step, which takes the pickers' held indices off the path of about 60
  levels from the policy pick into ``u_crypto.pad_q``;
* a line lock released by a step launch reaches the lock table a cycle late,
  as one released by a read delivered from the port already did, which takes
  the launch's index off the lock table's wait masks and the entries'
  ``discard_q``;
* the pickers hold a waiting request as one bit for each tracker, so no
  tracker compares a held index with its own.

The intake and the crypto stage were changed at the same time:

* write lines enter through a two-entry acceptance register ahead of the
  intake arbiter, so ``wr_line_ready_o`` comes from a register, and reads
  that the arbiter does not take wait in a two-entry pass-through buffer,
  so ``rd_line_ready_o`` does too, without adding read latency;
* the page compare against a held initialization uses a registered copy of
  the held page, and the claim's index, line and epoch are one-hot selects;
* the free lists prepare their next head for both outcomes, so an
  allocation only selects between them;
* tweaks and pads pass through a register slice ahead of the pad register,
  now ``u_crypto.u_tag.pad_q``, and a pad request leaves a cycle later.

The last row of the table below is the merged RTL with both sets of changes.

Each change was timed by ``make synth-unit UNIT=ang_tracker
FILES=rtl/tracker/tracker.f``. The worst path of these runs moves between
changes that do not touch it, because the buffering of the widest fanouts
differs from run to run.

============================  ================  ============================================================
revision                      setup worst (ps)  worst path
============================  ================  ============================================================
before the changes            +151              ``data_rd_rsp_valid_i`` to ``lane_issue_valid_o``
registered requests           +31               ``u_ops.u_launch.act_idx`` to the entries' ``ctr_request_q``
tweak request from the flags  +61               ``data_rd_rsp_valid_i`` to ``lane_issue_valid_o``
launch off the requests       +42               ``data_rd_rsp_valid_i`` to an entry's ``check_busy``
lock release of a launch      -63               ``data_rd_rsp_valid_i`` to ``lane_issue_valid_o``
held requests as one bit      +76               ``data_rd_rsp_valid_i`` to ``lane_issue_valid_o``
commit queue claim            +92               ``data_rd_rsp_valid_i`` to ``lane_issue_valid_o``
============================  ================  ============================================================

The groups of the placement run compare as follows. Each figure is the worst
path into the group's endpoints, read from the netlists of the first and the
last of these runs by a timing query of the same corner.

=====================================================  ===========  ==========
group (endpoints)                                      before (ps)  after (ps)
=====================================================  ===========  ==========
entry state through the read pick (``data_rd_req_o``)  +188         +272
policy pick (``pol_req_o``)                            +184         +329
counter pick (``ctr_req_o``)                           +294         +322
tweak and pad requests (``u_crypto.pad_q``)            +354         +388
step choice (``pick_kind_q``)                          +435         +359
into the step launch index (``act_idx``)               +661         +603
=====================================================  ===========  ==========

The worst path left runs from ``data_rd_rsp_valid_i`` to
``lane_issue_valid_o``. It passes only a few gates between the external
delays of both ports, but shares the valid's fanout to every tracker. The
step choice still starts from the entry state and runs through the next step
of every tracker and the round-robin choice, and it lost 76 ps in synthesis.

A register on either side of that path would take it off the ports, but it
would add a cycle to the first beat of every XTS read, which ``make
test-top-perf`` measures at its limits of 14 cycles (AES-128) and 18 cycles
(AES-256) over memory latency. The path also selects the returning tracker's
drop and lane flags by the response tag. Those could be registered only if
the memory port showed the tag of its next read response a cycle ahead,
which it does not.

``make pnr-ang_tracker`` was run on these changes. After the clock tree, its
worst setup slack at the slow corner was -90 ps over 68 endpoints, from the
entry state (``flags_q``) through the read request pick to
``data_rd_req_o``. A second group, at -27 ps, ran from ``walk_req_i`` into
the write buffer macro (``u_ops.u_lanes.u_buffer``). After global routing and
its repair the worst slack was -109 ps over 73 endpoints, at
``lane_issue_valid_o``. The detailed route then ended after its fourth round
with 5,203 violations left and nets unrouted, so the run failed
(1,837 s). Most violations were spacing faults on M4 along the die edges
and beside macros that the automatic placement had put against the core
edge, which lay 1 um inside the port pins. A second run of the same RTL at
35 % utilization (a die of 480 um) left 2,966 violations, again on M4 along
the edges, and its slack after global routing was -94 ps over 69 endpoints,
at ``data_rd_req_o``. The unit's layout settings now keep a ring of 15 um
between the core and the pins, at the utilization of the first run.

Two changes were made for that run:

* line reads leave ``data_rd_req_o`` from a register, loaded from the pick
  over the registered request vectors. A loaded read is shown only while its
  tracker still asks for it, because the tracker may fail or end in the cycle
  of the load. A new read still leaves from the holding register in the
  cycle its tracker starts, while the register is empty. A deferred or
  retried read leaves one cycle later than before;
* the walk port carries table line reads only, so the intake fixes the
  operation, data and strobes of ``walk_req_i``. The walk's operation and
  data no longer reach the source arbiter and the write buffer, but its page
  compare against the held initialization still reaches both.

No latency or throughput figure of the tests changed: the first read beat is
14 and 18 cycles over memory latency (``make test-top-perf``) and 7 cycles in
counter mode with hits (``make test-top-counter-perf``).

Both were timed by ``make synth-unit UNIT=ang_tracker
FILES=rtl/tracker/tracker.f``.

=========================================  =========  ================  ==========================================================
revision                                   cells      setup worst (ps)  worst path
=========================================  =========  ================  ==========================================================
before these changes                       437,142    +92               ``data_rd_rsp_valid_i`` to ``lane_issue_valid_o``
read request register                      not noted  +164              ``data_rd_rsp_valid_i`` to ``lane_issue_valid_o``
read request register and the walk port    437,404    +171              ``data_rd_rsp_valid_i`` to ``lane_issue_valid_o``
=========================================  =========  ================  ==========================================================

Hold slack was +7 ps and the total negative setup slack 0 ps in all three runs.

The path from ``data_rd_rsp_valid_i`` to ``lane_issue_valid_o`` has not been
changed. Its decision needs the returning tracker's drop, lane and key
fields, which are selected by the response tag, and the memory port shows
the tag only with the data. A register on that path adds a cycle to the first
beat of every XTS read, which is at its limit. The cycle could be taken back
only by sending a new read's memory request at its ``rd_line`` handshake,
before the tracker starts, which has not been done. With about 200 ps lost in
layout on this unit, that path is expected to fail the slow corner after
routing.

``make pnr-ang_tracker`` was run on these changes (revision ``edadf5e``,
as the first unit of one ``make pnr`` run), with the core 15 um inside the
pins. Synthesis gave 437,404 cells. After the clock tree the worst setup
slack at the slow corner was -174 ps over 176 endpoints, and after global
routing and its repair -148 ps over 103 endpoints, both at
``lane_issue_valid_o``. Hold was met after that repair. The detailed route
left 2,465 violations after its fourth round (1,985 of them on M4, now in
clusters inside the core beside the macros, no longer along the die
edges), and extraction stopped on 375 shorts, so no timing after extraction
was reported and the run failed after about 65 minutes on four threads. The
tracker therefore fails two sign-off checks of this flow: the router's DRC
and the setup slack of the path from ``data_rd_rsp_valid_i`` to
``lane_issue_valid_o``, which the RTL changes of three rounds have not
brought within the budget of its two ports. Its equivalence was not checked, because
there is no routed netlist without faults.

The macros were then placed by a script. ``make pnr-ang_tracker`` was run on
the RTL of revision ``1e06bf0``, before the memory port registered its
responses and with 30 % on every unit port, with the script's first version, in which each memory stood
in one stack centred vertically and the stacks followed the names of the
memories, so that the write buffer stood back to back with the line park.
Synthesis again gave 437,404 cells. The worst setup slack at the slow corner
was -336.7 ps after detailed placement, from ``mac_rsp_i`` into an entry's
``ctr_request_q``. After the clock tree and its repairs it was -44.1 ps
(-1,372 ps in total), at ``ctr_req_o``, and hold was met by 10.0 ps.
Global routing then stopped with congestion, with 24,138 tracks over
capacity on 16,589 gcell edges, and 19,327 of the 26,195 units of
congestion in its final report lay on M6. The router found 8,618
nets across the right edge of the pair of the write buffer and the line
park, with 7,739 tracks to carry them. The run failed after 97 minutes on
three threads, on a machine shared with other jobs, and did not reach the
detailed route. The script was then changed to split every stack into a
lower and an upper half around a corridor, with the line park and the write
buffer facing one channel. A global route of each placed design alone,
outside the make target, left congestion with the first version and none
with the split stacks, whose worst setup slack after detailed placement was
worse (-458.4 ps against -336.7 ps). The macros were then placed in rows,
as described in Macro placement of ang_tracker.

``make pnr-ang_tracker`` was run with the macro rows on the RTL of revision
``fb6bafa``, with the unit boundary budgets, on two threads. Synthesis gave
443,405 cells. The worst setup slack at the slow corner was -539.5 ps after
detailed placement and -512.3 ps after the clock tree and its repairs.
Global routing finished without congestion, with 6,077 gcell edges over the
derated capacity by 6,341 tracks, all of them with free tracks. The detailed
route took 13.5 minutes and left 43 violations, all at the pin edges of nine
register file tiles, where wires came within spacing of the power bars of
the macro or shorted to them. Extraction then stopped on 13 nets that touched
others, and the run failed after about 75 minutes. A run of the split stacks beside
it on the same RTL needed 2.7 times the extra tracks in its global route
(15,576 gcell edges over by 16,816 tracks), and after the repairs that follow
global routing its worst setup slack was -539.0 ps, against -516.0 ps for
the rows. It was stopped in the detailed route, because the two routes
together would have run the machine out of memory.

Routing the 27 nets of that report again from scratch, with another seed,
cleared every violation in a trial on the routed design. The unit's layout
settings therefore name a hook after the detailed route: the nets named in
the violation report lose their wires and are routed again, for up to three
rounds. The flow was resumed from the detailed route of the failed run,
with its placed and globally routed design, and the report and summary
steps of the target were run after it. The first round left 26 violations
and the second none. The resumed steps took about 24 minutes.

======================  ==========
check                   result
======================  ==========
cells after layout      644,007
area (um²)              97,416
nets not routed         0
router DRC violations   0
antenna violations      0
setup WC (ps)           -449.0
hold WC (ps)            +1.5
setup BC (ps)           -156.2
hold BC (ps)            +0.5
======================  ==========

The tracker fails only the setup checks. At the slow corner, 5,464 endpoints
fail with -635 ns in total. The worst paths run from the entries'
``ctr_request_q`` through the counter request pick to ``ctr_req_o``
(-449.0 ps), from ``cfg_i`` through the intake to ``wr_beat_ready_o``
(-433.8 ps), and from ``mac_rsp_i`` and ``pad_rsp_i`` into the entries'
``ctr_request_q`` (-341.1 ps). At the fast corner the failing paths cross
the unit from port to port: ``cfg_i`` to ``wr_beat_ready_o`` (-156.2 ps)
and ``sweep_req_ready_o`` (-145.7 ps), and ``lane_result_i`` to ``prot_r_o``
(-151.0 ps). ``cfg_i`` has the ordinary budget of 50 %, and the readies of
the intake have the 32 % of their split, so a path between them has 18 % of
the period less the uncertainty. The router times the ports against one
latency of the virtual clock at both corners, and it warns that the ports
then read worse than they are.

Timing of ang_tracker before layout
-----------------------------------

``make synth-unit UNIT=ang_tracker FILES=rtl/tracker/tracker.f`` on the RTL
of ``7df6522`` missed by -17.7 ps (-18 ps in total) on one path, from the
step launch's index (``u_ops.u_launch.act_idx``) through its compare with
the owner of the AES-128 turn, the launch check and the keystream launch
into the key select of ``lane_issue_o``. The index drove the launch decode
of every entry and every wide select of the launching entry's fields, and
its first gate alone took about 600 ps. The same index started the next
worst paths, into the entries' request registers (+7 ps) and the keystream
pick (+19 ps). Three changes were made to the RTL:

* the step launch keeps its pick one-hot beside the index, and registers
  the compares of the pick with the owners of the AES-128 turn, the queue
  claim and the plain turn, taken from the next values of both sides
  (assertions ``ops_launch_select`` and ``ops_launch_*_owner``). The entries
  take their launch from the one-hot pick, and the launching entry's slot,
  key, line and expected MAC are read through it by an and-or select
  (``ang_tracker_select``). A keystream that can issue selects its key on
  the lane issue before the step's launch is known, because a step launch
  goes first on the lanes;
* counter operations leave ``ctr_req_o`` from a register loaded by the
  counter pick, and their fields are read from the tracker that the register
  names, through its one-hot index. The rule is that of the line reads
  (Unit interfaces, ang_tracker), and an operation leaves one cycle after
  its request at the earliest;
* the sweep store's pick and the crypto stage's pick of waiting lines use the
  tracker's two-level arbiter. The common arbiter tested its new pointer for
  zero behind the accept, which in the sweep store is the memory port's
  ready, and its carry chain ran over the 256 waiting lines.

The runs compare as follows. The second row has the first change alone, and
its sweep store path, whose RTL had not changed, lost 209 ps to a different
buffering of the ready's fanout.

==============================  =======  ==========  ==========  ==========  ============================================================
RTL                             cells    setup       setup       hold        worst path
                                         worst (ps)  total (ps)  worst (ps)
==============================  =======  ==========  ==========  ==========  ============================================================
``7df6522``                     460,428  -17.7       -18         +6.7        ``u_ops.u_launch.act_idx`` to ``lane_issue_o``
launch pick                     466,720  -111.6      -728        +6.7        ``reenc_wr_req_ready_i`` to the sweep store's pick pointer
launch, counter and sweep pick  466,221  +89.8       0           +6.7        ``cmd_req_i`` through the intake to an entry's
                                                                             ``ctr_request_q``
all three changes               465,346  +119.4      0           +6.7        ``pad_rsp_i`` to the entries' ``ctr_request_q`` and
                                                                             ``rd_request_q``
==============================  =======  ==========  ==========  ==========  ============================================================

Recovery (+1,609.6 ps) and removal (+24.8 ps) did not change. After the
three changes no path from the step launch's index is left below +300 ps.
The groups below +250 ps, timed on that netlist by a query of the same
corner that is not part of the project, are these:

=====================================================================  ===========  =========
group (start to end)                                                   slack (ps)   endpoints
=====================================================================  ===========  =========
``pad_rsp_i`` to the entries' ``ctr_request_q`` and ``rd_request_q``   +119         223
``u_intake.hold_q`` to ``data_rd_req_o``                               +137         25
``pad_rsp_i`` to the entries' ``flags_q`` and ``pol_request_q``        +150         1,637
``rd_line_i`` to ``cmd_req_ready_o`` and ``wr_beat_ready_o``           +153         2
``reenc_wr_req_ready_i`` to the sweep store's ``due_q`` and pointer    +162         17
``pad_rsp_i`` to ``u_ops.retry_pending_q`` and ``retry_pass_o``        +171         5
``u_intake.hold_q`` to ``data_rd_req_valid_o``                         +172         1
``mac_rsp_i`` to the lock table (``u_lock.readers_q``, ``valid_q``)    +179         716
``u_intake.hold_q`` to ``pol_req_o``                                   +205         32
``lane_result_i`` to ``prot_r_o``                                      +207         512
``u_crypto.u_commit.read_ptr_q`` to ``data_wr_req_valid_o``            +218         1
``u_border.u_free.release_valid_q`` to ``u_border.u_free.head_idx_q``  +224         1
``meta_rd_rsp_i`` to the entries' ``mac_expected_q``                   +224         3,660
``mac_rsp_i`` to an entry's ``rd_request_q``                           +227         1
``cmd_req_i`` to ``sweep_req_ready_o``                                 +236         1
``launch_ends_q`` of an entry to ``pol_req_o``                         +243         4
=====================================================================  ===========  =========

Fourteen more groups lie between +250 and +300 ps, among them the links of
the B list (``u_border.link_id_q``, from +250 ps), ``mac_rsp_i`` into the
entries' ``flags_q`` (+261 ps), the rest of the sweep store's registers
behind ``reenc_wr_req_ready_i`` (+262 ps), and ``rd_line_i`` and
``cmd_req_i`` through the intake into the beat flags and the write buffer
macros (from +280 ps).

The paths from the response ports into the entries run through each entry's
next state into its registered requests, which keep the request picks
starting from flops. ``pad_rsp_i`` selects the expected MAC of the checked
line by its tag and compares it with the returned block on the way. The
paths from ``u_intake.hold_q`` and from ``rd_line_i`` and ``cmd_req_i`` run
through the intake's arbiter and its page and lock checks, and ``mac_rsp_i``
passes the counter stage's tag check before the lock table and the entries.
None of these was changed. Layout has cost this unit 300 to 450 ps, so the
groups above are expected to miss at the slow corner after routing.
``make pnr-ang_tracker`` was not run on this RTL.

``make boundary-ang_tracker`` on the same RTL finds no miss, listed or
unlisted. The least slack on each side of the tracker's splits is:

==============  =========  ==========  ===================================================================
split           side       slack (ps)  worst path
==============  =========  ==========  ===================================================================
read beat       input      +349        ``data_rd_rsp_valid_i`` to the entries' ``rd_request_q``
read beat       output     +308        ``data_rd_rsp_valid_i`` to ``lane_issue_valid_o``
read data       output     +327        ``u_ops.u_lanes.payload_source_q`` to ``lane_payload_o``
last round      input      +543        ``lane_result_i`` to the write buffer macros
last round      output     +207        ``lane_result_i`` to ``prot_r_o``
intake          input      +181        ``rd_line_i`` to the entries' ``rd_request_q``
intake          output     +153        ``rd_line_i`` to ``cmd_req_ready_o``
write rsp       input      +620        ``reenc_wr_rsp_valid_i`` to ``u_ops.retry_pending_q``
write rsp       output     +274        ``reenc_wr_rsp_valid_i`` to ``meta_wr_rsp_ready_o``
pad             output     +558        ``u_crypto.u_tag.pad_q`` to ``pad_req_o``
pad             input      +267        ``pad_req_ready_i`` to ``u_crypto.u_tag.pad_used_q``
memory req      output     +172        ``u_intake.hold_q`` to ``data_rd_req_valid_o``
memory req      input      +162        ``reenc_wr_req_ready_i`` to the sweep store's ``due_q``
config          input      +394        ``cfg_i`` to ``u_ops.u_requests.ml_line_q``
policy          output     +205        ``u_intake.hold_q`` to ``pol_req_o``
==============  =========  ==========  ===================================================================

The sweep store's pick pointer, which missed by -74 ps on the RTL of
``965b135``, now has +189 ps behind ``reenc_wr_req_ready_i``. On the RTL of
``7df6522``, the boundary check timed on the netlist of ``make synth-unit``,
which synthesis builds from the same files, gave +97 ps there and missed
only on the output side of the read beat (-18 ps).

No latency or throughput figure with a target changed (``make
test-top-perf``, ``make test-top-perf-minimal``, ``make
test-top-counter-perf``, ``make test-top-write-once-perf`` and ``-minimal``,
``make test-top-plain-stream-walk-minimal``). On the RTL of ``18fea41``,
which holds the three changes, a whole-page sweep took 982 cycles on an
idle page and 1,082 under traffic (``make test-top-sweep-time``), against
971 and 1,073 on the RTL of ``7df6522``. Each of its lines waits for
counter operations, which now leave a cycle later. The counter pick's
register also moved the worst alignment of the AES-128 turn against
the counter-mode bursts of ``test-top-lane-turn`` between the write delays
that the test tried, so that its worst first beat fell from 25 to 24 cycles
over memory latency. The test now starts its writes every 5 cycles (196
rounds) and reaches 25 again.

Port paths of ang_tracker
-------------------------

The layout of the tracker on the RTL and constraints of ``a1bad21``, with
the release of ``rst_ni`` timed and each corner timed alone, routed every net
with no DRC or antenna violation and met every reset check, but missed setup
by -395.5 ps at ``WC`` and -156.8 ps at ``BC``. Its worst paths at ``WC`` were
port paths of listed splits, each 440 to 690 ps worse than in synthesis:

=====================================================================  ==========
path                                                                   slack (ps)
=====================================================================  ==========
``u_ops.u_lanes.payload_source_q`` to ``lane_payload_o`` (read data)   -395.5
commit queue read pointer to ``data_wr_req_valid_o`` (memory request)  -387.6
``lane_result_i`` to ``prot_r_o`` (last round)                         -366.8
``pad_rsp_i`` to the entries' request registers                        -266
=====================================================================  ==========

The RTL and the layout scripts were then changed so that these paths stay
short on the die:

* the lane payload is one and-or level over the write buffer, the line park
  and a payload register that takes the port data or the keystream input;
* every line of the commit queue keeps a copy of its lock's stored flag, and
  the write valid reads the copy at the queue's read pointer instead of the
  lock table through the head's lock;
* every entry compares a check pad with its own expected MAC and reports its
  own retry pass, so the pad is sent to the entries once and no 112-way
  select of expected MACs is left;
* the reorder buffer takes the lane result apart from the slot data held in
  the unit and chooses between them last;
* the ports of the read data and the last round sit on the top edge above
  the alternating tiles of the write buffer and the line park (Pin placement
  of ang_tracker).

No cycle was added to any path. ``make test-top-perf`` still gives a first
beat of 14 and 18 cycles over memory latency, ``make test-top-perf-minimal``
14, ``make test-top-counter-perf`` 8 with hits, and ``make
test-top-lane-turn`` 25 cycles at most.

``make synth-unit UNIT=ang_tracker FILES=rtl/tracker/tracker.f`` meets setup
by +162.5 ps with 469,713 cells on the RTL of ``e3af638``, against +133.1 ps
with 467,104 cells on that of ``be6dcf8`` in a run of the same day (hold
+6.7 ps, total negative slack 0 in both). The worst path of both runs is
``reenc_wr_req_ready_i`` into the sweep store's ``due_q``, which these changes
do not touch.

After global placement, timed by the report of ``make place-<unit>`` at each
corner alone, the paths compare as follows (slack in ps). The first columns
are the flow run up to global placement on the RTL and scripts of
``be6dcf8``, the others the global placement of ``make pnr-ang_tracker`` on
revision ``2ead474``.

=====================================================  =======  =======  =======  =======
path                                                   WC       WC       BC       BC
                                                       before   after    before   after
=====================================================  =======  =======  =======  =======
any path to ``lane_payload_o``                         -340.5   +88.7    -2.5     +306.4
any path to ``data_wr_req_valid_o``                    -131.9   +460.7   +453.9   +742.5
``lane_result_i`` to ``prot_r_o``                      -416.3   -280.7   -83.6    -27.5
``pad_rsp_i`` to the entries' registers                -460.8   -215.1   +273.3   +405.5
``pad_rsp_i`` to any register                          -460.8   -261.3   +273.3   +376.8
worst setup of the unit                                -480.8   -398.4   -83.6    -27.5
total negative setup slack (ns)                        -1,930   -596     -1.5     -0.1
=====================================================  =======  =======  =======  =======

The repairs after placement are not part of these figures, which is why the
unit as a whole is far below zero there. The read data and the memory request
now meet their budgets with room at placement. The last round still runs
from its input pin down to the reorder buffer's select and back up to
``prot_r_o``. Its first gate is that of the slot data, which also drives the
stores across the unit: the reorder buffer's own choice of the lane result
equals the slot data, and synthesis appears to have merged the two. The pads' worst path now ends at the count of
retry passes (``u_ops.retry_pending_q``), through the OR of the 112 passes.

The same run was also timed after global routing (``5_1_grt.odb``), with the
repairs of the clock tree and of the global route in place, each corner alone
with wires estimated from the placement and the port clock given that
corner's earliest and latest arrival of ``clk`` as in the sign-off report.
This was a query by hand, not a make target. Slack is in ps.

=====================================================  =======  =======
path                                                   WC       BC
=====================================================  =======  =======
any path to ``lane_payload_o``                         +57.9    +263.7
any path to ``data_wr_req_valid_o``                    +220.4   +610.9
``lane_result_i`` to ``prot_r_o``                      -104.7   +96.2
``pad_rsp_i`` to any register                          -183.6   +434.8
``rd_line_i`` to the intake's readies                  -267.8   +82.4
worst setup of the unit                                -267.8   +82.4
worst hold of the unit                                 +64.0    +3.0
=====================================================  =======  =======

The clock reaches the registers between 414.9 and 453.6 ps at ``WC`` and
between 259.9 and 292.0 ps at ``BC``. The repair after the clock tree found
68,044 ends that missed hold against the single latency of the layout
(Constraints) and added 104,330 hold buffers, and the repair after global
routing added 39,769 more. The worst path of the unit is now the line intake,
from ``rd_line_i`` through the intake's arbiter to ``walk_req_ready_o``, whose
ports the router placed on opposite edges: ``rd_line_i`` on the bottom and
right edges, ``walk_req_ready_o`` on the right and the other three readies on
the top. The ports of that split were not constrained.

The ports of the line intake now sit on the left edge (Pin placement of
ang_tracker), and the tiles keep the power straps away from their pin edges
(Macro placement of ang_tracker). ``make place-ang_tracker`` on revision
``7d96ef9`` (before both changes) and on ``b56d822`` (after them), on the
same RTL, compare as follows at global placement (slack in ps). The first run
happened to get its intake ports on the left edge from the router as well,
``rd_line_i`` about 75 um below the readies.

=====================================================  =======  =======  =======  =======
path                                                   WC       WC       BC       BC
                                                       before   after    before   after
=====================================================  =======  =======  =======  =======
``rd_line_i`` to ``wr_beat_ready_o``                   -234.9   -245.3   +157.5   +142.6
``rd_line_i`` or ``walk_req_i`` to                     -124.6   -99.2    +203.5   +243.4
``walk_req_ready_o``
``rd_line_i`` to ``cmd_req_ready_o``                   -34.3    -108.4   +275.0   +215.9
``rd_line_i`` to ``sweep_req_ready_o``                 -27.7    -102.5   +278.7   +217.7
any path from ``rd_line_i``                            -333.5   -381.1   +402.5   +390.4
any path from ``pad_rsp_i``                            -282.9   -259.7   +339.7   +388.1
``lane_result_i`` to ``prot_r_o``                      -245.8   -393.9   +35.9    -132.2
any path to ``lane_payload_o``                         +88.6    +60.0    +310.4   +309.1
worst setup of the unit                                -370.9   -429.8   +35.9    -132.2
total negative setup slack (ns)                        -401     -1,105   0        -0.4
=====================================================  =======  =======  =======  =======

Each column is one run, and the placer's timing-driven repair took a
different course in the two (0.2 % less area against 7.6 % more), so the
difference cannot be put down to the pins or the tiles alone. The paths of
the second run show where the time goes. ``rd_line_i`` enters beside its pins and reaches the
arbiter's grant within 30 um, but the grant is placed about 100 um into the
die, among the claim select of 1,905 request bits and the tracker
allocation that it also drives, and ``wr_beat_ready_o`` is built in the
lanes about 140 um from its pin. ``lane_result_i`` first meets a gate about
230 um from its pin near the middle of the die, as in the run of
``2ead474``, and then returns to the top edge, with more than 300 ps of wire
and buffers in all. Pin placement alone therefore does not bring either path
within its share.

Layout of ang_tracker
---------------------

The present layout is that of revision ``a89882e``, made with
``make pnr-ang_tracker PNR_THREADS=4`` after a first call had been stopped
by the machine running out of memory and the flow was resumed at the clock
tree. Its RTL registers the check pad before the entries compare it and
gives the lane result a last select of its own in front of ``prot_r_o``,
and its repairs time each corner in a mode of its own (Constraints). The
repair after the clock tree added 3,267 hold buffers, against 164,996 in the
layout of ``c46a681`` below, which was made again the same day on the
earlier flow and gave the same figures as that of ``13a8fcf``.

=============================  ===========  ===========  ===========
check                          ``WC``       ``BC``       ``WC``,
                                                         ``c46a681``
=============================  ===========  ===========  ===========
setup (ps)                     -151.7       +171.2       -237.9
hold (ps)                      +48.9        +8.2         +69.2
recovery (ps)                  +298.9       +899.4       +56.9
removal (ps)                   +311.5       +179.9       +356.4
latency of ``clk`` (ps)        497.9/580.7  303.4/369.0  504.5/596.7
ends missing setup             170          0            4,076
=============================  ===========  ===========  ===========

Every net is routed with no router DRC or antenna violation, and all 34,168
reset pins are timed. The layout has 530,382 cells after synthesis and
723,126 after layout, with 63 macros on 109,012 um². The ends that miss
setup at ``WC`` fall into these groups (worst slack in ps):

========================================================  ==========  ====
path                                                      slack (ps)  ends
========================================================  ==========  ====
policy pick's round-robin state to ``pol_req_o``          -151.7      26
a tracker's page to ``pol_req_o``                         -147.2      10
lock table's freed entry to ``data_rd_req_o``             -127.6      12
``rd_line_i`` to ``wr_beat_ready_o``                      -118.6      1
``rd_line_i`` to the entries                              -88.8       67
``rd_line_i`` to the other intake readies                 -81.3       3
``u_ops.u_requests.ctr_out_onehot_q`` to ``ctr_req_o``    -51.7       3
``meta_rd_rsp_i`` to the retry count                      -44.2       5
``meta_rd_rsp_i`` to the entries                          -33.0       34
the counter unit's queue to ``mac_req_o``                 -24.7       5
========================================================  ==========  ====

The list was taken from the routed layout with a query by hand that times it
as ``syn/pnr/report.tcl`` does, not by a make target. The paths from
``pad_rsp_i`` and from ``lane_result_i`` to ``prot_r_o``, the worst of the
earlier layout, no longer miss.

The earlier layout was made by ``make pnr-ang_tracker PNR_THREADS=4`` on the
RTL of revision ``13a8fcf``, with the fully associative line-lock table, in
one call from synthesis to the summary.
Synthesis gave 529,141 cells. The detailed route ended with no violation,
the hold repair on the routed wires found 16 ends below zero and added
1,619 hold buffers, and the nets it changed were routed again with no
violation left. The run took 3,715 s of wall time on a machine shared with
a CI run and an equivalence check, 581 s of it in the routing step.

=============================  ===========  ===========
check                          ``WC``       ``BC``
=============================  ===========  ===========
setup (ps)                     -237.9       +77.1
hold (ps)                      +69.2        +7.3
recovery (ps)                  +56.9        +747.6
removal (ps)                   +356.4       +212.0
latency of ``clk`` (ps)        504.5/596.7  305.3/370.6
=============================  ===========  ===========

Every net is routed, with no router DRC and no antenna violation, and the
GDS is written. The layout has 837,986 standard cells after layout and 63
macros on 118,903 um² of cells and macros. All 34,422 reset pins that
``rst_ni`` reaches are timed, and the tracker has no release path through
logic. Hold is met at both corners, and the tracker fails only setup at
``WC``. The report gives the three worst setup paths at ``WC`` of the paths
into registers and of those to output ports:

================================================================  ==========
path                                                              slack (ps)
================================================================  ==========
``pad_rsp_i`` to ``u_ops.retry_pending_q``                        -237.9
``pad_rsp_i`` to ``u_ops.retry_pending_q``                        -237.9
``pad_rsp_i`` to ``u_ops.retry_pass_o``                           -237.3
``lane_result_i`` to ``prot_r_o``                                 -157.7
``lane_result_i`` to ``prot_r_o``                                 -144.0
``lane_result_i`` to ``prot_r_o``                                 -138.6
================================================================  ==========

Both are port paths whose shares leave too little for the wires across the
die, so closing them needs changes to the RTL: a register behind
``pad_rsp_i`` before the retry decision of the check stage, and the select
of the lane result for ``prot_r_o`` placed beside the top edge.

The same call on the tracker RTL of ``0105e1d``, before the lock table
change, gave setup -272.6 ps at ``WC`` and +50.9 ps at ``BC``, hold +71.2
and +5.7 ps, 773,526 cells after layout and 32,244 reset pins, in 2,709 s.
Its worst paths ran from ``rd_line_i`` into the entries' request registers,
which the registered requests of the lock table change shortened.
Two earlier calls on the RTL of ``0105e1d`` ended with hold at ``BC`` of -4.6 and
-4.7 ps on the same ends and with the same setup figures. In the first the
repair on the routed wires kept none of its changes, and the second timed
that repair on estimated wires. They took 1,285 s and 1,377 s on a quieter
machine. The earlier
layout of the tracker, on the RTL of ``7d96ef9`` and revision ``051fbaa``,
came from a flow resumed by hand at the detailed route, after the V4 strip
behind the tiles' pin edges had been added to a globally routed design. It
missed hold at ``BC`` by -8.4 ps into the same tiles, from the lane slot
data. The V4 strip is now part of the macro placement, and the detailed
route of this call ended without the rounds of routing faulty nets again.

Equivalence
-----------

The routed netlist of each unit is proved equal to its RTL by the
equivalence checker. The reference is read from the same file list,
defines and parameters as synthesis, and the macros are compared at their
pins. The proof is sequential and one way: from any power-up state, the
routed netlist shows at its ports what the RTL shows from some power-up
state, cycle for cycle on ``clk_i``. Registers are matched freely, not one
to one, because synthesis removes registers that hold constants (a one-to-one
proof of ``ang_err`` ended without an answer for that reason). An unknown
value in the RTL must be matched for every value it can take. With one clock
in every unit, no clock crossing is involved. The checker rechecks each
certificate before it reports a pass, and only exit status 0 counts as one.

The exit status and wall time of the proof of every present layout are in
Layouts of every unit but the tracker. The proof of ``ang_tree`` passed in
1,218 s on four threads, within its budget of 3,600 s. An earlier run, on
revision ``edadf5e``, had no answer after 1,620 s, when it was stopped.

The tracker is proved in two steps. ``make eq-synth-ang_tracker`` proves
the synthesized netlist of the layout run against the RTL, with the stages
of synthesis as hints and with ``rst_ni`` held low for two cycles, so that
the proof starts where the block leaves reset. ``make eq-layout-ang_tracker``
proves the routed netlist against that synthesized netlist register by
register, from any state. Layout keeps every flip-flop and macro of the
synthesized netlist under its own name and only adds buffers and resizes
cells, so each flip-flop of one netlist pairs with one of the other, and
this step shows that both compute the same outputs, macro pins and next
state from every state. The two steps together prove the routed netlist
against the RTL from the end of reset. ``make eq-ang_tracker`` runs both and
passes only when each exits with status 0. Each step keeps its exit status,
wall time and peak memory in its own ``result.txt``, and the same targets
work for every unit. The first step has a memory budget of 8 GB and a time
budget of 7,200 s, and its hints keep ten of the 27 stages that synthesis
writes.

The runs below are on revision ``c46a681``, on four threads, with the
synthesized netlist of 529,141 cells and 100,659 flip-flops and the routed
netlist of the baseline layout (837,986 cells after layout, 63 macros).
Memory is the peak that the checker reported.

==============================  ======  =========  ======  ===============
target                          exit    wall time  memory  result
                                status  (s)        (MB)
==============================  ======  =========  ======  ===============
``eq-synth-ang_tracker``        2       917        7,631   no answer
``eq-layout-ang_tracker``       0       36         3,123   pass
``eq-ang_tracker``, step 1      2       1,045      7,649   no answer
``eq-ang_tracker``, step 2      0       37         3,148   pass
``eq-ang_tracker``              1                              fail
==============================  ======  =========  ======  ===============

The layout step pairs all 100,659 flip-flops and compares 5,949 output bits
and 9,128 pins of the 63 macros. The jobs of the other units are unchanged.
On revision ``c46a681``, ``make pnr-ang_reenc PNR_THREADS=2`` (2,669 cells)
and ``make pnr-ang_err PNR_THREADS=2`` (6,146 cells) passed, and
``make eq-ang_reenc`` and ``make eq-ang_err`` then passed in 1 s and 2 s.
``make eq-synth-<unit>`` and ``make eq-layout-<unit>`` passed on both units
as well, and the layout step of ``ang_reenc`` found a gate of the routed
netlist that had been changed on purpose (exit status 1).

The routed netlist of the tracker is therefore not proved equal to its RTL,
because the first step has no pass. It ended when the memory budget ran
out. Earlier runs of that step with other hints and options, listed below,
were stopped or ended without an answer as well. A run that was stopped has
no exit status. Its memory is the largest sample of the checker's processes
taken together, or for the first two runs the peak of the largest process.

================================  =========  ======  =======================
hints and options                 wall time  memory  end
                                  (s)        (MB)
================================  =========  ======  =======================
all 27 stages, time budget of     970        6,527   stopped, hints dropped
2,400 s                                              at about 690 s
all 27 stages                     1,076      6,539   stopped, hints dropped
                                                     at about 630 s
all 27 stages, memory budget      343        7,589   stopped, hints dropped
of 12 GB                                             at about 120 s
ten stages and the stage before   753        7,341   stopped, hints dropped
the first kept one                                   at about 630 s
nine stages, without the stage    455        6,236   stopped, hints held at
as read                                              the retry count
the same, an unknown value of     330        6,465   stopped, as above
the RTL may take any value
the same, both netlists from the  151        5,507   stopped, as above
end of reset, registers without
reset paired at power-up
ten stages, as the target         194        6,765   stopped, first link
                                                     refuted
the same, an unknown value of     767        6,508   stopped, hints dropped
the RTL may take any value                           at about 510 s
ten stages and three more as      967        7,633   exit 2, memory budget
guides                                               spent
================================  =========  ======  =======================

Where all stages are given, the hints pass their share of the memory budget
before they are used, and the search goes on without them, as it did in the
earlier runs on the routed netlist below. With the ten stages of the target
they are read in 77 s, and the checker then fails to link the RTL to the
stage as read at ``prot_r_o``, whose ``last`` and ``beats`` fields the
reorder buffer reads from 96-entry arrays at ``out_idx_q``, a 7-bit index.
Synthesis warns of 43 reads in the tracker that can pass the end of an
array, and the proof requires the netlist to match every value that such a
read can give. The netlist matches them only if the index stays in range in
every state that the block can reach, an invariant that the checker would
have to find by itself. The same holds for ``check_retry[result_idx]``
(112 entries) in the retry count of ``ang_tracker_ops``, where the hints
stayed when the stage as read was left out. RTL in which no read passes the
end (arrays of 2^n entries, or an index that cannot leave the range) would
remove this obstacle. The runs that let an unknown value take any value
that serves had no answer either, so these reads are not the only cause,
and that rule was not kept, because it proves less.

Earlier runs checked the routed netlist against the RTL in one step.
``make eq-ang_tracker`` on the layout of Layout of ang_tracker (RTL of
``13a8fcf``), with a budget of 14,400 s and the reset named, had no answer
after 12,006 s of wall time, when it was stopped at the end of the working
time (exit status 2). On the layout of the RTL of ``0105e1d`` the same check
had no answer after 6,152 s from any power-up state, and with the reset
named it was stopped after 7,029 s when the machine ran out of memory beside
the other proof. An earlier run on the layout of revision ``051fbaa`` had
no answer within a budget of 3,600 s.

Not run
-------

The units in Layouts of every unit but the tracker were laid out before
the hold repair on the routed wires and were not laid out again. With its
margin of 5 ps it adds nothing where hold is met by 5 ps or more on the
routed wires, which the sign-off report found for every one of them
(``ang_tree`` has the least, +5.5 ps at ``BC``), but only ``ang_reenc`` was
laid out again to check it. ``make pnr-ang_reenc PNR_THREADS=2`` found no
end to repair and passed with 2,669 cells as before, and hold of +76.8 ps
at ``WC`` and +10.5 ps at ``BC``. The default top is timed with the reset as an ideal net only
(Reset release), and no layout times the wiring of ``rst_ni`` from the pin
of the block to the units, or the tree of the block, which the port budgets
of Constraints take to deliver the clock within each unit's own spread.

``ang_tree`` and ``ang_mcache`` have been
laid out at a cache size of 8 KiB only, not at the default of 32 KiB, where
the tag rows map to macros as well.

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
