# =============================================================================
# model.mk : model checking of the ring protocol
# =============================================================================

MODEL_BUILD   := $(BUILD)/model
MODEL_CC      ?= cc
MODEL_CFLAGS  := -O2 -mcx16
MODEL_TIMEOUT ?= 300

# run name and the constants it switches off
MODEL_RUNS    := ring_full ring_abort ring_plain cplmem
MODEL_OFF_ring_full  := LIVE_ON
MODEL_OFF_ring_abort := RESET_ON CPL_ERROR_ON JOB_LOAD
MODEL_OFF_ring_plain := ABORT_ON RESET_ON CPL_ERROR_ON JOB_LOAD
MODEL_OFF_cplmem     :=
MODEL_SRC_ring_full  := model/ring.m
MODEL_SRC_ring_abort := model/ring.m
MODEL_SRC_ring_plain := model/ring.m
MODEL_SRC_cplmem     := model/cplmem.m

.PHONY: model model-tool $(addprefix model-,$(MODEL_RUNS))

model: $(addprefix model-,$(MODEL_RUNS))
	@echo "model: $(words $(MODEL_RUNS)) passed, 0 failed"

model-tool:
	@command -v rumur >/dev/null || { echo "model: rumur not found (apt package rumur)"; exit 1; }
	@mkdir -p $(MODEL_BUILD)

# A run passes only on exit status 0 and the verifier's own no-error line.
$(addprefix model-,$(MODEL_RUNS)): model-%: model-tool
	@sed -e '' $(foreach c,$(MODEL_OFF_$*),-e 's/^\(  $(c) *: \)true;/\1false;/') \
	  $(MODEL_SRC_$*) > $(MODEL_BUILD)/$*.m
	@for c in $(MODEL_OFF_$*); do \
	  grep -q "^  $$c *: false;" $(MODEL_BUILD)/$*.m || { echo "model: $*: constant $$c not found"; exit 1; }; \
	done
	@rumur --output $(MODEL_BUILD)/$*.c $(MODEL_BUILD)/$*.m > $(MODEL_BUILD)/$*.gen.log 2>&1 || { cat $(MODEL_BUILD)/$*.gen.log; exit 1; }
	@$(MODEL_CC) $(MODEL_CFLAGS) -o $(MODEL_BUILD)/$* $(MODEL_BUILD)/$*.c -lpthread
	@timeout $(MODEL_TIMEOUT) $(MODEL_BUILD)/$* > $(MODEL_BUILD)/$*.log 2>&1; status=$$?; \
	if [ $$status -eq 124 ]; then echo "model: $*: timed out after $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ $$status -ne 0 ] || ! grep -q "No error found" $(MODEL_BUILD)/$*.log; then \
	  grep -v "^	 thread\|liveness constraints proved" $(MODEL_BUILD)/$*.log | tail -60; \
	  echo "model: $*: failed, log in $(MODEL_BUILD)/$*.log"; exit 1; \
	fi; \
	grep -A2 "State Space Explored" $(MODEL_BUILD)/$*.log | sed -n 3p | sed "s/^[[:space:]]*/model: $*: /"
