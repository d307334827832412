# =============================================================================
# formal.mk : SymbiYosys proofs of ring order and key isolation
# =============================================================================

SBY          ?= sby
FORMAL_BUILD := $(BUILD)/formal
FORMAL_ABS   := $(abspath $(FORMAL_BUILD))
FORMAL_SBY   := $(sort $(filter-out formal/mutant_%.sby,$(wildcard formal/*.sby)))
FORMAL_RUNS  := $(addprefix formal-,$(patsubst formal/%.sby,%,$(FORMAL_SBY)))

# Planted bugs against the original. The quick ones also run in make formal.
MUTANT_SBY   := $(sort $(wildcard formal/mutant_*.sby))
MUTANT_NAMES := $(patsubst formal/%.sby,%,$(MUTANT_SBY))
MUTANT_RUNS  := $(addprefix formal-,$(MUTANT_NAMES))
MUTANT_QUICK := mutant_m21

FORMAL_NAMES := $(patsubst formal/%.sby,%,$(FORMAL_SBY)) $(MUTANT_QUICK)

# one target per proof, which records its status and never fails, so that
# the planted-bug verdicts can wait for one proof without a second run of it
PROOF_RUNS   := $(addprefix formal-run-,$(FORMAL_NAMES) $(filter-out $(MUTANT_QUICK),$(MUTANT_NAMES)))

.PHONY: formal formal-ci formal-check formal-mutant-copies formal-mutants $(FORMAL_RUNS) $(MUTANT_RUNS) $(PROOF_RUNS)
FORMAL_TARGETS += formal

# sby takes its file list relative to the working directory, so it runs in
# formal/. A mutant copy is named through FORMAL_BUILD, which sby expands in
# the file list. Only PASS counts, and FAIL, ERROR, UNKNOWN or a missing
# status fails the target.
define formal_run
cd formal && FORMAL_BUILD=$(FORMAL_ABS) $(SBY) -f -d $(FORMAL_ABS)/$(1) $(1).sby \
  > $(FORMAL_ABS)/$(1).log 2>&1
endef

define formal_status
status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$(1)/status 2>/dev/null); \
  echo "formal: $(1) $${status:-ERROR} (log $(FORMAL_BUILD)/$(1).log)"; \
  test "$$status" = PASS
endef

formal-check:
	@command -v $(SBY) > /dev/null || { echo "formal: $(SBY) not found"; exit 1; }
	@test -n "$(FORMAL_SBY)" || { echo "formal: no proof found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)

# The mutant copy is written from its row of mutants.tsv, with the module
# renamed, under the name that the proof's script reads.
define mutant_copy
python3 formal/mutant_copy.py $(shell echo $(1) | sed 's/mutant_//' | tr a-z A-Z) \
  $(FORMAL_BUILD)/$(shell sed -n 's/^read_slang.* \(lzp_[a-z0-9_]*_mutant\.sv\).*/\1/p' formal/$(1).sby)
endef

formal-mutant-copies: formal-check
	@$(foreach n,$(MUTANT_NAMES),$(if $(shell grep -l '_mutant\.sv' formal/$(n).sby),$(call mutant_copy,$(n)) &&) ) true

$(PROOF_RUNS): formal-run-%: formal-check formal-mutant-copies
	-@$(call formal_run,$*)

# every proof as its own job, one engine each
formal: $(addprefix formal-run-,$(FORMAL_NAMES))
	@failed=0; \
	  $(foreach n,$(FORMAL_NAMES),{ $(call formal_status,$(n)); } || failed=1;) \
	  test $$failed = 0 && echo "formal: passed"

# CI leaves the planted-bug proofs to make mutants-ci, which runs one only
# when its row runs.
FORMAL_CI := $(filter-out $(MUTANT_NAMES),$(FORMAL_NAMES))

formal-ci: $(addprefix formal-run-,$(FORMAL_CI))
	@failed=0; \
	  $(foreach n,$(FORMAL_CI),{ $(call formal_status,$(n)); } || failed=1;) \
	  test $$failed = 0 && echo "formal: passed"

# one proof
$(FORMAL_RUNS) $(MUTANT_RUNS): formal-%: formal-run-%
	@$(call formal_status,$*)

formal-mutants: $(MUTANT_RUNS)

# the long-product feed of lzp_bn: fetches of A in time, the words fed, and
# the cases that the two proofs cover
BN_FEED_NAMES := bn_feed bn_feed_data bn_feed_cover

.PHONY: formal-bn
formal-bn: $(addprefix formal-run-,$(BN_FEED_NAMES))
	@failed=0; \
	  $(foreach n,$(BN_FEED_NAMES),{ $(call formal_status,$(n)); } || failed=1;) \
	  test $$failed = 0 && echo "formal: bn feed passed"
