# =============================================================================
# ladder.mk : co-Z ladder hand-over check on small curves
# =============================================================================

LADDER_BUILD  := $(BUILD)/model
LADDER_BIN    := $(LADDER_BUILD)/coz_ladder_check
LADDER_CURVES := dv/tests/cases/coz_curves.txt

# A model test, kept out of UNIT_TESTS because the coverage runs expect RTL
# coverage data from every unit test.
MODEL_TESTS += test-coz-ladder

.PHONY: test-coz-ladder coz-curves

$(LADDER_BIN): dv/top/model/ladder.cpp dv/top/model/ladder.h dv/top/model/check/coz_ladder_check.cpp
	@mkdir -p $(LADDER_BUILD)
	$(CXX) -O2 -std=c++17 -Wall -Wextra -Idv/top/model -o $@ \
	  dv/top/model/ladder.cpp dv/top/model/check/coz_ladder_check.cpp

test-coz-ladder: $(LADDER_BIN) $(LADDER_CURVES)
	$(LADDER_BIN) $(LADDER_CURVES)

# rewrites the curve list, outside CI
coz-curves:
	python3 dv/top/model/check/gen_coz_curves.py -o $(LADDER_CURVES)
