# proofs and their simulations, included after tools/tools.mk

BUILD_DIR ?= build
FORMAL_BUILD := $(BUILD_DIR)/formal
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 600
FORMAL_SIM_TIMEOUT ?= 300
FORMAL_SEEDS ?= 1 2

# proof name, sby file and task
FORMAL_RUNS := \
  fifo-depth4:fifo/fifo.sby:depth4 \
  fifo-depth3:fifo/fifo.sby:depth3 \
  fifo-cover:fifo/fifo.sby:cover \
  skid:skid/skid.sby:prove \
  skid-cover:skid/skid.sby:cover \
  rr-arb-num4:arb/arb.sby:num4 \
  rr-arb-num3:arb/arb.sby:num3 \
  rr-arb-cover:arb/arb.sby:cover \
  mem-arb:arb/arb.sby:mem \
  mem-arb-cover:arb/arb.sby:mem_cover \
  mem-id-pool:id_pool/id_pool.sby:prove \
  mem-id-pool-cover:id_pool/id_pool.sby:cover \
  front-order:front_order/front_order.sby:prove \
  front-order-cover:front_order/front_order.sby:cover \
  tracker-lock:tracker_lock/tracker_lock.sby:prove \
  tracker-lock-cover:tracker_lock/tracker_lock.sby:cover \
  tracker-rob:tracker_rob/tracker_rob.sby:prove \
  tracker-rob-cover:tracker_rob/tracker_rob.sby:cover \
  mcache-mshr:mcache_mshr/mcache_mshr.sby:prove \
  mcache-mshr-cover:mcache_mshr/mcache_mshr.sby:cover \
  tree-walk-admit:tree_walk_admit/tree_walk_admit.sby:prove \
  tree-walk-admit-cover:tree_walk_admit/tree_walk_admit.sby:cover \
  tree-exec-hold:tree_hold/tree_exec_hold.sby:prove \
  tree-exec-hold-cover:tree_hold/tree_exec_hold.sby:cover \
  tree-park-hold:tree_hold/tree_park_hold.sby:prove \
  tree-park-hold-cover:tree_hold/tree_park_hold.sby:cover \
  tree-hold-ways:tree_hold/tree_hold_ways.sby:prove \
  tree-hold-ways-cover:tree_hold/tree_hold_ways.sby:cover \
  tree-lookup-hold:tree_hold/tree_lookup_hold.sby:prove \
  tree-lookup-hold-cover:tree_hold/tree_lookup_hold.sby:cover \
  tree-owner-turn:tree_owner/tree_owner.sby:turn \
  tree-owner-wb:tree_owner/tree_owner.sby:wb \
  tree-owner-claim:tree_owner/tree_owner.sby:claim \
  tree-owner-turn-cover:tree_owner/tree_owner.sby:turn_cover \
  tree-owner-wb-cover:tree_owner/tree_owner.sby:wb_cover \
  tree-owner-claim-cover:tree_owner/tree_owner.sby:claim_cover

# sizes that a proof reads from a package, as folder, file, name and value.
# The proof runs on a copy of the sources with these values set
FORMAL_SIZES := \
  front_order:rtl/front/ang_front_pkg.sv:OrderEntries:8 \
  front_order:rtl/front/ang_front_pkg.sv:OrderCountWidth:3 \
  tracker_lock:rtl/pkg/ang_pkg.sv:LockUserEntries:4 \
  tracker_lock:rtl/pkg/ang_pkg.sv:LockWalkEntries:0 \
  tracker_lock:rtl/pkg/ang_pkg.sv:LockSweepEntries:0 \
  tracker_lock:rtl/pkg/ang_pkg.sv:LockCmdEntries:1 \
  tracker_lock:rtl/pkg/ang_pkg.sv:NumUserReads:2 \
  tracker_rob:rtl/pkg/ang_pkg.sv:RobDepth:2 \
  tracker_rob:rtl/pkg/ang_pkg.sv:DataWidth:8 \
  mcache_mshr:rtl/tree/ang_tree_pkg.sv:RangeLog2Max:15 \
  mcache_mshr:rtl/tree/ang_tree_pkg.sv:NumLevels:3 \
  mcache_mshr:rtl/tree/ang_tree_pkg.sv:NumMshrs:8 \
  mcache_mshr:rtl/tree/ang_tree_pkg.sv:MshrIdxWidth:3 \
  mcache_mshr:rtl/tree/ang_tree_pkg.sv:WalkIdxWidth:1 \
  tree_walk_admit:rtl/tree/ang_tree_pkg.sv:RangeLog2Max:16 \
  tree_walk_admit:rtl/tree/ang_tree_pkg.sv:NumMshrs:4 \
  tree_walk_admit:rtl/tree/ang_tree_pkg.sv:MshrIdxWidth:2 \
  tree_walk_admit:rtl/tree/ang_tree_pkg.sv:NumWalkSlots:2 \
  tree_walk_admit:rtl/tree/ang_tree_pkg.sv:WalkIdxWidth:1 \
  tree_hold:rtl/tree/ang_tree_pkg.sv:RangeLog2Max:16 \
  tree_hold:rtl/tree/ang_tree_pkg.sv:NumMshrs:4 \
  tree_hold:rtl/tree/ang_tree_pkg.sv:MshrIdxWidth:2 \
  tree_hold:rtl/tree/ang_tree_pkg.sv:NumWalkSlots:2 \
  tree_hold:rtl/tree/ang_tree_pkg.sv:WalkIdxWidth:1 \
  tree_hold:rtl/tree/ang_tree_pkg.sv:ParkDepth:4 \
  tree_hold:rtl/tree/ang_tree_pkg.sv:ParkIdxWidth:2

FORMAL_PROOFS := $(foreach run,$(FORMAL_RUNS),$(word 1,$(subst :, ,$(run))))
formal_sby = dv/formal/$(word 2,$(subst :, ,$(filter $(1):%,$(FORMAL_RUNS))))
formal_task = $(word 3,$(subst :, ,$(filter $(1):%,$(FORMAL_RUNS))))
formal_folder = $(word 1,$(subst /, ,$(word 2,$(subst :, ,$(filter $(1):%,$(FORMAL_RUNS))))))
formal_sizes = $(subst :, ,$(patsubst $(call formal_folder,$(1)):%,%,$(filter $(call formal_folder,$(1)):%,$(FORMAL_SIZES))))

# testbench name, file list and top module
FORMAL_BENCHES := \
  fifo:fifo/sim.f:tb_fifo \
  skid:skid/sim.f:tb_skid \
  rr-arb:arb/sim.f:tb_rr_arb \
  mem-arb:arb/mem_sim.f:tb_mem_arb \
  mem-id-pool:id_pool/sim.f:tb_mem_id_pool \
  front-order:front_order/sim.f:tb_front_order \
  tracker-lock:tracker_lock/sim.f:tb_tracker_lock \
  tracker-rob:tracker_rob/sim.f:tb_tracker_rob \
  mcache-mshr:mcache_mshr/sim.f:tb_mcache_mshr \
  tree-walk-admit:tree_walk_admit/sim.f:tb_tree_walk_admit \
  tree-hold:tree_hold/sim.f:tb_tree_hold \
  tree-owner:tree_owner/sim.f:tb_tree_owner

FORMAL_SIMS := $(foreach bench,$(FORMAL_BENCHES),$(foreach seed,$(FORMAL_SEEDS),\
  $(word 1,$(subst :, ,$(bench)))-seed$(seed)))
formal_bench = $(filter $(1):%,$(FORMAL_BENCHES))

.PHONY: formal formal-sim $(addprefix formal-,$(FORMAL_PROOFS)) $(addprefix formal-sim-,$(FORMAL_SIMS))

# only a final PASS counts. A failure, an error, an undecided proof, a
# time-out or a missing status all fail the step
formal:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.result
	-@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_PROOFS))
	@failed=0; for proof in $(FORMAL_PROOFS); do \
	  result=$$(cat $(FORMAL_BUILD)/$$proof.result 2>/dev/null || echo "MISSING 0"); \
	  set -- $$result; \
	  printf '%-8s %-20s %4s s\n' "$$1" "$$proof" "$$2"; \
	  [ "$$1" = PASS ] || failed=$$((failed + 1)); \
	done; \
	echo "formal: $$failed of $(words $(FORMAL_PROOFS)) proofs did not pass"; \
	[ $$failed -eq 0 ]

# a size that does not take is an error, so that no proof runs at a size
# other than the one listed
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$* $(FORMAL_BUILD)/$*.src $(FORMAL_BUILD)/$*.result
	@mkdir -p $(FORMAL_BUILD)/$*.src/dv
	@cp -r rtl $(FORMAL_BUILD)/$*.src/
	@cp -r dv/formal $(FORMAL_BUILD)/$*.src/dv/
	@set -- $(call formal_sizes,$*); \
	while [ $$# -ge 3 ]; do \
	  sed -i "s/\(localparam int unsigned $$2\) = [0-9]*;/\1 = $$3;/" $(FORMAL_BUILD)/$*.src/$$1; \
	  grep -q "localparam int unsigned $$2 = $$3;" $(FORMAL_BUILD)/$*.src/$$1 \
	    || { echo "ERROR 0" > $(FORMAL_BUILD)/$*.result; echo "$*: size $$2 not found in $$1"; exit 1; }; \
	  shift 3; \
	done
	@start=$$(date +%s); \
	(cd $(FORMAL_BUILD)/$*.src && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(FORMAL_BUILD))/$* \
	  $(call formal_sby,$*) $(call formal_task,$*)) > $(FORMAL_BUILD)/$*.log 2>&1; status=$$?; \
	verdict=$$(awk 'NR == 1 { print $$1 }' $(FORMAL_BUILD)/$*/status 2>/dev/null); \
	[ $$status -eq 124 ] && verdict=TIMEOUT; \
	[ -n "$$verdict" ] || verdict=ERROR; \
	[ $$status -eq 0 ] || [ "$$verdict" != PASS ] || verdict=ERROR; \
	echo "$$verdict $$(( $$(date +%s) - start ))" > $(FORMAL_BUILD)/$*.result; \
	[ "$$verdict" = PASS ]

# the same properties as concurrent assertions, on random stimulus. A run
# passes on a clean exit with its pass line
formal-sim:
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_BUILD)/*.sim-result
	-@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-sim-,$(FORMAL_SIMS))
	@failed=0; for run in $(FORMAL_SIMS); do \
	  verdict=$$(cat $(FORMAL_BUILD)/$$run.sim-result 2>/dev/null || echo MISSING); \
	  printf '%-8s %s\n' "$$verdict" "$$run"; \
	  [ "$$verdict" = PASS ] || failed=$$((failed + 1)); \
	done; \
	echo "formal-sim: $$failed of $(words $(FORMAL_SIMS)) runs did not pass"; \
	[ $$failed -eq 0 ]

$(addprefix formal-sim-,$(FORMAL_SIMS)): formal-sim-%:
	@mkdir -p $(FORMAL_BUILD)
	@bench="$(call formal_bench,$(firstword $(subst -seed, ,$*)))"; \
	set -- $$(echo "$$bench" | tr ':' ' '); \
	timeout $(FORMAL_SIM_TIMEOUT) $(call sim_run,$$3,dv/formal/$$2,,$(lastword $(subst -seed, ,$*)),) \
	  > $(FORMAL_BUILD)/$*.sim.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ] && grep -q "^TEST PASSED" $(FORMAL_BUILD)/$*.sim.log; then verdict=PASS; \
	else verdict=FAIL; grep -m 5 -E '^(ERROR|%Error)' $(FORMAL_BUILD)/$*.sim.log; fi; \
	echo $$verdict > $(FORMAL_BUILD)/$*.sim-result; \
	[ $$verdict = PASS ]
