# =============================================================================
# Makefile : lint, test, elab and the flows outside CI
# =============================================================================

include tools/tools.mk

RTL_F      := rtl/lzp.f
RTL_FILES  := $(shell cat $(RTL_F))
BUILD      := build
UNIT_TESTS :=

include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/top/top.mk

.PHONY: all lint test elab model

all: lint test elab

test: $(UNIT_TESTS) $(TOP_TESTS)
