# top-level tests; tools/tools.mk is included first

BUILD_DIR ?= build
VERILATOR ?= verilator
TOP_JOBS ?= 2

TOP_BUILD := $(BUILD_DIR)/top
TOP_RESULTS := $(BUILD_DIR)/results
TOP_DPI := $(TOP_BUILD)/dpi/libangtop
TOP_FILELIST := dv/top/tb.f
TOP_SVDPI_INCLUDE ?= $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

top_minimal := -GEnableTree=0 -GEnableAes256=0
top_aes256 := -GEnableTree=0 -GEnableAes256=1

TOP_SIM_TESTS := top-bypass-smoke top-bypass-random top-xts-random top-xts-random-aes256 \
  top-long-bursts top-perf top-perf-aes256 top-reset top-random-state top-errors \
  top-attacker top-key-retire top-bypass-interleave top-read-after-write top-walk-lock-sets \
  top-write-error top-read-errors top-first-cycle top-error-log top-write-once \
  top-write-once-retry top-tamper-write top-replay top-page-init-xts \
  top-page-init-write-once top-page-init-w-order top-key-retire-reload top-write-once-perf \
  top-register-rules top-table-race
TOP_SIM_TESTS += top-hot-read top-hot-read-aes256
TOP_VERILATOR_TESTS := top-xts-random-verilator
TOP_TESTS += $(TOP_SIM_TESTS)
# the Verilator build of the whole testbench takes over 20 minutes, so it runs
# with coverage, outside the per-landing tests
COVERAGE_TESTS += $(TOP_VERILATOR_TESTS)

.PHONY: top-tests $(addprefix test-,$(TOP_SIM_TESTS) $(TOP_VERILATOR_TESTS))
top-tests: $(addprefix test-,$(TOP_SIM_TESTS) $(TOP_VERILATOR_TESTS))

$(TOP_DPI).so: dv/model/ang_crypto_dpi.c
	@mkdir -p $(@D)
	$(CC) -O2 -fPIC -shared -I$(TOP_SVDPI_INCLUDE) -o $@ $< -lcrypto

# A run passes only with a clean exit and the testbench's own pass line, so a
# crash, a time-out or a missing line is a failure. A run that never started
# the testbench (a build error) is marked error rather than fail.
top_verdict = status=$$?; \
  if [ $$status -eq 0 ] && grep -q '^TEST PASSED $(1)$$' $(TOP_BUILD)/$(1).log; then \
    echo pass > $(TOP_RESULTS)/$(1).result; echo "PASS $(1)"; \
  else \
    if grep -qE '^tb_top: test |^TEST |assertion .* failed' $(TOP_BUILD)/$(1).log; then echo fail; else echo error; fi > $(TOP_RESULTS)/$(1).result; \
    grep -m 20 -E '^(ERROR|TEST|measure)' $(TOP_BUILD)/$(1).log; \
    tail -n 5 $(TOP_BUILD)/$(1).log; echo "FAIL $(1) (exit $$status, log $(TOP_BUILD)/$(1).log)"; exit 1; \
  fi

top_start = mkdir -p $(TOP_RESULTS) $(TOP_BUILD); rm -f $(TOP_RESULTS)/$(1).result

# test, build and seed of each target
test-top-bypass-smoke: TOP_CASE = bypass_smoke
test-top-bypass-random: TOP_CASE = bypass_random
test-top-xts-random test-top-xts-random-aes256 test-top-xts-random-verilator: TOP_CASE = xts_random
test-top-long-bursts: TOP_CASE = long_bursts
test-top-perf test-top-perf-aes256: TOP_CASE = perf
test-top-reset: TOP_CASE = reset
test-top-random-state: TOP_CASE = random_state
test-top-errors: TOP_CASE = errors
test-top-attacker: TOP_CASE = attacker
test-top-key-retire: TOP_CASE = key_retire
test-top-bypass-interleave: TOP_CASE = bypass_interleave
test-top-read-after-write: TOP_CASE = read_after_write
test-top-walk-lock-sets: TOP_CASE = walk_lock_sets
test-top-write-error: TOP_CASE = write_error
test-top-read-errors: TOP_CASE = read_errors
test-top-first-cycle: TOP_CASE = first_cycle
test-top-error-log: TOP_CASE = error_log
test-top-write-once: TOP_CASE = write_once
test-top-write-once-retry: TOP_CASE = write_once_retry
test-top-tamper-write: TOP_CASE = tamper_write
test-top-replay: TOP_CASE = replay
test-top-page-init-xts: TOP_CASE = page_init_xts
test-top-page-init-write-once: TOP_CASE = page_init_write_once
test-top-page-init-w-order: TOP_CASE = page_init_w_order
test-top-key-retire-reload: TOP_CASE = key_retire_reload
test-top-write-once-perf: TOP_CASE = write_once_perf
test-top-register-rules: TOP_CASE = register_rules
test-top-table-race: TOP_CASE = table_race
test-top-hot-read test-top-hot-read-aes256: TOP_CASE = hot_read

$(addprefix test-,$(TOP_SIM_TESTS) $(TOP_VERILATOR_TESTS)): TOP_PARAMS = $(top_minimal)
test-top-xts-random-aes256 test-top-perf-aes256 test-top-long-bursts: TOP_PARAMS = $(top_aes256)
test-top-hot-read-aes256: TOP_PARAMS = $(top_aes256)
$(addprefix test-,$(TOP_SIM_TESTS) $(TOP_VERILATOR_TESTS)): TOP_SEED = 1
test-top-xts-random-aes256: TOP_SEED = 2
test-top-random-state: TOP_SEED = 3
test-top-random-state: TOP_EXTRA = $(call sim_random_state,3,ang_top)

$(addprefix test-,$(TOP_SIM_TESTS)): test-%: $(TOP_DPI).so
	@$(call top_start,$*)
	@echo "top test $* (simulator, $(TOP_CASE), seed $(TOP_SEED))"
	@$(call sim_run,tb_top,$(TOP_FILELIST),$(abspath $(TOP_DPI)),$(TOP_SEED),+test=$(TOP_CASE) +name=$* $(TOP_PARAMS) $(TOP_EXTRA)) \
	  > $(TOP_BUILD)/$*.log 2>&1; $(call top_verdict,$*)

# Verilator build, which later gives line and branch coverage. Variables
# start from random values.
# Waived warnings:
#   DECLFILENAME  the testbench interfaces share one file
TOP_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-DECLFILENAME \
  --x-assign unique --x-initial unique -j $(TOP_JOBS)

$(addprefix test-,$(TOP_VERILATOR_TESTS)): test-%: $(TOP_DPI).so
	@$(call top_start,$*)
	@echo "top test $* (Verilator, $(TOP_CASE), seed $(TOP_SEED))"
	@{ $(VERILATOR) $(TOP_VERILATOR_FLAGS) --top-module tb_top -f $(TOP_FILELIST) $(TOP_PARAMS) \
	    --Mdir $(TOP_BUILD)/$*.obj -o tb_top -LDFLAGS "$(abspath $(TOP_DPI).so) -lcrypto" && \
	  $(TOP_BUILD)/$*.obj/tb_top +verilator+seed+$(TOP_SEED) +verilator+rand+reset+2 \
	    +test=$(TOP_CASE) +name=$*; } > $(TOP_BUILD)/$*.log 2>&1; $(call top_verdict,$*)
