# unit tests of the tree and its metadata cache; included by dv/unit/unit.mk

TREE_FILELIST ?= dv/unit/tree/tb.f
TREE_TESTS := tree-smoke tree-random tree-random-small tree-random-state tree-random-evict \
  tree-mshr-full tree-dirty-set tree-sibling-miss tree-evict-parent tree-evict-parent-seed6 \
  tree-init-first tree-write-errors tree-write-errors-full tree-read-errors tree-replay-block \
  tree-replay-node tree-replay-subtree tree-tamper tree-mac-replay tree-attack-random \
  tree-overflow tree-range25 tree-range36 tree-range36-seed5 tree-reset tree-livelock \
  tree-mac-write-fail
TREE_TESTS += tree-init-held tree-fwb-tree-room tree-fwb-store tree-hold-mshr-wait tree-mshr-turn tree-replay-turn tree-fwb-retry \
  tree-walk-turn tree-context-turn tree-fwb-retry-busy
TREE_TESTS += tree-owner-evict-mshr tree-owner-evict-context tree-turn-order
TREE_TESTS += tree-deep-set tree-deep-set-small
TREE_TESTS += tree-mac-claim tree-mac-claim-heavy
TREE_TESTS += tree-mac-claim-heavy-seed7
TREE_TESTS += tree-mac-pin tree-install-hold tree-restart-install tree-init-pair
TREE_TESTS += tree-token-turn tree-mac-fill-hold tree-restart-install-long
UNIT_TESTS += $(TREE_TESTS)

.PHONY: tree-tests $(addprefix test-,$(TREE_TESTS))
tree-tests: $(addprefix test-,$(TREE_TESTS))

# Seeds, cache sizes and ranges. The attack and error tests use a 4 KiB cache,
# so that a few hundred operations on other pages evict every line of a path.
# A 32 MiB range has two nodes in its top level, and 64 GiB has eight levels in
# memory.
TREE_SMALL := tree-random-small tree-dirty-set tree-evict-parent tree-evict-parent-seed6 tree-livelock \
  tree-mac-write-fail
TREE_SMALL += tree-init-held tree-fwb-tree-room tree-fwb-store tree-replay-turn tree-fwb-retry tree-fwb-retry-busy
TREE_SMALL += tree-mac-claim tree-mac-claim-heavy tree-mac-claim-heavy-seed7 tree-mac-pin
TREE_SMALL += tree-mac-fill-hold
TREE_4K := tree-random-evict tree-sibling-miss tree-init-first tree-write-errors \
  tree-write-errors-full tree-read-errors tree-replay-block tree-replay-node tree-replay-subtree \
  tree-tamper tree-mac-replay tree-attack-random
TREE_4K += tree-hold-mshr-wait tree-mshr-turn tree-walk-turn
TREE_4K += tree-owner-evict-mshr tree-owner-evict-context tree-turn-order

TREE_SEED = 1
test-tree-random test-tree-overflow test-tree-tamper: TREE_SEED = 2
test-tree-random-state: TREE_SEED = 3
test-tree-range36-seed5: TREE_SEED = 5
test-tree-evict-parent-seed6: TREE_SEED = 6
test-tree-mac-claim-heavy-seed7: TREE_SEED = 7
$(addprefix test-,$(TREE_SMALL)): TREE_PARAMS = -GMcacheKiB=1
$(addprefix test-,$(TREE_4K)): TREE_PARAMS = -GMcacheKiB=4
test-tree-range36 test-tree-range36-seed5: TREE_PARAMS = -GRangeLog2=36 -GMcacheKiB=4
test-tree-deep-set: TREE_PARAMS = -GRangeLog2=36 -GMcacheKiB=4
test-tree-deep-set-small test-tree-install-hold test-tree-restart-install test-tree-token-turn \
  test-tree-restart-install-long: TREE_PARAMS = -GRangeLog2=36 -GMcacheKiB=1
test-tree-range25: TREE_PARAMS = -GRangeLog2=25 -GMcacheKiB=4
test-tree-random-state: TREE_EXTRA = $(call sim_random_state,3,ang_tree)

$(addprefix test-,$(TREE_TESTS)): test-%: $(UNIT_DPI).so
	@$(call unit_start,$*)
	@echo "unit test $* (simulator, seed $(TREE_SEED))"
	@timeout $(UNIT_TIMEOUT) $(call sim_run,tb_ang_tree,$(TREE_FILELIST),$(abspath $(UNIT_DPI)),$(TREE_SEED),+test_name=$* $(TREE_PARAMS) $(TREE_EXTRA) $(first_error)) \
	  > $(UNIT_BUILD)/$*.log 2>&1; $(call unit_verdict,$*)

# The Verilator build, which line and branch coverage will use, runs random
# traffic with eviction on a 4 KiB cache. Build and run take about five
# minutes, so it runs with the other Verilator builds, outside the per-landing
# tests.
COVERAGE_TESTS += tree-random-verilator

.PHONY: test-tree-random-verilator
test-tree-random-verilator: UNIT_OPT = -O1
test-tree-random-verilator: $(UNIT_DPI).so
	@$(call unit_start,tree-random-verilator)
	@echo "unit test tree-random-verilator (Verilator)"
	@{ timeout $(UNIT_TIMEOUT) $(VERILATOR) $(UNIT_VERILATOR_FLAGS) --top-module tb_ang_tree -f $(TREE_FILELIST) \
	    -GMcacheKiB=4 --Mdir $(UNIT_BUILD)/tree-random-verilator.obj -o tb_ang_tree \
	    -LDFLAGS "$(abspath $(UNIT_DPI).so) -lcrypto" && \
	  timeout $(UNIT_TIMEOUT) $(UNIT_BUILD)/tree-random-verilator.obj/tb_ang_tree +verilator+seed+1 \
	    +verilator+rand+reset+2 +test_name=tree-random-verilator; } > $(UNIT_BUILD)/tree-random-verilator.log 2>&1; \
	  $(call unit_verdict,tree-random-verilator)
