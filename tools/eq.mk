# equivalence of a routed unit to its rtl: gatesyn writes the reference, and
# eqcheck proves the routed netlist against it with the stages of the
# synthesis run as hints

EQ_THREADS ?= 4
EQ_BUDGET_S ?= 3600
# the routed tracker had no answer within the hour
eq_budget_ang_tracker := 14400
eq_budget = $(or $(eq_budget_$(1)),$(EQ_BUDGET_S))
# the tracker holds about 23,000 register bits that no reset sets (line
# indices, payloads). without the reset named, eqcheck found no relation
# between its registers and gave no answer, so its job names rst_ni and
# compares from the end of reset on
eq_reset_ang_tracker := rst_ni
eq_reset = $(if $(eq_reset_$(1)),"reset: {$(eq_reset_$(1)): 0}" "reset_cycles: 2")
EQ_EXE ?= $(shell command -v $(EQ_BIN))

comma := ,
eq_work = $(PNR_DIR)/$(1)/eq

# eqcheck refuses inputs in its own folder and paths through links, so it runs
# in the real folder with every input one level below
eq_job = \
  printf '%s\n' \
  "input_paths:" \
  "  - ['in/ref.v', 'in/ref.v.boxes']" \
  "  - ['in/net.v', 'in/ref.v.boxes']" \
  "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files: [$(subst ' ','$(comma) ',$(strip $(foreach lib,$(SLOW_LIBS) $(MACRO_LIBS),'$(lib)')))]" \
  "mode: replace" \
  "golden_x: free" \
  "coarse_cells: true" \
  "clock: ['clk_i']" \
  "hints: ['in/stages']" \
  "threads: $(EQ_THREADS)" \
  "budget_wall_s: $(call eq_budget,$(1))" \
  "report_json: report.json" \
  "log_file: eq.log" \
  $(call eq_reset,$(1))

.PHONY: eq $(addprefix eq-,$(PNR_UNITS))

eq: $(addprefix eq-,$(PNR_UNITS))
	@cat $(PNR_DIR)/*/eq/result.txt

.NOTPARALLEL: eq

$(addprefix eq-,$(PNR_UNITS)): eq-%:
	@test -x "$(EQ_EXE)" || { echo "$(EQ_BIN) not found"; exit 1; }
	@test -f $(call pnr_results,$*)/6_final.v || { echo "no routed netlist of $*, run make pnr-$*"; exit 1; }
	@test -d $(call pnr_work,$*)/stages || { echo "no synthesis stages of $*, run make pnr-$*"; exit 1; }
	@rm -rf $(call eq_work,$*)
	@mkdir -p $(call eq_work,$*)/in
	cp $(call pnr_results,$*)/6_final.v $(call eq_work,$*)/in/net.v
	cp -R $(call pnr_work,$*)/stages $(call eq_work,$*)/in/stages
	$(SYN_BIN) ref --top $* $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) \
	  --findings $(call eq_work,$*)/in/ref.findings -o $(call eq_work,$*)/in/ref.v \
	  -D ANG_SYNTHESIS -D ANG_ASAP7_MACROS $(pnr_params_$*) -f $(pnr_files_$*) \
	  > $(call eq_work,$*)/ref.log 2>&1
	@$(call eq_job,$*) > $(call eq_work,$*)/job.yaml
	@cd $(call eq_work,$*) && start=$$(date +%s) \
	  && { $(EQ_EXE) --config job.yaml > run.log 2>&1; status=$$?; } \
	  ; echo "$* exit=$$status wall_s=$$(( $$(date +%s) - start ))" | tee result.txt \
	  ; tail -n 5 run.log; exit $$status
