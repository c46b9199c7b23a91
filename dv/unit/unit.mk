# unit testbenches, included after tools/tools.mk

BUILD_DIR ?= build
VERILATOR ?= verilator
UNIT_JOBS ?= 2
UNIT_TIMEOUT ?= 600

UNIT_BUILD := $(BUILD_DIR)/unit
UNIT_RESULTS := $(BUILD_DIR)/results
UNIT_DPI := $(UNIT_BUILD)/dpi/libangcrypto
UNIT_FIXTURES := dv/tests/fixtures
UNIT_SVDPI_INCLUDE ?= $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

UNIT_SIM_TESTS := aes-seed1 aes-seed2 aes128-seed1 aes128-seed2 aes-random-state \
  mac-seed1 mac-seed2 mac-random-state ram-macros
UNIT_VERILATOR_TESTS := aes-verilator mac-verilator
UNIT_TESTS += $(UNIT_SIM_TESTS) mac-verilator
# the Verilator build of the cipher unit takes about three minutes on two
# cores, so it runs with coverage, outside the per-landing tests
COVERAGE_TESTS += aes-verilator

.PHONY: unit-tests $(addprefix test-,$(UNIT_SIM_TESTS) $(UNIT_VERILATOR_TESTS))
unit-tests: $(addprefix test-,$(UNIT_SIM_TESTS) $(UNIT_VERILATOR_TESTS))

# reference library
$(UNIT_DPI).so: dv/model/ang_crypto_dpi.c
	@mkdir -p $(@D)
	$(CC) -O2 -fPIC -shared -I$(UNIT_SVDPI_INCLUDE) -o $@ $< -lcrypto

# a run passes only with a clean exit and the testbench's own pass line, so
# a crash, a time-out or a missing line is a failure. A run whose testbench
# never started (a build error) is marked error rather than fail, unless an
# elaboration check of the design failed, which a first-error stop ends at
# time zero
unit_verdict = status=$$?; \
  if [ $$status -eq 0 ] && grep -q '^TEST PASSED $(1)$$' $(UNIT_BUILD)/$(1).log; then \
    echo pass > $(UNIT_RESULTS)/$(1).result; echo "PASS $(1)"; \
  else \
    if grep -qE '^TEST |(assertion|elaboration check) .* failed|watchdog' $(UNIT_BUILD)/$(1).log; then echo fail; else echo error; fi \
      > $(UNIT_RESULTS)/$(1).result; \
    grep -m 20 -E '^(ERROR|TEST|%Error)' $(UNIT_BUILD)/$(1).log; tail -n 5 $(UNIT_BUILD)/$(1).log; \
    echo "FAIL $(1) (exit $$status, log $(UNIT_BUILD)/$(1).log)"; exit 1; \
  fi

unit_start = mkdir -p $(UNIT_RESULTS) $(UNIT_BUILD); rm -f $(UNIT_RESULTS)/$(1).result

# simulator runs
$(addprefix test-,$(filter aes%,$(UNIT_SIM_TESTS))): UNIT_TOP = tb_ang_aes
$(addprefix test-,$(filter aes%,$(UNIT_SIM_TESTS))): UNIT_FILELIST = dv/unit/aes/tb.f
$(addprefix test-,$(filter mac%,$(UNIT_SIM_TESTS))): UNIT_TOP = tb_ang_mac
$(addprefix test-,$(filter mac%,$(UNIT_SIM_TESTS))): UNIT_FILELIST = dv/unit/mac/tb.f
test-ram-macros: UNIT_TOP = tb_ang_ram_macros
test-ram-macros: UNIT_FILELIST = dv/macros/tb.f
test-aes-seed1 test-aes128-seed1 test-mac-seed1 test-ram-macros: UNIT_SEED = 1
test-aes-seed2 test-aes128-seed2 test-mac-seed2: UNIT_SEED = 2
test-aes-random-state test-mac-random-state: UNIT_SEED = 3
test-aes128-seed1 test-aes128-seed2: UNIT_EXTRA = $(call sim_define,ANG_TB_AES128_ONLY)
test-aes-random-state: UNIT_EXTRA = $(call sim_random_state,3,ang_aes)
test-mac-random-state: UNIT_EXTRA = $(call sim_random_state,3,ang_mac)

$(addprefix test-,$(UNIT_SIM_TESTS)): test-%: $(UNIT_DPI).so
	@$(call unit_start,$*)
	@echo "unit test $* (simulator, seed $(UNIT_SEED))"
	@timeout $(UNIT_TIMEOUT) $(call sim_run,$(UNIT_TOP),$(UNIT_FILELIST),$(abspath $(UNIT_DPI)),$(UNIT_SEED),+test_name=$* +fixtures=$(UNIT_FIXTURES) $(UNIT_EXTRA) $(first_error)) \
	  > $(UNIT_BUILD)/$*.log 2>&1; $(call unit_verdict,$*)

# Verilator runs, which later give line and branch coverage. Variables start
# from random values, as they do in the simulator's random-state run. No
# warning is waived. Warnings are printed but do not stop the build, because
# lint is a target of its own. The cipher unit's C++ is compiled without
# optimization, because at -O1 its build alone passed ten minutes. The hash
# unit builds at -O1, where its build and run together are shortest.
UNIT_VERILATOR_FLAGS = --binary --timing --assert -Wno-fatal \
  --x-assign unique --x-initial unique -j $(UNIT_JOBS) \
  -MAKEFLAGS "OPT_FAST=$(UNIT_OPT) OPT_SLOW=$(UNIT_OPT)"

test-aes-verilator: UNIT_TOP = tb_ang_aes
test-aes-verilator: UNIT_FILELIST = dv/unit/aes/tb.f
test-aes-verilator: UNIT_OPT = -O0
test-mac-verilator: UNIT_TOP = tb_ang_mac
test-mac-verilator: UNIT_FILELIST = dv/unit/mac/tb.f
test-mac-verilator: UNIT_OPT = -O1

$(addprefix test-,$(UNIT_VERILATOR_TESTS)): test-%: $(UNIT_DPI).so
	@$(call unit_start,$*)
	@echo "unit test $* (Verilator)"
	@{ timeout $(UNIT_TIMEOUT) $(VERILATOR) $(UNIT_VERILATOR_FLAGS) --top-module $(UNIT_TOP) -f $(UNIT_FILELIST) \
	    --Mdir $(UNIT_BUILD)/$*.obj -o $(UNIT_TOP) -LDFLAGS "$(abspath $(UNIT_DPI).so) -lcrypto" && \
	  timeout $(UNIT_TIMEOUT) $(UNIT_BUILD)/$*.obj/$(UNIT_TOP) +verilator+seed+1 +verilator+rand+reset+2 \
	    +test_name=$* +fixtures=$(UNIT_FIXTURES); } > $(UNIT_BUILD)/$*.log 2>&1; $(call unit_verdict,$*)

-include dv/unit/reenc/reenc.mk

-include dv/unit/tree/tree.mk
