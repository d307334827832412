# =============================================================================
# mutants.mk : planted-bug runs
# =============================================================================

MUTANT_RECORD  := $(BUILD)/mutants/outcomes.tsv
MUTANT_FULL    := $(BUILD)/mutants/full.tsv
MUTATE         := python3 dv/mutants/mutate.py
# A planted-bug run ends at its first failing check and the harnesses' cycle
# watchdogs end a hang, so the limit is only a guard against a stuck process.
MUTANT_TIMEOUT ?= 5400
# MUTANT_ONLY="M02 M11" runs those rows only, whether or not their unit changed
MUTANT_ONLY    ?=
MUTANT_PICK     = $(if $(MUTANT_ONLY),--only $(MUTANT_ONLY))
MUTANT_RUN      = $(MUTATE) run --jobs 4 --timeout $(MUTANT_TIMEOUT) --build $(BUILD) --no-report
# proofs that rows of proved.tsv rely on
MUTANT_PROOFS  := $(addprefix formal-run-,$(sort $(shell tail -n +2 dv/mutants/proved.tsv | cut -f2)))

.PHONY: mutants-draw mutants-runs mutants-ci mutants-list mutants-full-runs mutants mutants-record

mutants-draw:
	$(MUTATE) draw

# ---------------------------------------------------------------------------
# Rows of the units changed since the last full run (CI)
# ---------------------------------------------------------------------------

# The runs take their slots from make's job server and hold no proof, so they
# start at once. The verdicts wait for the proofs of proved.tsv.
mutants-runs:
	@mkdir -p $(dir $(MUTANT_RECORD)) && rm -f $(MUTANT_RECORD)
	$(MUTANT_RUN) --changed --record $(MUTANT_RECORD) $(MUTANT_PICK)

mutants-list:
	@$(MUTATE) list --changed $(MUTANT_PICK)

# The proofs of the rows that run are found only when make reaches this
# target, so other goals never read the record or hash the RTL.
.SECONDEXPANSION:
mutants-ci: mutants-runs $$(shell $(MUTATE) proofs --changed $(MUTANT_PICK))
	$(MUTATE) report --record $(MUTANT_RECORD) --build $(BUILD) $(MUTANT_PICK)

# ---------------------------------------------------------------------------
# Every row of the table (release)
# ---------------------------------------------------------------------------

mutants-full-runs:
	@mkdir -p $(dir $(MUTANT_FULL)) && rm -f $(MUTANT_FULL)
	$(MUTANT_RUN) --full --record $(MUTANT_FULL) $(MUTANT_PICK)

mutants: mutants-full-runs $(MUTANT_PROOFS)
	$(MUTATE) report --full --record $(MUTANT_FULL) --build $(BUILD) $(MUTANT_PICK)

# baseline.txt from the last make mutants, which must have run every row and passed
mutants-record:
	$(MUTATE) record --record $(MUTANT_FULL) --build $(BUILD)
