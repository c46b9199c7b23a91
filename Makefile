BUILD_DIR ?= build
SEEDS ?= 1 2
JOBS ?= 2

# FIRST_ERROR=1 ends each test at its first error, as the mutant runs do
FIRST_ERROR ?=
first_error = $(if $(FIRST_ERROR),+first_error $(sim_first_error))

include tools/tools.mk
include tools/pnr.mk

TOP_FILES := rtl/ang_top.f
BUILDS := default minimal
params_default := -GEnableTree=1 -GEnableAes256=1
params_minimal := -GEnableTree=0 -GEnableAes256=0

UNIT_TESTS :=
TOP_TESTS :=
COVERAGE_TESTS :=

.PHONY: all ci ci-lint ci-checks ci-test ci-mutants ci-proofs coverage-shipped lint test elab model mutants coverage-runs synth-unit boundary clean

all: lint test elab

# The per-landing checks, run by continuous integration. The proofs run last
# because their time-outs count wall time. Every step runs, and the failed
# ones are named at the end. Coverage stays outside (doc/coverage.rst).
CI_JOBS ?= $(shell nproc)
CI_COV_JOBS = $(if $(filter 1,$(CI_JOBS)),1,$(shell expr $(CI_JOBS) / 2))

# $(call ci_steps,TARGETS)
ci_steps = failed=; \
  for step in $(1); do \
    step_start=$$(date +%s); \
    $(MAKE) --no-print-directory $$step || failed="$$failed $$step"; \
    echo "ci step $$step: $$(( $$(date +%s) - step_start )) s"; \
  done; \
  [ -z "$$failed" ] || { echo "ci failed:$$failed"; exit 1; }

ci:
	@echo "ci: revision $$(git rev-parse --short HEAD 2>/dev/null), $(CI_JOBS) jobs"
	@start=$$(date +%s); ( $(call ci_steps,ci-lint ci-checks ci-proofs) ); status=$$?; \
	echo "ci: $$(( $$(date +%s) - start )) s"; [ $$status -eq 0 ] && echo "ci passed"

ci-lint:
	@$(MAKE) --no-print-directory -j4 lint

ci-checks:
	@$(call ci_steps,ci-test elab ci-mutants)

ci-test:
	@$(MAKE) --no-print-directory test JOBS=$(CI_JOBS)

ci-mutants:
	@$(MAKE) --no-print-directory mutants MUTANT_JOBS=$(CI_JOBS)

# coverage of the two shipped builds side by side, each over half the jobs
coverage-shipped:
	@$(MAKE) --no-print-directory coverage COV_BUILDS="default minimal" \
	  COV_JOBS=$(CI_COV_JOBS) COV_RUN_JOBS=$(CI_JOBS) COV_PARALLEL_BUILDS=2

ci-proofs:
	@$(call ci_steps,formal formal-sim)

LINT_TARGETS := $(foreach build,$(BUILDS),lint-verilator-$(build) lint-slang-$(build))

lint: $(LINT_TARGETS)

lint-verilator-%:
	@echo "verilator lint: $*"
	@verilator --lint-only -Wall rtl/lint.vlt -f $(TOP_FILES) --top-module ang_top $(params_$*)

lint-slang-%:
	@echo "slang: $*"
	@slang -q --top ang_top -f $(TOP_FILES) $(params_$*)

-include dv/unit/unit.mk
-include dv/top/top.mk
-include model/model.mk
-include dv/formal/formal.mk
-include dv/coverage/coverage.mk
include tools/gls.mk

test:
	@mkdir -p $(BUILD_DIR)/results
	@rm -f $(BUILD_DIR)/results/*.result
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(TOP_TESTS) $(UNIT_TESTS))
	@sh dv/summarize.sh $(BUILD_DIR)/results $(UNIT_TESTS) $(TOP_TESTS)

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@for build in $(BUILDS); do \
	  params="$(params_default)"; [ $$build = minimal ] && params="$(params_minimal)"; \
	  echo "elab: $$build"; \
	  $(call elab_run,ang_top,$(TOP_FILES),$$params,$(BUILD_DIR)/elab/$$build) || exit 1; \
	done

MUTANT_JOBS ?= 4
mutants:
	python3 dv/mutants/run.py --build $(abspath $(BUILD_DIR))/mutants --jobs $(MUTANT_JOBS)

# Verilator runs of the unit testbenches that take too long for every landing
coverage-runs:
	@mkdir -p $(BUILD_DIR)/results
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(COVERAGE_TESTS))
	@sh dv/summarize.sh $(BUILD_DIR)/results $(COVERAGE_TESTS)

clean:
	rm -rf $(BUILD_DIR)

# synthesis and timing of one unit at the slow corner:
#   make synth-unit UNIT=ang_aes FILES=rtl/aes/aes.f PARAMS=-GEnableAes256=1
UNIT ?= ang_top
FILES ?= $(TOP_FILES)
PARAMS ?=
synth-unit:
	@mkdir -p $(BUILD_DIR)/synth
	$(call syn_run,$(UNIT),$(FILES),$(PARAMS),$(BUILD_DIR)/synth/$(UNIT).v) > $(BUILD_DIR)/synth/$(UNIT).log 2>&1
	$(call sta_run,$(BUILD_DIR)/synth/$(UNIT).v,$(UNIT),$(BUILD_DIR)/synth/$(UNIT).timing,$(SLOW_LIBS) $(MACRO_LIBS)) > $(BUILD_DIR)/synth/$(UNIT).sta.log 2>&1
	@grep 'worst slack' $(BUILD_DIR)/synth/$(UNIT).timing

# port paths of every unit against the budgets of its ports, outside ci
# because the ten units take about 45 minutes to synthesize on two threads
BOUNDARY_DIR = $(BUILD_DIR)/boundary
BOUNDARY_UNITS := $(filter-out ang_mcache,$(PNR_UNITS))

.PHONY: boundary $(addprefix boundary-,$(BOUNDARY_UNITS))

boundary:
	-@$(MAKE) --no-print-directory -k $(addprefix boundary-,$(BOUNDARY_UNITS))
	@python3 syn/boundary_summary.py $(BOUNDARY_DIR) $(BOUNDARY_UNITS)

$(addprefix boundary-,$(BOUNDARY_UNITS)): boundary-%:
	@mkdir -p $(BOUNDARY_DIR)
	@rm -f $(BOUNDARY_DIR)/$*.boundary
	@echo "boundary: $*"
	@$(call syn_run,$*,$(pnr_files_$*),$(pnr_params_$*),$(BOUNDARY_DIR)/$*.v) > $(BOUNDARY_DIR)/$*.log 2>&1 \
	  || { tail -n 5 $(BOUNDARY_DIR)/$*.log; exit 1; }
	@$(call sta_run,$(BOUNDARY_DIR)/$*.v,$*,$(BOUNDARY_DIR)/$*.boundary,$(SLOW_LIBS) $(MACRO_LIBS),syn/boundary.tcl) \
	  > $(BOUNDARY_DIR)/$*.sta.log 2>&1 || { tail -n 5 $(BOUNDARY_DIR)/$*.sta.log; exit 1; }

# inputs of the synthesized default top that reach a unit other than their own
.PHONY: boundary-pins
boundary-pins: $(call synth_netlist,default)
	@mkdir -p $(BOUNDARY_DIR)
	@rm -f $(BOUNDARY_DIR)/pins.txt
	@$(call sta_run,$<,ang_top,$(BOUNDARY_DIR)/pins.txt,$(SLOW_LIBS) $(MACRO_LIBS),syn/pins.tcl) \
	  > $(BOUNDARY_DIR)/pins.log 2>&1 || { tail -n 5 $(BOUNDARY_DIR)/pins.log; exit 1; }
	@cat $(BOUNDARY_DIR)/pins.txt
	@grep -q ' 0 endpoint groups outside' $(BOUNDARY_DIR)/pins.txt
