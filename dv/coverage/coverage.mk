# line, branch and cover point coverage of the top-level testbench in
# Verilator; dv/top/top.mk is included first

COV_BUILD := $(BUILD_DIR)/coverage
COV_BUILDS := default minimal small_cache
COV_JOBS ?= 4
COV_RUN_JOBS ?= $(COV_JOBS)
COV_TIMEOUT ?= 3600
COV_OPT ?= -O1

# The generated C++ is split into small files and functions so that it compiles
# over COV_JOBS jobs. Verilator would otherwise group the files into as many
# units as build jobs, each of tens of megabytes and compiled on one core. The
# verilated make runs outside the calling make's job server, which would
# otherwise hold it to one job. Code that runs once (the __Slow files) is
# compiled at -O0.
COV_SPLIT ?= 20000
COV_VERILATOR_FLAGS = $(TOP_VERILATOR_FLAGS) --coverage-line --coverage-user \
  --output-split $(COV_SPLIT) --output-split-cfuncs $(COV_SPLIT) --output-groups 0 \
  -j $(COV_JOBS) --build-jobs $(COV_JOBS) -MAKEFLAGS "OPT_FAST=$(COV_OPT) OPT_SLOW=-O0"
COV_SOURCES := $(wildcard rtl/*.f rtl/*/*.sv rtl/*/*.svh dv/top/* dv/model/*.sv) \
  dv/coverage/ang_cover_points.sv dv/coverage/coverage.vlt

# Cases are name:case:seed from dv/top/top.mk, on their first seed. The
# default build runs the tree cases and those base cases whose paths differ
# with the tree, and the minimal build runs every base case. The cases of
# TOP_TREE_SMALL run in a third build with the 8 KiB metadata cache, as they do
# in the simulator, because they need metadata evicted before the attacker
# acts. Known failures are left out until they pass, and the report names them.
COV_KNOWN := $(shell awk '{ print $$1 }' dv/known_failures.txt)
COV_DEFAULT_BASE := errors read-errors write-error error-log write-once write-once-retry \
  register-rules table-race random-state reset
cov_cases_default := $(TOP_TREE) $(foreach t,$(TOP_TREE_SEEDED),$(t):1) \
  $(filter $(addsuffix :%,$(COV_DEFAULT_BASE)),$(TOP_BASE))
cov_cases_minimal := $(TOP_BASE) $(foreach t,$(TOP_SEEDED),$(t):1)
cov_cases_small_cache := $(TOP_TREE_SMALL)

COV_RUNS :=

# $(call cov_run,BUILD,NAME,CASE,SEED)
define cov_run
COV_RUNS += $(COV_BUILD)/$(1)/$(2).dat
$(COV_BUILD)/$(1)/$(2).dat: COV_CASE = $(3)
$(COV_BUILD)/$(1)/$(2).dat: COV_SEED = $(4)
endef

COV_LEFT_OUT :=
cov_name_default = top-$(call top_name,$(1))
cov_name_minimal = top-$(call top_name,$(1))-minimal
cov_name_small_cache = top-$(call top_name,$(1))
$(foreach build,$(COV_BUILDS),$(foreach t,$(cov_cases_$(build)), \
  $(if $(filter $(call cov_name_$(build),$(t)),$(COV_KNOWN)), \
    $(eval COV_LEFT_OUT += $(build)/$(call cov_name_$(build),$(t))), \
    $(eval $(call cov_run,$(build),$(call cov_name_$(build),$(t)),$(call top_case,$(t)),$(call top_seed,$(t)))))))

.PHONY: coverage coverage-builds coverage-report

# the runs are made with COV_NO_BUILD set, so that an edit during the runs
# cannot start a build, while a run older than its build is still repeated
$(COV_BUILD)/%.obj/tb_top: $(if $(COV_NO_BUILD),,$(COV_SOURCES) $(TOP_DPI).so)
	@mkdir -p $(COV_BUILD)
	@echo "coverage build: $*"
	@start=$$(date +%s); \
	MAKEFLAGS= $(VERILATOR) $(COV_VERILATOR_FLAGS) --top-module tb_top dv/coverage/coverage.vlt \
	  -f $(TOP_FILELIST) dv/coverage/ang_cover_points.sv $(top_$*) --Mdir $(@D) -o tb_top \
	  -LDFLAGS "$(abspath $(TOP_DPI).so) -lcrypto" > $(COV_BUILD)/$*.build.log 2>&1 \
	  || { tail -n 20 $(COV_BUILD)/$*.build.log; echo "FAIL coverage build $*"; exit 1; }; \
	echo "coverage build $*: $$(( $$(date +%s) - start )) s"; \
	grep -h 'Verilator: Walltime' $(COV_BUILD)/$*.build.log

# A run counts only with a clean exit, the pass line and its coverage data, so
# a crash, a hang cut off by the time-out or a missing line fails it.
cov_exec = mkdir -p $(@D); rm -f $@ $@.part; start=$$(date +%s); \
  timeout --foreground $(COV_TIMEOUT) $< +verilator+seed+$(COV_SEED) +verilator+rand+reset+2 \
    +verilator+coverage+file+$@.part +test=$(COV_CASE) +name=$* > $(@D)/$*.log 2>&1; \
  status=$$?; \
  if [ $$status -eq 0 ] && grep -q '^TEST PASSED $*$$' $(@D)/$*.log && [ -s $@.part ]; then \
    mv $@.part $@; echo "PASS $(1) $* ($$(( $$(date +%s) - start )) s)"; \
  else \
    grep -m 10 -E '^(ERROR|TEST)|%Error' $(@D)/$*.log; tail -n 3 $(@D)/$*.log; \
    echo "FAIL $(1) $* (exit $$status, log $(@D)/$*.log)"; exit 1; \
  fi

$(COV_BUILD)/default/%.dat: $(COV_BUILD)/default.obj/tb_top
	@$(call cov_exec,default)

$(COV_BUILD)/minimal/%.dat: $(COV_BUILD)/minimal.obj/tb_top
	@$(call cov_exec,minimal)

$(COV_BUILD)/small_cache/%.dat: $(COV_BUILD)/small_cache.obj/tb_top
	@$(call cov_exec,small_cache)

# COV_PARALLEL_BUILDS builds at a time, each over COV_JOBS jobs
COV_PARALLEL_BUILDS ?= 1
coverage-builds:
	@$(MAKE) --no-print-directory -j$(COV_PARALLEL_BUILDS) $(foreach build,$(COV_BUILDS),$(COV_BUILD)/$(build).obj/tb_top)

coverage: coverage-builds
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(COV_RUN_JOBS) COV_NO_BUILD=1 $(COV_RUNS) || true; \
	echo "coverage runs: $(words $(COV_RUNS)) in $$(( $$(date +%s) - start )) s"
	@missing=0; for run in $(COV_RUNS); do \
	  [ -f $$run ] || { echo "FAILED: $$run"; missing=$$((missing + 1)); }; \
	done; \
	[ $$missing -eq 0 ] || { echo "coverage: $$missing of $(words $(COV_RUNS)) runs failed"; exit 1; }
	@$(MAKE) --no-print-directory coverage-report

# merges the runs that are present, so that it can also be called by hand on a
# partial set; coverage calls it only once every run has passed
cov_present_runs = $(filter $(COV_BUILD)/$(1)/%,$(wildcard $(COV_RUNS)))
cov_present_builds = $(foreach build,$(COV_BUILDS),$(if $(call cov_present_runs,$(build)),$(build)))

# The target is judged on each shipped build. The small-cache runs are cases of
# the default build and count towards it.
cov_target_files_default = $(filter default small_cache,$(cov_present_builds))
cov_target_files_minimal = minimal
cov_target = $(1)=$(subst $(eval) ,$(comma),$(foreach build,$(cov_target_files_$(1)),$(COV_BUILD)/$(build).dat))
comma := ,

coverage-report:
	@echo "coverage data: $(words $(wildcard $(COV_RUNS))) of $(words $(COV_RUNS)) runs"
	@$(foreach build,$(cov_present_builds),verilator_coverage --write $(COV_BUILD)/$(build).dat \
	  $(call cov_present_runs,$(build)) > /dev/null &&) true
	@verilator_coverage --write $(COV_BUILD)/merged.dat \
	  $(foreach build,$(cov_present_builds),$(COV_BUILD)/$(build).dat) > /dev/null
	@python3 dv/coverage/report.py --merged $(COV_BUILD)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --config dv/coverage/coverage.vlt \
	  $(foreach build,$(filter minimal,$(cov_present_builds)),--build-exclusions $(build)=dv/coverage/exclusions_$(build).txt) \
	  --points dv/coverage/ang_cover_points.sv --not-hit doc/coverage.rst \
	  $(foreach build,$(cov_present_builds),--build $(build)=$(COV_BUILD)/$(build).dat) \
	  $(foreach build,$(filter default minimal,$(cov_present_builds)),--target $(call cov_target,$(build))) \
	  $(foreach run,$(COV_LEFT_OUT),--left-out $(run)) --holes $(COV_BUILD)/holes.txt \
	  > $(COV_BUILD)/report.txt; status=$$?; cat $(COV_BUILD)/report.txt; exit $$status
