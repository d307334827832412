# =============================================================================
# Makefile : lint, test, elab and the flows outside CI
# =============================================================================

include tools/tools.mk

RTL_F      := rtl/lzp.f
RTL_FILES  := $(shell cat $(RTL_F))
MACROS     := $(wildcard syn/macros/*.sv)
BUILD      := build
UNIT_TESTS :=
TOP_TESTS  :=

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/top/top.mk
-include model/model.mk
-include dv/mutants/mutants.mk
include formal/formal.mk
include dv/coverage/coverage.mk

.PHONY: all lint test elab

all: lint test elab

test: $(UNIT_TESTS) $(TOP_TESTS)

# Verilator and slang on both shipped builds: simulation models and macros
lint:
	$(VERILATOR_LINT) --top-module lzp_top lint/waivers.vlt $(RTL_FILES)
	$(VERILATOR_LINT) --top-module lzp_top -DSYNTHESIS lint/waivers.vlt $(MACROS) $(RTL_FILES)
	$(SLANG) --top lzp_top $(RTL_FILES)
	$(SLANG) --top lzp_top -DSYNTHESIS $(MACROS) $(RTL_FILES)
	@echo "lint: passed"

# quick build check, used before a mutant's test
lint-verilator:
	$(VERILATOR_LINT) -Wno-fatal --top-module lzp_top lint/waivers.vlt $(RTL_FILES)

.PHONY: lint-verilator
