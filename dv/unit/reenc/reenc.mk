# re-encryption unit testbench, included at the end of dv/unit/unit.mk

REENC_TESTS := reenc-seed1 reenc-seed2
UNIT_TESTS += $(REENC_TESTS)

.PHONY: $(addprefix test-,$(REENC_TESTS))

# both seeds start the unit from random register values before its first reset
test-reenc-seed1: REENC_SEED = 1
test-reenc-seed2: REENC_SEED = 2

$(addprefix test-,$(REENC_TESTS)): test-%:
	@$(call unit_start,$*)
	@echo "unit test $* (simulator, seed $(REENC_SEED), random initial state)"
	@timeout $(UNIT_TIMEOUT) $(call sim_run,tb_ang_reenc,dv/unit/reenc/tb.f,,$(REENC_SEED),+test_name=$* $(call sim_random_state,$(REENC_SEED),ang_reenc) $(first_error)) \
	  > $(UNIT_BUILD)/$*.log 2>&1; $(call unit_verdict,$*)
