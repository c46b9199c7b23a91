# synthesis and timing of the whole top, and simulation of its netlist

SYNTH_DIR = $(BUILD_DIR)/synth
synth_netlist = $(SYNTH_DIR)/ang_top_$(1).v
SYNTH_SOURCES := $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/*/*.svh) syn/ang.sdc tools/synth_top.sdc

.PHONY: synth $(addprefix synth-,$(BUILDS))

synth: $(addprefix synth-,$(BUILDS))

# builds run one after another, each on SYN_THREADS cores
.NOTPARALLEL: synth

$(SYNTH_DIR)/ang_top_%.v: $(SYNTH_SOURCES)
	@mkdir -p $(SYNTH_DIR)
	@echo "synthesis: ang_top $*"
	@rm -f $@
	@start=$$(date +%s); \
	  $(call syn_run,ang_top,$(TOP_FILES),$(params_$*),$@.tmp,tools/synth_top.sdc) > $(SYNTH_DIR)/ang_top_$*.log 2>&1 \
	    || { tail -n 20 $(SYNTH_DIR)/ang_top_$*.log; exit 1; }; \
	  echo "synthesis_s $$(( $$(date +%s) - start ))" > $(SYNTH_DIR)/ang_top_$*.time
	@mv $@.tmp.stat $@.stat
	@mv $@.tmp $@

$(SYNTH_DIR)/ang_top_%.timing: $(SYNTH_DIR)/ang_top_%.v
	@echo "timing: ang_top $*"
	@rm -f $@
	@$(call sta_run,$<,ang_top,$@.tmp,$(SLOW_LIBS) $(MACRO_LIBS)) > $(SYNTH_DIR)/ang_top_$*.sta.log 2>&1 \
	  || { tail -n 20 $(SYNTH_DIR)/ang_top_$*.sta.log; exit 1; }
	@mv $@.tmp $@

$(SYNTH_DIR)/ang_top_%.summary: $(SYNTH_DIR)/ang_top_%.timing
	@{ sed -n 's/.*\[FLOW-040\] \([0-9]*\) cells, \([0-9]*\) of them registers, area \([0-9.]*\);.*/ang_top $*: \1 cells, \2 registers, area \3 um2/p' \
	     $(SYNTH_DIR)/ang_top_$*.log; \
	   sed -n 's/^synthesis_s /synthesis run time (s): /p' $(SYNTH_DIR)/ang_top_$*.time; \
	   grep 'worst slack' $<; } > $@

$(addprefix synth-,$(BUILDS)): synth-%: $(SYNTH_DIR)/ang_top_%.summary
	@cat $<

# netlist simulation: the kit's cell models without their timing, the macro
# models of the testbench, and the netlist under the shell in dv/gls
GLS_DIR = $(BUILD_DIR)/gls
GLS_RESULTS = $(BUILD_DIR)/results
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS := $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) $(GLS_CELL_DIR)/empty.v
GLS_SEED ?= 1

gls_defines_default := $(call sim_define,ANG_NETLIST_TREE=1) $(call sim_define,ANG_NETLIST_AES256=1)
gls_defines_minimal := $(call sim_define,ANG_NETLIST_TREE=0) $(call sim_define,ANG_NETLIST_AES256=0)

# top-level cases, as target name and case
GLS_CASES := bypass-smoke:bypass_smoke xts-random:xts_random
gls_tests = gls-reset-$(1) $(foreach case,$(GLS_CASES),gls-$(word 1,$(subst :, ,$(case)))-$(1))
GLS_TESTS := $(foreach build,minimal default,$(call gls_tests,$(build)))

.PHONY: gls $(addprefix gls-,$(BUILDS)) $(GLS_TESTS)

# the minimal build first, because its netlist is the smaller
gls:
	@mkdir -p $(GLS_RESULTS)
	@rm -f $(addprefix $(GLS_RESULTS)/,$(addsuffix .result,$(GLS_TESTS)))
	-@$(MAKE) --no-print-directory -k -j$(JOBS) gls-minimal
	-@$(MAKE) --no-print-directory -k -j$(JOBS) gls-default
	@sh dv/summarize.sh $(GLS_RESULTS) $(GLS_TESTS)

$(foreach build,$(BUILDS),$(eval gls-$(build): $(call gls_tests,$(build))))

# netlists are kept between runs
.SECONDARY: $(foreach build,$(BUILDS),$(call synth_netlist,$(build)) $(SYNTH_DIR)/ang_top_$(build).timing \
  $(SYNTH_DIR)/ang_top_$(build).summary $(GLS_DIR)/ang_top_$(build)_netlist.v)

$(GLS_DIR)/ang_top_%_netlist.v: $(SYNTH_DIR)/ang_top_%.v
	@mkdir -p $(GLS_DIR)
	sed -e 's/^module ang_top\b/module ang_top_netlist/' $< > $@

gls_build = $(lastword $(subst -, ,$(1)))

gls_verdict = status=$$?; \
  if [ $$status -eq 0 ] && grep -q '^TEST PASSED $(1)$$' $(GLS_DIR)/$(1).log; then \
    echo pass > $(GLS_RESULTS)/$(1).result; echo "PASS $(1)"; \
  else \
    echo fail > $(GLS_RESULTS)/$(1).result; \
    grep -m 20 -E '^(ERROR|TEST)' $(GLS_DIR)/$(1).log; \
    tail -n 5 $(GLS_DIR)/$(1).log; echo "FAIL $(1) (exit $$status, log $(GLS_DIR)/$(1).log)"; exit 1; \
  fi

# $(call gls_sim,TOP,FILELIST,DPI_LIBRARY,BUILD,EXTRA)
gls_sim = $(call sim_run,$(1),$(2),$(3),$(GLS_SEED), \
  -nospecify $(gls_defines_$(4)) $(params_$(4)) $(addprefix -v ,$(GLS_CELLS)) \
  $(GLS_DIR)/ang_top_$(4)_netlist.v $(5))

$(foreach build,$(BUILDS),$(eval gls-reset-$(build): $(GLS_DIR)/ang_top_$(build)_netlist.v))
$(foreach build,$(BUILDS),$(foreach case,$(GLS_CASES),$(eval \
  gls-$(word 1,$(subst :, ,$(case)))-$(build): $(GLS_DIR)/ang_top_$(build)_netlist.v $(TOP_DPI).so)))
$(foreach build,$(BUILDS),$(foreach case,$(GLS_CASES),$(eval \
  gls-$(word 1,$(subst :, ,$(case)))-$(build): GLS_CASE = $(word 2,$(subst :, ,$(case))))))

$(foreach build,$(BUILDS),gls-reset-$(build)):
	@mkdir -p $(GLS_RESULTS); rm -f $(GLS_RESULTS)/$@.result
	@echo "netlist test $@ (simulator, from unknown state)"
	@start=$$(date +%s); \
	  $(call gls_sim,tb_gls_reset,dv/gls/reset.f,,$(call gls_build,$@),+name=$@) > $(GLS_DIR)/$@.log 2>&1; \
	  $(call gls_verdict,$@); echo "$@ wall_s $$(( $$(date +%s) - start ))"

$(foreach build,$(BUILDS),$(foreach case,$(GLS_CASES),gls-$(word 1,$(subst :, ,$(case)))-$(build))):
	@mkdir -p $(GLS_RESULTS); rm -f $(GLS_RESULTS)/$@.result
	@echo "netlist test $@ (simulator, $(GLS_CASE), seed $(GLS_SEED))"
	@start=$$(date +%s); \
	  $(call gls_sim,tb_top,dv/gls/top.f,$(abspath $(TOP_DPI)),$(call gls_build,$@),+test=$(GLS_CASE) +name=$@) \
	    > $(GLS_DIR)/$@.log 2>&1; \
	  $(call gls_verdict,$@); echo "$@ wall_s $$(( $$(date +%s) - start ))"
