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

.PHONY: all lint test elab ci release-checks

all: lint test elab

test: $(UNIT_TESTS) $(TOP_TESTS) $(MODEL_TESTS)

# ---------------------------------------------------------------------------
# CI and release
# ---------------------------------------------------------------------------

# CI runs each case at most once. The coverage build is built with
# assertions and fails on a failing case, so the unit tests (but
# test-seq-long and test-seq-rtl), the default top-level cases (but the
# random stress) and the shorter long-integer cases run only there. The
# simulator runs the random stress, the CI share of the other top-level
# lists, the sequencer's cases on the RTL datapath and its long fields, and
# the planted bugs of the units changed since the last full run of the table.
CI_SIM   := test-top-stress-ci test-top-long-ci test-seq-rtl test-seq-long test-top-long-int-ci \
            test-const-ci $(MODEL_TESTS)

# Every check of CI runs under one job server, which the run scripts also
# draw their cases from. Make starts prerequisites in the order given, so the
# longest chains come first: the coverage builds and runs (the long-integer
# cases there take about three times their simulator time), the long-integer
# cases with their constant-count pairs, the long top-level cases, the
# sequencer's long fields and the planted bugs.
CI_FIRST := coverage test-top-long-int-ci test-top-long-ci test-seq-rtl test-top-stress-ci \
            test-seq-long mutants-ci test-const-ci

ci: $(CI_FIRST) lint elab formal-ci mutants-ci coverage $(CI_SIM)

# What CI leaves out, at every release: every unit test and every top-level
# list under the simulator, every long-integer case, every constant-count
# pair at 200 jobs and every row of the planted-bug table. The pairs of
# test-top-long-int-full at 2 jobs are left out here, because
# test-const-long-int runs them at 200 into the same logs, and test-const is
# left out for test-const-full.
release-checks: LONG_INT_PAIRS = 0
release-checks: $(UNIT_TESTS) test-top test-top-long test-top-long-int-full test-const-full test-const-long-int mutants

# Verilator and slang on both shipped builds (simulation models and macros),
# the formatter, which must leave every RTL file as it is, and the group table
lint: groups-check
	$(VERILATOR_LINT) --top-module lzp_top lint/waivers.vlt $(RTL_FILES)
	$(VERILATOR_LINT) --top-module lzp_top -DSYNTHESIS lint/waivers.vlt $(MACROS) $(RTL_FILES)
	$(SLANG) --top lzp_top $(RTL_FILES)
	$(SLANG) --top lzp_top -DSYNTHESIS $(MACROS) $(RTL_FILES)
	$(VERIBLE_FORMAT) --flagfile=lint/verible.flags --verify --inplace $(RTL_FILES)
	@echo "lint: passed"

# named-group table of lzp_bn, from the installed OpenSSL's primes
GROUPS_GEN := sw/gen_groups.py
GROUPS_SV  := rtl/lzp_bn_groups.sv

groups:
	python3 $(GROUPS_GEN) --out $(GROUPS_SV)

# The generator's output in the build folder must equal the committed table.
groups-check:
	@mkdir -p $(BUILD)/groups
	python3 $(GROUPS_GEN) --out $(BUILD)/groups/lzp_bn_groups.sv
	diff -u $(GROUPS_SV) $(BUILD)/groups/lzp_bn_groups.sv
	@echo "groups-check: passed"

.PHONY: groups groups-check

# quick build check, used before a mutant's test
lint-verilator:
	$(VERILATOR_LINT) -Wno-fatal --top-module lzp_top lint/waivers.vlt $(RTL_FILES)

.PHONY: lint-verilator
