BUILD_DIR ?= build

RUMUR ?= rumur
MODEL_CC ?= cc
MODEL_THREADS ?= 2
MODEL_TIMEOUT ?= 900

model_source_dir := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
model_build_dir := $(BUILD_DIR)/model
model_names := protocol pipeline

# deadlock is checked by the liveness property of each model, because the
# attacker and the arrivals keep some rule enabled in every state
model_rumur_flags := --threads $(MODEL_THREADS) --deadlock-detection off --pack-state off
model_cflags := -O2 -mcx16

.PHONY: model $(addprefix model-,$(model_names))

model: $(addprefix model-,$(model_names))

$(model_build_dir):
	mkdir -p $@

$(model_build_dir)/%.c: $(model_source_dir)/%.m | $(model_build_dir)
	$(RUMUR) $(model_rumur_flags) --output $@ $<

$(model_build_dir)/%.bin: $(model_build_dir)/%.c
	$(MODEL_CC) $(model_cflags) -o $@ $< -lpthread

.SECONDARY: $(foreach name,$(model_names),$(model_build_dir)/$(name).c $(model_build_dir)/$(name).bin)

# a run that is cut off by the time limit, or that ends without the
# verifier's own all-clear line, fails
$(addprefix model-,$(model_names)): model-%: $(model_build_dir)/%.bin
	@echo "model $*: running, log in $(model_build_dir)/$*.log"
	@start=$$(date +%s); \
	timeout $(MODEL_TIMEOUT) $< > $(model_build_dir)/$*.log 2>&1; \
	status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); \
	grep -E 'cover ".*" (hit|not hit)' $(model_build_dir)/$*.log; \
	grep -A2 'State Space Explored' $(model_build_dir)/$*.log | tail -n 1; \
	if [ $$status -eq 124 ]; then \
	  echo "model $*: FAIL, cut off after $(MODEL_TIMEOUT) s"; exit 1; \
	fi; \
	if [ $$status -ne 0 ] || ! grep -q 'No error found' $(model_build_dir)/$*.log; then \
	  tail -n 80 $(model_build_dir)/$*.log; \
	  echo "model $*: FAIL (exit $$status) after $$elapsed s"; exit 1; \
	fi; \
	echo "model $*: PASS in $$elapsed s"
