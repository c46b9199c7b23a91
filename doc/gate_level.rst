Gate-level checks
=================

The whole top, ``ang_top``, is synthesized and timed for both shipped builds,
and each netlist is then simulated in two ways. It runs top-level tests of the
testbench in place of the RTL, and it is started from unknown state to show
that every control output is known once reset has been released. Layout runs
unit by unit and is described in Layout.

Synthesis and timing
--------------------

``make synth`` synthesizes the default build (``EnableTree`` 1,
``EnableAes256`` 1) and then the minimal build (both 0), with ``SIdWidth`` 8
and ``McacheKiB`` 32. ``make synth-default`` and ``make synth-minimal`` run one
build. Synthesis reads ``rtl/ang_top.f`` with ``ANG_SYNTHESIS`` and
``ANG_ASAP7_MACROS`` defined, maps against the slow ASAP7 corner with RAM
arrays over 4,096 bits on the platform's register-file and SRAM macros, and
takes its constraints from ``syn/ang.sdc`` (2,353 ps, 425 MHz). Static
timing of the netlist at the same corner then gives the worst setup and hold
slack, the recovery and removal slack at every reset pin, and the setup and
hold slack of the paths on which the release of ``rst_ni`` passes through
logic. It also counts the reset pins that ``rst_ni`` reaches and those that
have a recovery check.

Outputs go to ``$(BUILD_DIR)/synth``: the netlist ``ang_top_<build>.v`` with
its cell statistics, the synthesis and timing logs, the timing report
``ang_top_<build>.timing`` and a short summary ``ang_top_<build>.summary``.
Each step reruns only when its inputs change. The target fails when either
step fails, and the timing step fails when a recovery, removal or release
check misses or a reset pin is left untimed. The builds run one after the
other, so a failed default build leaves the minimal build unsynthesized
(``make synth-minimal`` runs it alone).

Timing before layout has no wires and an ideal clock, so every slack is an
estimate. Hold is repaired after the clock tree in layout, and the reset net
is buffered there. The summary gives slack to tenths of a picosecond, and the
timing report gives it to hundredths.

Netlist simulation
------------------

``make gls`` runs the tests below on the netlist of the minimal build and
then on that of the default build, and prints a summary like ``make test``.
It synthesizes a build first if its netlist is missing or older than the
RTL. ``make gls-minimal`` and ``make gls-default`` run one build, and each
test has its own target. Logs go to ``$(BUILD_DIR)/gls``.

The netlist is simulated with the functional models of the ASAP7 standard
cells, with their timing paths and checks turned off, so it runs with zero
delay. The RAM macros have no models in the kit, so the testbench models of
``dv/macros`` stand in for them, the same models that test the RAM wrappers.
A read of a word that was never written returns an unknown value, as does
any access with an unknown enable or address.

The top of the netlist is renamed ``ang_top_netlist``, and
``dv/gls/ang_top.sv`` wraps it in a module with the ports and parameters of
the RTL top. The top-level testbench then runs unchanged. The wrapper stops
the run when the testbench parameters differ from the synthesized build.

============================  ================================================
test                          what it checks
============================  ================================================
``gls-reset-<build>``         From unknown state, the control outputs while
                              reset is low and for 300 cycles after it
``gls-bypass-smoke-<build>``  Top-level case ``bypass_smoke``, seed 1
``gls-xts-random-<build>``    Top-level case ``xts_random``, seed 1
============================  ================================================

The top-level cases check data against the reference model and keep every
assertion of the testbench, including the rule that every valid, ready and
interrupt output is known from the first cycle after reset. The netlist
itself carries no assertions, because synthesis drops them.

Start from unknown state
~~~~~~~~~~~~~~~~~~~~~~~~

``tb_gls_reset`` starts with every register of the netlist and every RAM
word unknown, and with ``rst_ni`` unknown for 4 cycles. It then holds reset
low for 16 cycles, releases it after a rising edge as the reset synchronizer
outside the block does, and runs 300 more cycles, which covers the 64-cycle
sweep of the key slots. Every valid and ready input, ``apb_psel_i`` and
``apb_penable_i`` stay low, and every other input stays unknown for the whole
run, so no control output may depend on an idle payload.

The following outputs are checked on every falling edge. While reset is low
each must be known and low, as the Reset section of the Angrboda-IME
interface specification requires, and from the first cycle after reset each
must be known.

==========================  ==================================================
port                        outputs
==========================  ==================================================
``s_axi``                   ``awready``, ``wready``, ``bvalid``, ``arready``,
                            ``rvalid``
``m_axi``                   ``awvalid``, ``wvalid``, ``bready``, ``arvalid``,
                            ``rready``
APB and interrupt           ``apb_pready_o``, ``irq_o``
==========================  ==================================================

Synthesis replaces a register bit that can only ever hold one value with a
constant, and where no reset sets that bit it assumes the bit powers up with
that value. Such bits are known in the netlist from the start, so this check
does not cover them. The synthesis log counts them.

Results
-------

The figures below were measured on the RTL of revision ``3db98c8``, with
the fully associative line-lock table of the tracker, by ``make
synth-default SYN_THREADS=3``, ``make synth-minimal SYN_THREADS=3`` and
``make gls JOBS=3``, with the synthesis script that keeps ``rst_ni`` free
of buffers (``tools/README.rst``). The machine ran an equivalence check
beside them. Slack is in ps.

=================================  ============  ===========
``make synth``                     default       minimal
=================================  ============  ===========
cells                              1,264,138     792,769
registers                          176,083       102,061
area (um2)                         211,828.1     120,818.2
setup worst slack                  +287.8        +335.9
hold worst slack                   -0.2          +6.1
recovery worst slack               +1,609.6      +1,609.6
removal worst slack                +24.8         +24.8
release through logic, setup       +699.9        +553.6
release through logic, hold        +101.3        +144.6
reset pins timed                   56,928 of     30,070 of
                                   56,928        30,070
synthesis run time                 331 s         80 s
=================================  ============  ===========

Without that setting synthesis put one ``BUFx8`` between ``rst_ni`` and all
56,928 reset pins of the default top, and the timing step then missed
recovery and the release paths by about 45 ns on that buffer's load, while
the minimal top and every unit netlist kept the net unbuffered. The only
hold violation of the default build, -0.23 ps, runs from the pipeline
register of the MAC-bank tag row of the 32 KiB metadata cache straight into
the write-data pin of its macro, and is left to the hold repair of layout.
The minimal build's worst hold path runs from the first data key register
into the data key RAM of ``ang_aes``. Synthesis also estimates the slack
with wires, the clock tree and port buffers. By that estimate the default
build meets the clock with 80 ps to spare, on a path from the start
register of the tracker's counter stage into the GHASH product register of
``ang_mac``, and the minimal build with 96 ps, from the tracker's MAC queue
into the same register. 1,433 register bits of the default build and 1,908
of the minimal build became constants.

Every test of ``make gls`` passed on these netlists. Run times are
wall-clock times of one test, with up to three tests running side by side.

==============================  ============  ===========
``make gls``                    default       minimal
==============================  ============  ===========
``gls-reset-<build>``           pass, 37 s    pass, 16 s
``gls-bypass-smoke-<build>``    pass, 45 s    pass, 20 s
``gls-xts-random-<build>``      pass, 200 s   pass, 39 s
==============================  ============  ===========

``make gls`` does not compare request counts itself, so the RTL of each
build ran the same case and seed (``make test-top-xts-random
test-top-xts-random-minimal``). Each netlist completed the 480 bursts of
``xts_random`` with the same counts of ``m_axi`` reads and writes by class
as the RTL of its build.

======================  =====================  =====================
``xts_random``, seed 1  AR by class            AW by class
======================  =====================  =====================
default, RTL and gates  81, 925, 160, 0        84, 1,871, 0, 0
minimal, RTL and gates  87, 1,007, 209, 0      72, 892, 333, 0
======================  =====================  =====================

No other top-level case, seed or build (such as the 8 KiB metadata cache)
has been run on a netlist, and no netlist has been simulated with cell or
wire delays.
