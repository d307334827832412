# =============================================================================
# formal.mk : SymbiYosys proofs of ring order and key isolation
# =============================================================================

SBY          ?= sby
FORMAL_BUILD := $(BUILD)/formal
FORMAL_SBY   := $(sort $(wildcard formal/*.sby))
FORMAL_NAMES := $(patsubst formal/%.sby,%,$(FORMAL_SBY))
FORMAL_RUNS  := $(addprefix formal-,$(FORMAL_NAMES))

.PHONY: formal formal-check $(FORMAL_RUNS)
FORMAL_TARGETS += formal

# sby takes its file list relative to the working directory, so it runs in
# formal/. Only PASS counts, and FAIL, ERROR, UNKNOWN or a missing status
# fails the target.
define formal_run
cd formal && $(SBY) -f -d $(CURDIR)/$(FORMAL_BUILD)/$(1) $(1).sby \
  > $(CURDIR)/$(FORMAL_BUILD)/$(1).log 2>&1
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

# all proofs at once, one engine each
formal: formal-check
	@$(foreach n,$(FORMAL_NAMES),( $(call formal_run,$(n)) ) & ) wait
	@failed=0; \
	  $(foreach n,$(FORMAL_NAMES),{ $(call formal_status,$(n)); } || failed=1;) \
	  test $$failed = 0 && echo "formal: passed"

# one proof
$(FORMAL_RUNS): formal-%: formal-check
	@$(call formal_run,$*)
	@$(call formal_status,$*)
