# =============================================================================
# Makefile : lint, test, elab and the flows outside CI
# =============================================================================

include tools/tools.mk

RTL_F       := rtl/lzp.f
RTL_FILES   := $(shell cat $(RTL_F))
MACROS      := $(wildcard syn/macros/*.sv)
BUILD       := build
UNIT_TESTS  :=
TOP_TESTS   :=
MODEL_TESTS :=

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/top/top.mk
include dv/top/model/ladder.mk
-include model/model.mk
-include dv/mutants/mutants.mk
include formal/formal.mk
include pnr/pnr.mk
include tools/pnr.mk
include tools/gate.mk
include dv/coverage/coverage.mk

.PHONY: all lint test elab ci

all: lint test elab

test: $(UNIT_TESTS) $(TOP_TESTS) $(MODEL_TESTS)

# Every check of CI under one job server, which the run scripts also draw
# their cases from. Make starts prerequisites in the order given, so the
# longest chains come first: the coverage builds and runs (the long-integer
# cases there take about three times their simulator time), the long-integer
# cases with their constant-count pairs, which run after them, the long
# top-level cases, the sequencer tests and the planted bugs.
CI_FIRST := coverage test-top-long-int test-top-long test-seq-long test-seq-rtl test-seq mutants-ci \
            test-const test-top

ci: $(CI_FIRST) lint test elab formal mutants-ci coverage

# Verilator and slang on both shipped builds (simulation models and macros),
# and the formatter, which must leave every RTL file as it is
lint:
	$(VERILATOR_LINT) --top-module lzp_top lint/waivers.vlt $(RTL_FILES)
	$(VERILATOR_LINT) --top-module lzp_top -DSYNTHESIS lint/waivers.vlt $(MACROS) $(RTL_FILES)
	$(SLANG) --top lzp_top $(RTL_FILES)
	$(SLANG) --top lzp_top -DSYNTHESIS $(MACROS) $(RTL_FILES)
	$(VERIBLE_FORMAT) --flagfile=lint/verible.flags --verify --inplace $(RTL_FILES)
	@echo "lint: passed"

# quick build check, used before a mutant's test
lint-verilator:
	$(VERILATOR_LINT) -Wno-fatal --top-module lzp_top lint/waivers.vlt $(RTL_FILES)

.PHONY: lint-verilator
