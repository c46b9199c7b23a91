# layout of one unit at a time: gatesyn writes the netlist, and the stock flow
# takes it from floorplan to finish with laypnr in place of openroad

PNR_DIR = $(abspath $(BUILD_DIR))/pnr
PNR_EXE ?= $(shell command -v $(PNR_BIN))
PNR_THREADS ?= 4
PNR_UNITS := $(patsubst syn/pnr/%/config.mk,%,$(wildcard syn/pnr/*/config.mk))

# file lists and parameters per unit
pnr_files_ang_aes := rtl/aes/aes.f
pnr_files_ang_mac := rtl/mac/mac.f
pnr_files_ang_mem := rtl/mem/mem.f
pnr_files_ang_front := rtl/front/front.f
pnr_files_ang_tracker := rtl/tracker/tracker.f
pnr_files_ang_regs := rtl/common.f -f rtl/regs/regs.f
pnr_files_ang_policy := rtl/common.f -f rtl/policy/policy.f
pnr_files_ang_err := rtl/common.f -f rtl/err/err.f
pnr_files_ang_reenc := rtl/reenc/reenc.f
pnr_files_ang_mcache := rtl/common.f -f rtl/mcache/mcache.f
pnr_files_ang_tree := rtl/common.f -f rtl/tree/tree.f
pnr_params_ang_regs := -GMcacheKiB=8
pnr_params_ang_mcache := -GMcacheKiB=8
pnr_params_ang_tree := -GMcacheKiB=8

# a second argument names another work folder than that of the layout
pnr_work = $(or $(2),$(PNR_DIR)/$(1))
pnr_results = $(call pnr_work,$(1),$(2))/results/asap7/$(1)/base
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  FLOW_HOME=$(FLOW_HOME) \
  DESIGN_CONFIG=$(abspath syn/pnr/$(1)/config.mk) \
  WORK_HOME=$(call pnr_work,$(1),$(2)) \
  OPENROAD_EXE=$(PNR_EXE) \
  SYNTH_NETLIST_FILES=$(call pnr_work,$(1),$(2))/$(1)_synth.v \
  NUM_CORES=$(PNR_THREADS) \
  PRE_FLOORPLAN_TCL=$(abspath tools/pnr_align.tcl)

# the netlist is copied in by the synth step; later steps must not rerun it
pnr_keep_netlist = -o $(call pnr_results,$(1),$(2))/1_2_yosys.v -o $(call pnr_results,$(1),$(2))/1_2_yosys.sdc

.PHONY: pnr $(addprefix pnr-,$(PNR_UNITS))

# every unit is laid out, and the routed netlist of each unit whose layout
# passes is proved equal to its rtl, one unit after another because each run
# takes PNR_THREADS cores. a failed unit does not stop the others, and the
# target fails at the end if any failed.
pnr:
	@failed=; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit && $(MAKE) --no-print-directory eq-$$unit \
	    || failed="$$failed $$unit"; \
	done; \
	for unit in $(PNR_UNITS); do \
	  cat $(PNR_DIR)/$$unit/summary.txt 2>/dev/null || echo "$$unit no layout summary"; \
	  cat $(PNR_DIR)/$$unit/eq/result.txt 2>/dev/null || echo "$$unit no equivalence result"; \
	done; \
	[ -z "$$failed" ] || { echo "pnr failed:$$failed"; exit 1; }

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@test -f syn/pnr/$*/config.mk || { echo "no layout config for $*"; exit 1; }
	@test -n "$(pnr_files_$*)" || { echo "no file list for $*"; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "$(PNR_BIN) not found"; exit 1; }
	@rm -rf $(addprefix $(call pnr_work,$*)/,logs objects reports results stages eq slack.txt summary.txt started)
	@mkdir -p $(call pnr_work,$*)
	@date +%s > $(call pnr_work,$*)/started
	$(call syn_run,$*,$(pnr_files_$*),$(pnr_params_$*) --stages $(call pnr_work,$*)/stages,$(call pnr_work,$*)/$*_synth.v) \
	  > $(call pnr_work,$*)/synth.log 2>&1
	$(call pnr_flow,$*) synth > $(call pnr_work,$*)/flow.log 2>&1 \
	  && $(call pnr_flow,$*) $(call pnr_keep_netlist,$*) finish >> $(call pnr_work,$*)/flow.log 2>&1 \
	  || { tail -n 30 $(call pnr_work,$*)/flow.log; exit 1; }
	PNR_RESULTS=$(call pnr_results,$*) PNR_REPORT=$(call pnr_work,$*)/slack.txt \
	  PNR_REPORT_HOOK=$(abspath tools/pnr_report.tcl) \
	  PNR_WC_LIBS='$(SLOW_LIBS) $(MACRO_LIBS)' PNR_BC_LIBS='$(FAST_LIBS) $(MACRO_LIBS)' \
	  $(PNR_EXE) -no_init -exit syn/pnr/report.tcl > $(call pnr_work,$*)/timing.log 2>&1
	python3 syn/pnr/summary.py $* $(call pnr_work,$*) $(call pnr_work,$*)/logs/asap7/$*/base \
	  $(call pnr_results,$*)

# the flow up to global placement, and the port paths there at each corner,
# to try a change in a few minutes before a whole layout
PLACE_DIR = $(abspath $(BUILD_DIR))/place
place_work = $(PLACE_DIR)/$(1)

.PHONY: $(addprefix place-,$(PNR_UNITS))

$(addprefix place-,$(PNR_UNITS)): place-%:
	@test -n "$(pnr_files_$*)" || { echo "no file list for $*"; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "$(PNR_BIN) not found"; exit 1; }
	@rm -rf $(addprefix $(call place_work,$*)/,logs objects reports results place_WC.txt place_BC.txt)
	@mkdir -p $(call place_work,$*)
	$(call syn_run,$*,$(pnr_files_$*),$(pnr_params_$*),$(call place_work,$*)/$*_synth.v) \
	  > $(call place_work,$*)/synth.log 2>&1
	$(call pnr_flow,$*,$(call place_work,$*)) synth > $(call place_work,$*)/flow.log 2>&1 \
	  && $(call pnr_flow,$*,$(call place_work,$*)) $(call pnr_keep_netlist,$*,$(call place_work,$*)) \
	  $(call pnr_results,$*,$(call place_work,$*))/3_3_place_gp.odb >> $(call place_work,$*)/flow.log 2>&1 \
	  || { tail -n 30 $(call place_work,$*)/flow.log; exit 1; }
	PNR_RESULTS=$(call pnr_results,$*,$(call place_work,$*)) PNR_LIBS='$(SLOW_LIBS) $(MACRO_LIBS)' \
	  PNR_RC=$(FLOW_HOME)/platforms/asap7/setRC.tcl PNR_REPORT=$(call place_work,$*)/place_WC.txt \
	  $(PNR_EXE) -no_init -exit syn/pnr/place_report.tcl > $(call place_work,$*)/timing_WC.log 2>&1
	PNR_RESULTS=$(call pnr_results,$*,$(call place_work,$*)) PNR_LIBS='$(FAST_LIBS) $(MACRO_LIBS)' \
	  PNR_RC=$(FLOW_HOME)/platforms/asap7/setRC.tcl PNR_REPORT=$(call place_work,$*)/place_BC.txt \
	  $(PNR_EXE) -no_init -exit syn/pnr/place_report.tcl > $(call place_work,$*)/timing_BC.log 2>&1
	@head -n 12 $(call place_work,$*)/place_WC.txt $(call place_work,$*)/place_BC.txt

include tools/eq.mk
