# top-level tests; tools/tools.mk is included first

BUILD_DIR ?= build
VERILATOR ?= verilator
TOP_JOBS ?= 2

TOP_BUILD := $(BUILD_DIR)/top
TOP_RESULTS := $(BUILD_DIR)/results
TOP_DPI := $(TOP_BUILD)/dpi/libangtop
TOP_FILELIST := dv/top/tb.f
TOP_SVDPI_INCLUDE ?= $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd

top_default := -GEnableTree=1 -GEnableAes256=1
top_minimal := -GEnableTree=0 -GEnableAes256=0
top_notree := -GEnableTree=0 -GEnableAes256=1
top_small_cache := -GEnableTree=1 -GEnableAes256=1 -GMcacheKiB=8

# $(call top_test,TARGET,CASE,SEED,PARAMETERS,LIST)
define top_test
$(5) += $(1)
test-$(1): TOP_CASE = $(2)
test-$(1): TOP_SEED = $(3)
test-$(1): TOP_PARAMS = $(4)
endef

# tests that existed before the tree, as case and seed; each runs in the
# default build under its own name and in the minimal build with -minimal
TOP_BASE := bypass-smoke:bypass_smoke:1 bypass-random:bypass_random:1 \
  xts-random:xts_random:1 xts-random-aes256:xts_random:2 long-bursts:long_bursts:1 \
  perf:perf:1 reset:reset:1 random-state:random_state:3 errors:errors:1 \
  attacker:attacker:1 bypass-interleave:bypass_interleave:1 \
  read-after-write:read_after_write:1 walk-lock-sets:walk_lock_sets:1 \
  write-error:write_error:1 read-errors:read_errors:1 first-cycle:first_cycle:1 \
  error-log:error_log:1 write-once:write_once:1 write-once-retry:write_once_retry:1 \
  tamper-write:tamper_write:1 replay:replay:1 write-once-perf:write_once_perf:1 \
  register-rules:register_rules:1 table-race:table_race:1 hot-read:hot_read:1

# page initialization and key retirement run at three seeds
TOP_SEEDED := page-init-xts:page_init_xts page-init-write-once:page_init_write_once \
  page-init-w-order:page_init_w_order key-retire:key_retire key-retire-reload:key_retire_reload

# tests of the default build alone; those that need metadata to leave the
# cache before the attacker acts run with an 8 KiB cache
TOP_TREE := counter-smoke:counter_smoke:1 counter-random:counter_random:1 \
  large-range:large_range:1 counter-perf:counter_perf:1 counter-reset:counter_reset:1 \
  minor-overflow:minor_overflow:1 sweep-traffic:sweep_traffic:1 \
  sweep-two-pages:sweep_two_pages:1 sweep-tamper:sweep_tamper:1 sweep-retire:sweep_retire:1 \
  sweep-time:sweep_time:1 sweep-overflow-again:sweep_overflow_again:1 \
  sweep-random:sweep_random:1 sweep-tamper-contain:sweep_tamper_contain:1 \
  sweep-page-init:sweep_page_init:1 sweep-read-error:sweep_read_error:1 \
  sweep-init-first:sweep_init_first:1 sweep-table-write:sweep_table_write:1 \
  sweep-share:sweep_share:1 sweep-write-error:sweep_write_error:1 \
  counter-retry-write:counter_retry_write:1 \
  polled-line:polled_line:1 keystream-bound:keystream_bound:1 \
  sweep-table-fail:sweep_table_fail:1
TOP_TREE_SMALL := mcache-thrash:mcache_thrash:1 mdcap-share:mdcap_share:1 \
  counter-tamper:counter_tamper:1 counter-splice:counter_splice:1 \
  counter-replay-data:counter_replay_data:1 counter-replay-block:counter_replay_block:1 \
  counter-replay-subtree:counter_replay_subtree:1 sibling-miss:sibling_miss:1 \
  dirty-evict:dirty_evict:1 writeback-error:writeback_error:1 \
  meta-read-error:meta_read_error:1 write-verify-fail:write_verify_fail:1 \
  block-mac-fill:block_mac_fill:1 writeback-buffer-full:writeback_buffer_full:1 \
  mac-fill-corrupt:mac_fill_corrupt:1 sweep-init-first-fail:sweep_init_first_fail:1 \
  mdcap-share-writes:mdcap_share_writes:1
TOP_TREE_SEEDED := page-init-counter:page_init_counter key-retire-counter:key_retire_counter

# tree levels, metadata faults and corner cases of the default build
TOP_TREE += mixed-checked:mixed_checked:1 table-sweep-fail:table_sweep_fail:1
TOP_TREE_SMALL += node-tamper:node_tamper:1 node-meta-errors:node_meta_errors:1 \
  sibling-miss-held:sibling_miss_held:1 replay-subtree-root:replay_subtree_root:1 \
  metadata-pressure:metadata_pressure:1 init-first-race:init_first_race:1 \
  mac-buffer-retry:mac_buffer_retry:1 large-range-evict:large_range_evict:1

# forward progress, cover points reached at the ports, and the register map
TOP_BASE += register-map:register_map:1 command-queue-full:command_queue_full:1 \
  command-refusals:command_refusals:1
TOP_TREE += lanes-mixed-aes:lanes_mixed_aes:1 lane-turn:lane_turn:1 \
  commit-turn-full:commit_turn_full:1
TOP_TREE_SMALL += mcache-livelock:mcache_livelock:1 mac-writeback-twice:mac_writeback_twice:1 \
  write-back-dropped:write_back_dropped:1 metadata-refetch:metadata_refetch:1

# seeds of the regression that failed, kept with their build in the name
TOP_TREE_SMALL += sweep-random-small-seed91:sweep_random:91

# waits of the metadata cache: MSHRs, full sets of the tree bank and the
# failed-write-back buffer
TOP_TREE_SMALL += mshr-starve:mshr_starve:1 tree-set-full:tree_set_full:1 \
  fwb-mac-only:fwb_mac_only:1
TOP_TREE += mshr-starve-default:mshr_starve:1

# progress under MAC-line write-back pressure and in a deep set, reset in
# mid-traffic, and requests that meet on one line
TOP_TREE_SMALL += mac-wb-pressure:mac_wb_pressure:1 mac-wb-fail-pressure:mac_wb_fail_pressure:1 \
  deep-set-collide:deep_set_collide:1
TOP_BASE += reset-mid-traffic:reset_mid_traffic:1 same-line-race:same_line_race:1

# back-to-back read responses of every mode under reordering and R
# backpressure, with the first beat of isolated XTS reads between the rounds
TOP_BASE += read-burst-mix:read_burst_mix:1

# two writes to one write-once line, two retries passed together, and
# counter-mode writes under a retired key
TOP_BASE += write-once-race:write_once_race:1
TOP_TREE += retry-pass-pair:retry_pass_pair:1 retired-key-reuse:retired_key_reuse:1

# plain completions beside a full-rate read stream, B order per ID while a
# write waits, and line locks under page-strided traffic
TOP_BASE += lock-stride:lock_stride:1 b-order-held:b_order_held:1
TOP_TREE += plain-stream-init:plain_stream_init:1 b-order-sweep:b_order_sweep:1
TOP_MINIMAL_ONLY += plain-stream-walk:plain_stream_walk:1

# write-once lines after a failed data write or an empty write, and a page
# initialization whose walk fails; the failed data write is a rule of the
# minimal build alone
TOP_BASE += write-once-no-strobe:write_once_no_strobe:1 page-init-walk-fail:page_init_walk_fail:1
TOP_MINIMAL_ONLY += write-once-failed-data:write_once_failed_data:1

# m_axi B under write traffic that mostly needs a walk
TOP_BASE += write-walks-b-ready:write_walks_b_ready:1

# the metadata and re-encryption classes taking turns at m_axi AR
TOP_TREE_SMALL += capped-turns:capped_turns:1

# line locks under page-strided traffic with metadata write-back pressure,
# failing write-backs and two sweeps at once, and full tracker pools
TOP_TREE_SMALL += stride-pressure:stride_pressure:1 stride-fail-pressure:stride_fail_pressure:1 \
  stride-sweeps:stride_sweeps:1
TOP_MINIMAL_ONLY += stride-pressure:stride_pressure:1
TOP_BASE += full-in-flight:full_in_flight:1

# requests that meet on one line, and on one ID, while many line locks are
# held, on XTS pages and on counter pages with a sweep running
TOP_BASE += lock-order:lock_order:1
TOP_TREE += lock-order-counter:lock_order_counter:1

# XTS streams at random lines and at lines that share one set index, and
# full pools on lines of one set index
TOP_BASE += random-line-writes:random_line_writes:1 random-line-reads:random_line_reads:1 \
  one-set-in-flight:one_set_in_flight:1 one-set-stream:one_set_stream:1

# failing line operations that wait behind a held write of their line, alone
# and with their trackers taken over by another line
TOP_BASE += failed-write-in-order:failed_write_in_order:1 \
  refused-read-in-order:refused_read_in_order:1 failed-write-reuse:failed_write_reuse:1 \
  refused-read-reuse:refused_read_reuse:1

# more one-line writes held in memory than the line locks let user writes hold
TOP_BASE += write-cap:write_cap:1

# every register back at its reset value after a warm reset of an idle block
TOP_BASE += reg-warm-reset:reg_warm_reset:1

# random tests of the seeded regression, outside the per-landing run, as
# name, case, build and seed list; the build is part of each target's name
REGRESS_SEEDS ?= $(shell seq 1 20)
REGRESS_TREE_SEEDS ?= $(shell seq 1 100)
TOP_RANDOM := xts-random:xts_random:default:REGRESS_SEEDS \
  bypass-random:bypass_random:default:REGRESS_SEEDS \
  counter-random:counter_random:default:REGRESS_TREE_SEEDS \
  counter-random:counter_random:small_cache:REGRESS_TREE_SEEDS \
  sweep-random:sweep_random:default:REGRESS_TREE_SEEDS \
  sweep-random:sweep_random:small_cache:REGRESS_TREE_SEEDS

top_name = $(word 1,$(subst :, ,$(1)))
top_case = $(word 2,$(subst :, ,$(1)))
top_seed = $(word 3,$(subst :, ,$(1)))

# seeds 2 and 3 go to the regression, to keep the per-landing run inside
# its time
seed_list = $(if $(filter 1,$(1)),$(2),TOP_REGRESS_TESTS)

TOP_DEFAULT_TESTS :=
TOP_MINIMAL_TESTS :=
TOP_REGRESS_TESTS :=

$(foreach t,$(TOP_TREE),$(eval $(call top_test,top-$(call top_name,$(t)),$(call top_case,$(t)),$(call top_seed,$(t)),$(top_default),TOP_DEFAULT_TESTS)))
$(foreach t,$(TOP_TREE_SMALL),$(eval $(call top_test,top-$(call top_name,$(t)),$(call top_case,$(t)),$(call top_seed,$(t)),$(top_small_cache),TOP_DEFAULT_TESTS)))
$(foreach t,$(TOP_TREE_SEEDED),$(foreach seed,1 2 3,$(eval $(call top_test,top-$(call top_name,$(t))$(if $(filter-out 1,$(seed)),-seed$(seed)),$(call top_case,$(t)),$(seed),$(top_default),$(call seed_list,$(seed),TOP_DEFAULT_TESTS)))))
$(foreach t,$(TOP_BASE),$(eval $(call top_test,top-$(call top_name,$(t)),$(call top_case,$(t)),$(call top_seed,$(t)),$(top_default),TOP_DEFAULT_TESTS)))
$(foreach t,$(TOP_SEEDED),$(foreach seed,1 2 3,$(eval $(call top_test,top-$(call top_name,$(t))$(if $(filter-out 1,$(seed)),-seed$(seed)),$(call top_case,$(t)),$(seed),$(top_default),$(call seed_list,$(seed),TOP_DEFAULT_TESTS)))))

# the minimal build; the notree runs keep the tree off with AES-256 on
$(foreach t,$(TOP_BASE),$(eval $(call top_test,top-$(call top_name,$(t))-minimal,$(call top_case,$(t)),$(call top_seed,$(t)),$(top_minimal),TOP_MINIMAL_TESTS)))
$(foreach t,$(TOP_SEEDED),$(foreach seed,1 2 3,$(eval $(call top_test,top-$(call top_name,$(t))-minimal$(if $(filter-out 1,$(seed)),-seed$(seed)),$(call top_case,$(t)),$(seed),$(top_minimal),$(call seed_list,$(seed),TOP_MINIMAL_TESTS)))))
$(foreach t,$(TOP_MINIMAL_ONLY),$(eval $(call top_test,top-$(call top_name,$(t))-minimal,$(call top_case,$(t)),$(call top_seed,$(t)),$(top_minimal),TOP_MINIMAL_TESTS)))
$(eval $(call top_test,top-xts-random-aes256-notree,xts_random,2,$(top_notree),TOP_MINIMAL_TESTS))
$(eval $(call top_test,top-perf-aes256-notree,perf,1,$(top_notree),TOP_MINIMAL_TESTS))
$(eval $(call top_test,top-hot-read-aes256-notree,hot_read,1,$(top_notree),TOP_MINIMAL_TESTS))
$(eval $(call top_test,top-long-bursts-notree,long_bursts,1,$(top_notree),TOP_MINIMAL_TESTS))

top_build = $(word 3,$(subst :, ,$(1)))
top_seeds = $($(word 4,$(subst :, ,$(1))))
regress_name = regress-$(call top_name,$(1))-$(subst small_cache,small,$(call top_build,$(1)))

$(foreach t,$(TOP_RANDOM),$(foreach seed,$(call top_seeds,$(t)),$(eval $(call top_test,$(call regress_name,$(t))-seed$(seed),$(call top_case,$(t)),$(seed),$(top_$(call top_build,$(t))),TOP_REGRESS_TESTS))))

TOP_SIM_TESTS := $(TOP_DEFAULT_TESTS) $(TOP_MINIMAL_TESTS)

# make starts the tests in list order, so the longest go first and no long
# test starts while the others are ending
TOP_LONG := top-replay-subtree-root top-lock-order-counter top-metadata-pressure \
  top-mac-buffer-retry top-mdcap-share top-dirty-evict top-sibling-miss top-mdcap-share-writes \
  top-writeback-buffer-full top-block-mac-fill top-meta-read-error top-counter-replay-subtree \
  top-mshr-starve-default top-write-verify-fail top-writeback-error top-node-tamper \
  top-sibling-miss-held top-counter-replay-block top-counter-replay-data top-mcache-thrash \
  top-counter-splice top-mac-fill-corrupt top-sweep-init-first-fail top-counter-tamper \
  top-sweep-init-first top-lanes-mixed-aes top-retry-pass-pair top-lane-turn
TOP_TESTS += $(filter $(TOP_SIM_TESTS),$(TOP_LONG)) $(filter-out $(TOP_LONG),$(TOP_SIM_TESTS))

.PHONY: top-tests regress $(addprefix test-,$(TOP_SIM_TESTS) $(TOP_REGRESS_TESTS))
top-tests: $(addprefix test-,$(TOP_SIM_TESTS))

$(TOP_DPI).so: dv/model/ang_crypto_dpi.c dv/top/ang_reg_map_dpi.c sw/ang_ime_regs.h
	@mkdir -p $(@D)
	$(CC) -O2 -fPIC -shared -I$(TOP_SVDPI_INCLUDE) -Isw -o $@ $(filter %.c,$^) -lcrypto

# A run passes only with a clean exit and the testbench's own pass line, so a
# crash, a time-out or a missing line is a failure. A run that never started
# the testbench (a build error) is marked error rather than fail, unless an
# elaboration check of the design failed, which a first-error stop ends at
# time zero.
top_verdict = status=$$?; \
  if [ $$status -eq 0 ] && grep -q '^TEST PASSED $(1)$$' $(TOP_BUILD)/$(1).log; then \
    echo pass > $(TOP_RESULTS)/$(1).result; echo "PASS $(1)"; \
  else \
    if grep -qE '^tb_top: test |^TEST |(assertion|elaboration check) .* failed' $(TOP_BUILD)/$(1).log; then echo fail; else echo error; fi > $(TOP_RESULTS)/$(1).result; \
    grep -m 20 -E '^(ERROR|TEST|measure)' $(TOP_BUILD)/$(1).log; \
    tail -n 5 $(TOP_BUILD)/$(1).log; echo "FAIL $(1) (exit $$status, log $(TOP_BUILD)/$(1).log)"; exit 1; \
  fi

top_start = mkdir -p $(TOP_RESULTS) $(TOP_BUILD); rm -f $(TOP_RESULTS)/$(1).result

test-top-random-state test-top-random-state-minimal: TOP_EXTRA = $(call sim_random_state,3,ang_top)

$(addprefix test-,$(TOP_SIM_TESTS) $(TOP_REGRESS_TESTS)): test-%: $(TOP_DPI).so
	@$(call top_start,$*)
	@echo "top test $* (simulator, $(TOP_CASE), seed $(TOP_SEED))"
	@$(call sim_run,tb_top,$(TOP_FILELIST),$(abspath $(TOP_DPI)),$(TOP_SEED),+test=$(TOP_CASE) +name=$* $(TOP_PARAMS) $(TOP_EXTRA) $(first_error)) \
	  > $(TOP_BUILD)/$*.log 2>&1; $(call top_verdict,$*)

# Verilator builds of the testbench, one per shipped build, run the top-level
# cases for coverage (dv/coverage/coverage.mk). Variables start from random
# values.
# Waived warnings:
#   DECLFILENAME  the testbench interfaces share one file
TOP_VERILATOR_FLAGS := --binary --timing --assert -Wno-fatal -Wno-DECLFILENAME \
  --x-assign unique --x-initial unique

# seeded random regression; REGRESS_ONLY narrows it to the targets that
# start with one name, for example regress-sweep-random-small
REGRESS_ONLY ?=
regress_tests = $(if $(REGRESS_ONLY),$(filter $(REGRESS_ONLY)-seed%,$(TOP_REGRESS_TESTS)),$(TOP_REGRESS_TESTS))

regress:
	@mkdir -p $(TOP_RESULTS)
	@rm -f $(addprefix $(TOP_RESULTS)/,$(addsuffix .result,$(regress_tests)))
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-,$(regress_tests))
	@sh dv/summarize.sh $(TOP_RESULTS) $(regress_tests)
