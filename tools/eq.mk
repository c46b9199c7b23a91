# equivalence of a routed unit to its rtl: gatesyn writes the reference, and
# eqcheck proves the routed netlist against it with the stages of the
# synthesis run as hints

EQ_THREADS ?= 4
EQ_BUDGET_S ?= 3600
eq_budget = $(or $(eq_budget_$(1)),$(EQ_BUDGET_S))
EQ_EXE ?= $(shell command -v $(EQ_BIN))

# the tracker holds about 23,000 register bits that no reset sets (line
# indices, payloads). without the reset named, eqcheck found no relation
# between its registers and gave no answer, so its job names rst_ni and
# compares from the end of reset on
eq_reset_ang_tracker := rst_ni
eq_reset = $(if $(eq_reset_$(1)),"reset: {$(eq_reset_$(1)): 0}" "reset_cycles: 2")

# the tracker is proved in two steps: its rtl against the synthesized netlist
# of the layout run, with the stages as hints, then that netlist against the
# routed one. with all 27 stages the ladder passed its share of the memory
# budget after about 11 minutes and was dropped. the rungs listed here are
# built in under two minutes, but the first step still ends without an
# answer when its memory budget runs out
eq_steps_ang_tracker := synth layout
eq_rungs_ang_tracker := read w12 w21 words filled merged sums cells mapped sized
eq_budget_ang_tracker := 7200
eq_memory_ang_tracker := 8
eq_memory = $(if $(eq_memory_$(1)),"budget_rss_gb: $(eq_memory_$(1))")

comma := ,
eq_work = $(PNR_DIR)/$(1)/eq
eq_libs = [$(subst ' ','$(comma) ',$(strip $(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),'$(lib)')))]

# eqcheck refuses inputs in its own folder and paths through links, so it runs
# in the real folder with every input one level below
eq_job = \
  printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files: $(eq_libs)" \
  "mode: replace" \
  "golden_x: free" \
  "coarse_cells: true" \
  "clock: ['clk_i']" \
  "hints: ['in/stages']" \
  "threads: $(EQ_THREADS)" \
  "budget_wall_s: $(call eq_budget,$(1))" \
  "report_json: report.json" \
  "log_file: eq.log" \
  $(call eq_reset,$(1)) \
  $(call eq_memory,$(1))

# layout keeps each flip-flop of the synthesized netlist under its name, so
# the two netlists pair register by register and compare from any state
eq_layout_job = \
  printf '%s\n' \
  "input_paths:" \
  "  - ['in/synth.v']" \
  "  - ['in/net.v']" \
  "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files: $(eq_libs)" \
  "registers: paired" \
  "mode: strict" \
  "clock: ['clk_i']" \
  "threads: $(EQ_THREADS)" \
  "budget_wall_s: $(EQ_BUDGET_S)" \
  "report_json: report.json" \
  "log_file: eq.log" \
  $(call eq_memory,$(1))

# $(call eq_rtl_inputs,UNIT,FOLDER): the reference, and the stages with the
# ladder cut to the listed rungs
eq_rtl_inputs = \
  cp -R $(call pnr_work,$(1))/stages $(2)/in/stages \
  $(if $(eq_rungs_$(1)),&& awk -v keep='$(eq_rungs_$(1))' \
    'BEGIN { split(keep, rungs, " "); for (i in rungs) kept[rungs[i]] = 1 } \
    $$1 == "stage" && !($$2 in kept) { next } { print }' \
    $(call pnr_work,$(1))/stages/ladder.txt > $(2)/in/stages/ladder.txt) \
  && $(SYN_BIN) ref --top $(1) $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) \
    --findings $(2)/in/ref.findings -o $(2)/in/ref.v \
    -D ANG_SYNTHESIS -D ANG_ASAP7_MACROS $(pnr_params_$(1)) -f $(pnr_files_$(1)) \
    > $(2)/ref.log 2>&1

# $(call eq_run,NAME,FOLDER) proves FOLDER/job.yaml and keeps the exit
# status, wall time and peak memory in FOLDER/result.txt
eq_run = \
  cd $(2) && start=$$(date +%s) \
  && { $(EQ_EXE) --config job.yaml > run.log 2>&1; status=$$?; } \
  ; echo "$(1) exit=$$status wall_s=$$(( $$(date +%s) - start ))" \
    "peak_rss_mb=$$(grep -o '"peak_rss_mb":[0-9]*' report.json | cut -d: -f2)" \
  | tee result.txt; tail -n 5 run.log; exit $$status

eq_tool_checked = test -x "$(EQ_EXE)" || { echo "$(EQ_BIN) not found"; exit 1; }
eq_input_checked = test -e $(1) || { echo "no $(2) of $(3), run make pnr-$(3)"; exit 1; }
eq_synth_checked = $(call eq_input_checked,$(call pnr_work,$(1))/$(1)_synth.v,synthesized netlist,$(1))
eq_stages_checked = $(call eq_input_checked,$(call pnr_work,$(1))/stages,synthesis stages,$(1))
eq_routed_checked = $(call eq_input_checked,$(call pnr_results,$(1))/6_final.v,routed netlist,$(1))

.PHONY: eq $(addprefix eq-,$(PNR_UNITS)) $(addprefix eq-synth-,$(PNR_UNITS)) \
  $(addprefix eq-layout-,$(PNR_UNITS))

eq: $(addprefix eq-,$(PNR_UNITS))
	@cat $(PNR_DIR)/*/eq/result.txt

.NOTPARALLEL: eq

# the rtl against the synthesized netlist of the layout run
$(addprefix eq-synth-,$(PNR_UNITS)): eq-synth-%:
	@$(eq_tool_checked)
	@$(call eq_synth_checked,$*)
	@$(call eq_stages_checked,$*)
	@rm -rf $(call eq_work,$*)/synth
	@mkdir -p $(call eq_work,$*)/synth/in
	cp $(call pnr_work,$*)/$*_synth.v $(call eq_work,$*)/synth/in/net.v
	$(call eq_rtl_inputs,$*,$(call eq_work,$*)/synth)
	@$(call eq_job,$*) > $(call eq_work,$*)/synth/job.yaml
	@$(call eq_run,$* synth,$(call eq_work,$*)/synth)

# the synthesized netlist against the routed one
$(addprefix eq-layout-,$(PNR_UNITS)): eq-layout-%:
	@$(eq_tool_checked)
	@$(call eq_synth_checked,$*)
	@$(call eq_routed_checked,$*)
	@rm -rf $(call eq_work,$*)/layout
	@mkdir -p $(call eq_work,$*)/layout/in
	cp $(call pnr_work,$*)/$*_synth.v $(call eq_work,$*)/layout/in/synth.v
	cp $(call pnr_results,$*)/6_final.v $(call eq_work,$*)/layout/in/net.v
	@$(call eq_layout_job,$*) > $(call eq_work,$*)/layout/job.yaml
	@$(call eq_run,$* layout,$(call eq_work,$*)/layout)

# a unit proved in steps passes only when every step exits with 0
eq_steps_run = \
  status=0; for step in $(eq_steps_$(1)); do \
    $(MAKE) --no-print-directory eq-$$step-$(1) || status=1; \
  done; \
  cat $(call eq_work,$(1))/*/result.txt > $(call eq_work,$(1))/result.txt; \
  echo "$(1) exit=$$status"; exit $$status

$(addprefix eq-,$(PNR_UNITS)): eq-%:
	@$(eq_tool_checked)
	@$(call eq_routed_checked,$*)
	@$(call eq_stages_checked,$*)
	@rm -rf $(call eq_work,$*)
	@mkdir -p $(call eq_work,$*)/in
	$(if $(eq_steps_$*),@$(call eq_steps_run,$*))
	$(if $(eq_steps_$*),,cp $(call pnr_results,$*)/6_final.v $(call eq_work,$*)/in/net.v)
	$(if $(eq_steps_$*),,$(call eq_rtl_inputs,$*,$(call eq_work,$*)))
	$(if $(eq_steps_$*),,@$(call eq_job,$*) > $(call eq_work,$*)/job.yaml)
	$(if $(eq_steps_$*),,@$(call eq_run,$*,$(call eq_work,$*)))
