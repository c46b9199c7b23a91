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
slack.

Outputs go to ``$(BUILD_DIR)/synth``: the netlist ``ang_top_<build>.v`` with
its cell statistics, the synthesis and timing logs, the timing report
``ang_top_<build>.timing`` and a short summary ``ang_top_<build>.summary``.
Each step reruns only when its inputs change, and the target fails when
either step fails.

Timing before layout has no wires and an ideal clock, so both slacks are
estimates. Hold is repaired after the clock tree in layout. The summary
rounds slack to whole picoseconds, and the timing report gives it to
hundredths.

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

The figures below were measured by ``make synth`` and ``make gls`` on
revision ``6738abe``, whose RTL is that of ``377e1a6``, with the unit port
readies from registers, the tree's request holding registers and the
walk-slot token turn. The machine ran layouts beside them for part of the
time.

======================  ================  ================
``make synth``          default           minimal
======================  ================  ================
cells                   1,169,131         732,883
registers               162,222           94,428
area (um2)              199,044.1         113,043.9
setup worst slack       +252 ps           +172 ps
hold worst slack        -0 ps (rounded)   +5 ps
synthesis run time      442 s             109 s
======================  ================  ================

The worst setup path of the default build runs inside ``ang_tree``, from a
parked operation's wait register into the MSHR line register, and that of
the minimal build inside ``ang_tracker``, from the launch choice into the
commit queue's flight count, which the minimal build's commit of a tag and
its data write in one cycle lengthened. No path from an ``m_axi`` pin leaves
``ang_mem``. The only hold violation of the default build, -0.23 ps, runs
from the pipeline register of the MAC-bank tag row of the 32 KiB metadata
cache straight into the write-data pin of its macro, and is left to the
hold repair of layout. The minimal build's worst hold path runs from the pad
lane's output register into the tracker's tweak macro. Synthesis also
estimates the slack with wires, the clock tree and port buffers. By that
estimate the default build meets the clock with 69 ps to spare, on a path
from the tracker's counter-mode launch into the GHASH product register of
``ang_mac``, and the minimal build with 87 ps, on a path from the intake's
holding register into the line-lock candidate. 1,488 register bits of the
default build and 2,142 of the minimal build became constants.

Every test of ``make gls`` passed. Run times are wall-clock times of one
test, with up to three tests running side by side.

==============================  ============  ===========
``make gls``                    default       minimal
==============================  ============  ===========
``gls-reset-<build>``           pass, 9 s     pass, 6 s
``gls-bypass-smoke-<build>``    pass, 10 s    pass, 8 s
``gls-xts-random-<build>``      pass, 188 s   pass, 65 s
==============================  ============  ===========

Each netlist completed the 480 bursts of ``xts_random`` with the same counts
of ``m_axi`` reads and writes by class as the RTL of its build at the same
seed. No other top-level case, seed or build (such as the 8 KiB metadata
cache) has been run on a netlist, and no netlist has been simulated with
cell or wire delays.
