BUILD_DIR ?= build
SEEDS ?= 1 2
JOBS ?= 2

include tools/tools.mk
include tools/pnr.mk

TOP_FILES := rtl/ang_top.f
BUILDS := default minimal
params_default := -GEnableTree=1 -GEnableAes256=1
params_minimal := -GEnableTree=0 -GEnableAes256=0

UNIT_TESTS :=
TOP_TESTS :=
COVERAGE_TESTS :=

.PHONY: all ci lint test elab model mutants coverage-runs synth-unit clean

all: lint test elab

# the per-landing checks, run by continuous integration; each step runs its
# own parts side by side
CI_JOBS ?= $(shell nproc)
ci:
	$(MAKE) --no-print-directory -j4 lint
	$(MAKE) --no-print-directory test JOBS=$(CI_JOBS)
	$(MAKE) --no-print-directory elab
	$(MAKE) --no-print-directory mutants MUTANT_JOBS=$(CI_JOBS)
	$(MAKE) --no-print-directory formal
	$(MAKE) --no-print-directory formal-sim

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
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(UNIT_TESTS) $(TOP_TESTS))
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
