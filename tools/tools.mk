# simulator, synthesis, layout and equivalence commands; the rest of the
# build names only the variables and functions defined here

SIM_BIN ?= poppy
SYN_BIN ?= gatesyn
PNR_BIN ?= laypnr
EQ_BIN ?= eqcheck

# $(call sim_run,TOP,FILELIST,DPI_LIBRARY,SEED,EXTRA)
# the dpi library is given without its .so suffix, or left empty
sim_run = $(SIM_BIN) sim -f $(2) --top $(1) --seed $(4) $(if $(3),-sv_lib $(3)) $(5)

# $(call sim_random_state,SEED,DUT_MODULE)
sim_random_state = --two-state=random:$(1) --two-state-module $(2)

# $(call sim_define,NAME)
sim_define = -D $(1)
