# simulator, synthesis, layout and equivalence commands; the rest of the
# build names only the variables and functions defined here

SIM_BIN ?= poppy
SYN_BIN ?= gatesyn
PNR_BIN ?= laypnr
EQ_BIN ?= eqcheck

# $(call sim_run,TOP,FILELIST,DPI_LIBRARY,SEED,EXTRA)
# the dpi library is given without its .so suffix, or left empty
# one thread a run, because the threaded mode restarts itself slower, and at
# times stalls, when the machine is loaded by runs side by side. One build
# thread too, because with runs side by side more only add processor time.
# SIM_PIN holds each run to a processor of its own (sim_cpu.py); set it
# empty to let runs move freely.
SIM_THREADS ?= 1
SIM_BUILD_THREADS ?= 1
SIM_PIN ?= python3 tools/sim_cpu.py
sim_run = $(SIM_PIN) $(SIM_BIN) sim --threads $(SIM_THREADS) --build-threads $(SIM_BUILD_THREADS) -f $(2) --top $(1) --seed $(4) $(if $(3),-sv_lib $(3)) $(5)

# ends a run at its first error, a failed assertion included
sim_first_error = --stop-after-errors 1

# $(call sim_random_state,SEED,DUT_MODULE)
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# $(call sim_define,NAME)
sim_define = -D $(1)

# $(call elab_run,TOP,FILELIST,PARAMETERS,OUTPUT_PREFIX)
# refuses latches, combinational loops, undriven and multiply driven nets
elab_run = $(SYN_BIN) lint --top $(1) --rules chip --no-latches --portable --lists $(4)_ -D ANG_SYNTHESIS $(3) -f $(2)

# synthesis against the slow ASAP7 corner; the sequential library goes first
# because the first library sets the time unit
FLOW_HOME ?= /opt/orfs/flow
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
FAST_LIBS := $(subst _SS_,_FF_,$(SLOW_LIBS))
MACRO_NAMES := fakeregfile_64x64 fakeregfile_128x64 fakeram7_64x256 fakeram7_256x256
MACRO_LIBS := $(foreach macro,$(MACRO_NAMES),$(ASAP7_LIB_DIR)/$(macro).lib)
SYN_THREADS ?= 4
SYN_DONT_USE := --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*'

# $(call syn_run,TOP,FILELIST,PARAMETERS,NETLIST[,SDC])
# an sdc of its own may source syn/ang.sdc, so syn is readable to it
# the run record makes an sdc command that fails end the run with an error
# arrays over 4096 bits map to the register-file and SRAM macros, listed last
syn_run = $(SYN_BIN) --run-record $(4).run.json --top $(1) $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) $(SYN_DONT_USE) --sdc $(or $(5),syn/ang.sdc) $(if $(5),--sdc-dir syn) --same-polarity --threads $(SYN_THREADS) -D ANG_SYNTHESIS -D ANG_ASAP7_MACROS $(3) -f $(2) -o $(4) --stat $(4).stat

# $(call sta_run,NETLIST,TOP,REPORT,LIBS[,SCRIPT])
STA_BIN ?= sta
sta_run = STA_NETLIST=$(1) STA_TOP=$(2) STA_SDC=syn/ang.sdc STA_REPORT=$(3) STA_LIBS='$(4)' $(STA_BIN) -no_init -exit $(or $(5),syn/sta.tcl)
