# =============================================================================
# coverage.mk : line and branch coverage of the RTL with Verilator
# =============================================================================

COV_MK         := $(lastword $(MAKEFILE_LIST))
COV_BUILD      := $(BUILD)/coverage
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_HOOK       := $(abspath dv/coverage/cov_hook.cpp)
COV_LONGEST    := test-top-long-int test-top test-seq
# The long and constant-count top-level cases share the top-level build and add
# no lines of their own, and neither does the long sequencer run, so they are
# left out to avoid two builds of one binary at once and to save time. The
# sequencer's cases on the RTL datapath took a third of the CPU time of CI
# with coverage, and the three short random stress cases a tenth, and in the
# run of 2026-12-22 neither reached a line or cover point that no other run
# reached, so CI runs both under the simulator instead. The
# long-integer cases of CI run in the top-level build without their
# constant-count pairs (LONG_INT_PAIRS=0 below).
COV_ALL         = $(filter-out test-top-long test-const,$(TOP_TESTS)) \
                  $(filter-out test-seq-long test-seq-rtl,$(UNIT_TESTS))
COV_TOP        := test-top test-top-long-int
# The longer long-integer cases run about three times slower with coverage,
# so the coverage runs leave them out and count only the others. CI runs
# all of them but modexp_corner_values under the simulator
# (test-top-long-int-ci in top.mk).
COV_LONG_INT_SKIP := modexp_1024 modexp_bus_error_33_beats modexp_then_point_mul modexp_pub_2048 \
                     modexp_corner_values modexp_count_rule modexp_length_edges modexp_blinding_words
COV_TESTS      ?= $(foreach test,$(COV_LONGEST),$(filter $(test),$(COV_ALL))) $(filter-out $(COV_LONGEST),$(COV_ALL))
COV_COMMA      := ,

# A test with parts is built once and run as one process per part, each with
# its own data folder (test-seq-rtl.jitter), so that its cases run side by side.
COV_PARTS_test-seq     := $(SEQ_PARTS)
COV_PARTS_test-seq-rtl := $(SEQ_PARTS)
COV_NAMES       = $(foreach test,$(COV_TESTS),$(or $(addprefix $(test).,$(COV_PARTS_$(test))),$(test)))

# The fragments run their binaries unchanged, so the counters are written by
# cov_hook.cpp, which the linker puts in front of two Verilator library calls.
COV_WRAP       := _ZN16VerilatedContext14executingFinalEb \
                  _ZN19VerilatedCovContext5writeERKNSt7__cxx1112basic_stringIcSt11char_traitsIcESaIcEEE
# Verilator runs the model's make without the -j of --build, which left the
# coverage builds compiling one file at a time, so -MAKEFLAGS passes -j4.
COV_SIM        := verilator --coverage-line --coverage-user $(COV_HOOK) -MAKEFLAGS -j4 \
                  -LDFLAGS "$(addprefix -Wl$(COV_COMMA)--wrap=,$(COV_WRAP))"

.PHONY: coverage

# ---------------------------------------------------------------------------
# Whole flow
# ---------------------------------------------------------------------------

# The runs are made by this file alone, given the list on the command line,
# so the list is complete whatever the order of the includes.
coverage:
	rm -rf $(COV_BUILD)
	@$(MAKE) --no-print-directory -f $(COV_MK) BUILD=$(BUILD) COV_RUN_NAMES='$(COV_NAMES)' \
	  LONG_INT_SLOW='$(LONG_INT_SLOW)' TOP_STRESS_CI='$(TOP_STRESS_CI)' coverage-builds
	@$(MAKE) --no-print-directory -f $(COV_MK) BUILD=$(BUILD) COV_RUN_NAMES='$(COV_NAMES)' \
	  LONG_INT_SLOW='$(LONG_INT_SLOW)' TOP_STRESS_CI='$(TOP_STRESS_CI)' coverage-runs
	python3 dv/coverage/report.py --build $(COV_BUILD) --exclusions $(COV_EXCLUSIONS) \
	  --rtl $(RTL_F) $(COV_NAMES)

# ---------------------------------------------------------------------------
# One run per test
# ---------------------------------------------------------------------------

# A failing test is recorded in its .rc file and the others still run.
# Verilator makes only the last folder of -Mdir, and a fragment that removes
# its build folder may not make it again, so the unit folders are made here.
COV_RUNS   := $(addprefix coverage-,$(COV_RUN_NAMES))
COV_PARTS  := $(foreach name,$(COV_RUN_NAMES),$(if $(findstring .,$(name)),$(name)))
COV_DIRS   := $(addprefix $(COV_BUILD)/,data logs top $(notdir $(wildcard dv/unit/*)))
COV_MAKE    = $(MAKE) --no-print-directory SIMULATOR=verilator BUILD=$(COV_BUILD) SIM='$(COV_SIM)' \
              TOP_FAULT_SEPARATE=0 LONG_INT_PAIRS=0 LONG_INT_SLOW='$(LONG_INT_SLOW) $(COV_LONG_INT_SKIP)' \
              TOP_DEFAULT_SKIP='$(TOP_STRESS_CI)'

# The builds that several runs wait for (each test with parts, and the
# top-level testbench of COV_TOP) are made first, in a make call of their own.
# Within one call make would start the short runs behind them before the parts
# whose build has just ended.
COV_BUILT  := $(addsuffix .build,$(sort $(basename $(COV_PARTS)))) \
              $(if $(filter $(COV_TOP),$(COV_RUN_NAMES)),top-build)
COV_BUILDS := $(addprefix coverage-build-,$(COV_BUILT))

.PHONY: coverage-builds $(COV_BUILDS) $(COV_RUNS)

coverage-builds: $(COV_BUILDS)

$(COV_BUILDS): coverage-build-%:
	@mkdir -p $(COV_DIRS)
	@echo "coverage: building $*"
	@$(COV_MAKE) $* > $(COV_BUILD)/logs/$*.log 2>&1; echo $$? > $(COV_BUILD)/logs/$*.rc
	@echo "coverage: $* exit code $$(cat $(COV_BUILD)/logs/$*.rc)"

# This file runs alone under -f, so the slow list comes from the command line
# of the coverage target, and a run without it would take the slow cases in.
coverage-runs: $(COV_RUNS)
ifeq ($(strip $(LONG_INT_SLOW)),)
$(COV_RUNS): coverage-no-slow-list
coverage-no-slow-list:
	@echo "coverage: LONG_INT_SLOW is empty, so the slow long-integer cases would run with coverage"; exit 1
endif

# A part whose build failed fails without a run. A part takes its build as
# done (-o), so that parts running side by side never build it again.
$(COV_RUNS): coverage-%:
	@rm -rf $(COV_BUILD)/data/$* && mkdir -p $(COV_DIRS) $(COV_BUILD)/data/$*
	@echo "coverage: $(if $(findstring .,$*),running,building and running) $*"
	@if $(if $(findstring .,$*),test "$$(cat $(COV_BUILD)/logs/$(basename $*).build.rc)" = 0,true); then \
	  LZP_COVERAGE_DIR=$(abspath $(COV_BUILD)/data/$*) \
	  $(COV_MAKE) $(if $(findstring .,$*),-o $(basename $*).build) $* > $(COV_BUILD)/logs/$*.log 2>&1; \
	  echo $$? > $(COV_BUILD)/logs/$*.rc; \
	else \
	  echo "build of $(basename $*) failed, see $(COV_BUILD)/logs/$(basename $*).build.log" > $(COV_BUILD)/logs/$*.log; \
	  echo 1 > $(COV_BUILD)/logs/$*.rc; \
	fi
	@echo "coverage: $* exit code $$(cat $(COV_BUILD)/logs/$*.rc), $$(tail -n 1 $(COV_BUILD)/logs/$*.log)"
