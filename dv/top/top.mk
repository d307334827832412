# =============================================================================
# top.mk : top-level testbench build and run
# =============================================================================

TOP_DIR     := dv/top
TOP_BUILD   := $(BUILD)/top
TOP_OBJ     := $(TOP_BUILD)/$(SIMULATOR)
TOP_BIN     := $(TOP_OBJ)/lzp_top_tb
TOP_SOURCES := $(abspath $(wildcard $(TOP_DIR)/tb/*.cpp $(TOP_DIR)/model/*.cpp))
TOP_HEADERS := $(wildcard $(TOP_DIR)/tb/*.h $(TOP_DIR)/model/*.h) sw/lzp_regs.h
TOP_RTL     := $(RTL_FILES) $(TOP_DIR)/lzp_tb_top.sv
TOP_KNOWN   := $(TOP_DIR)/known_issues.txt
TOP_JOBS    ?= 4
TOP_CFLAGS  := -CFLAGS "-I$(CURDIR)/$(TOP_DIR) -I$(CURDIR)/$(TOP_DIR)/tb -I$(CURDIR)/sw" -LDFLAGS "-lcrypto -lgmp"

# The fault injector's forces slow every case, so by default the fault cases
# run from a second build that has it. TOP_FAULT_SEPARATE=0 puts it in the
# one build, which the coverage runs use to avoid a second long build.
TOP_FAULT_SEPARATE ?= 1
ifeq ($(TOP_FAULT_SEPARATE),1)
TOP_FAULT_OBJ := $(TOP_OBJ)-fault
TOP_FAULT_BIN := $(TOP_FAULT_OBJ)/lzp_top_tb
TOP_MAIN_DEFS :=
else
TOP_FAULT_BIN := $(TOP_BIN)
TOP_MAIN_DEFS := -DLZP_FAULT_INJECT
endif

TOP_TESTS += test-top test-top-long

.PHONY: test-top test-top-long top-build top-cycles

top-build: $(TOP_BIN) $(TOP_FAULT_BIN)
	@:

$(TOP_BIN): $(TOP_RTL) $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_DIR)/top.mk
	@mkdir -p $(TOP_BUILD)
	$(SIM) $(SIM_FLAGS) $(TOP_MAIN_DEFS) --top-module lzp_tb_top -Mdir $(TOP_OBJ) -o lzp_top_tb \
	  $(TOP_CFLAGS) $(TOP_RTL) $(TOP_SOURCES)

ifeq ($(TOP_FAULT_SEPARATE),1)
$(TOP_FAULT_BIN): $(TOP_RTL) $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_DIR)/top.mk
	@mkdir -p $(TOP_BUILD)
	$(SIM) $(SIM_FLAGS) -DLZP_FAULT_INJECT --top-module lzp_tb_top -Mdir $(TOP_FAULT_OBJ) -o lzp_top_tb \
	  $(TOP_CFLAGS) $(TOP_RTL) $(TOP_SOURCES)
endif

# Each test makes the build in its own recipe, under a lock that the tests
# share, so that its cases start as soon as the build is done. With the build
# as a prerequisite, make would first start every later target of its call.
TOP_LOCKED_BUILD = mkdir -p $(TOP_BUILD) && flock $(TOP_BUILD)/build.lock $(MAKE) --no-print-directory top-build

# TOP_DEFAULT_SKIP names default cases that a run leaves out (the coverage
# run leaves out the random stress, which test-top-stress-ci runs in CI).
TOP_DEFAULT_SKIP ?=
TOP_STRESS_CI    := stress_short_1 stress_short_2 stress_short_3

test-top:
	+@$(TOP_LOCKED_BUILD)
	@TOP_SKIP="$(TOP_DEFAULT_SKIP)" TOP_JOBS=$(TOP_JOBS) \
	  bash $(TOP_DIR)/run_top.sh $(TOP_BIN) default $(TOP_KNOWN) $(TOP_OBJ) $(TOP_FAULT_BIN)

.PHONY: test-top-stress-ci

test-top-stress-ci:
	+@$(TOP_LOCKED_BUILD)
	@TOP_ONLY="$(TOP_STRESS_CI)" TOP_JOBS=$(TOP_JOBS) \
	  bash $(TOP_DIR)/run_top.sh $(TOP_BIN) default $(TOP_KNOWN) $(TOP_OBJ) $(TOP_FAULT_BIN)

test-top-long:
	+@$(TOP_LOCKED_BUILD)
	@TOP_JOBS=$(TOP_JOBS) bash $(TOP_DIR)/run_top.sh $(TOP_BIN) long $(TOP_KNOWN) $(TOP_OBJ) $(TOP_FAULT_BIN)

# ---------------------------------------------------------------------------
# CI share of the long cases
# ---------------------------------------------------------------------------

# CI leaves out the long cases that repeat, on a wider field or for longer,
# what the cases it runs check: the long random stress, the P-521 scalar
# edges (those of P-256 and secp128r2 run, and test-seq-long runs the P-521
# edges on the sequencer), the 200-job count of cycles_constant_200 (the
# constant-count pairs of sect163k1 run at 200 jobs) and the P-521 figures
# but SIGN, whose target it checks. test-top-long runs them all.
TOP_LONG_CI_OUT := stress_long_1 stress_long_2 stress_long_3 \
                   scalar_edges_secp521r1_memory scalar_edges_secp521r1_slot \
                   scalar_edges_secp521r1_ecdh scalar_edges_secp521r1_sign \
                   cycles_constant_200 cycles_prime_ops_secp521r1 cycles_ecdh_keygen_secp521r1 \
                   cycles_verify_secp521r1

.PHONY: test-top-long-ci

test-top-long-ci:
	+@$(TOP_LOCKED_BUILD)
	@TOP_SKIP="$(TOP_LONG_CI_OUT)" TOP_JOBS=$(TOP_JOBS) \
	  bash $(TOP_DIR)/run_top.sh $(TOP_BIN) long $(TOP_KNOWN) $(TOP_OBJ) $(TOP_FAULT_BIN)

TOP_RULE := =============================================================================

# The cycles of every passed case, and of one job of every constant-count
# case, which order the runs longest first. A case without a log keeps its
# figure from the list, and a name the testbench no longer has is dropped.
TOP_CASE_LOGS  = $(wildcard $(TOP_OBJ)/logs/*.log)
TOP_CONST_LOGS = $(wildcard $(TOP_OBJ)/logs-const/*.log)

top-cycles:
	@test -n "$(TOP_CASE_LOGS)$(TOP_CONST_LOGS)" || { echo "top-cycles: no logs in $(TOP_OBJ)"; exit 1; }
	@$(TOP_BIN) +list=all > $(TOP_BUILD)/cases.txt || { echo "top-cycles: the testbench could not list its cases"; exit 1; }
	@{ test -z "$(TOP_CASE_LOGS)" || sed -n 's/^PASS \([a-z0-9_]*\) (\([0-9]*\) cycles.*/\1 \2/p' $(TOP_CASE_LOGS); \
	  test -z "$(TOP_CONST_LOGS)" || awk 'FNR == 1 { jobs = 0 } $$1 == "constant" { for (i = 1; i < NF; i++) if ($$i == "jobs") jobs = $$(i + 1) } \
	    /^PASS const_/ && jobs > 0 { n = substr($$3, 2) / jobs; if (n > best[$$2]) best[$$2] = n } \
	    END { for (name in best) printf "%s %.0f\n", name, best[name] }' $(TOP_CONST_LOGS); } > $(TOP_BUILD)/cycles-new.txt
	@{ echo "# $(TOP_RULE)"; echo "# case_cycles.txt : cycles of each case, for the run order"; echo "# $(TOP_RULE)"; \
	  echo; echo "# written by make top-cycles from the logs of make test-top test-top-long test-top-long-int test-const"; \
	  awk 'FILENAME == ARGV[1] { new[$$1] = $$2; next } FILENAME == ARGV[2] { if (NF == 2 && $$1 !~ /^#/) old[$$1] = $$2; next } \
	    $$1 in new { print $$1, new[$$1]; next } $$1 in old { print $$1, old[$$1] }' \
	    $(TOP_BUILD)/cycles-new.txt $(TOP_DIR)/case_cycles.txt $(TOP_BUILD)/cases.txt | LC_ALL=C sort; \
	} > $(TOP_BUILD)/case_cycles.txt && mv $(TOP_BUILD)/case_cycles.txt $(TOP_DIR)/case_cycles.txt
	@echo "top-cycles: $$(grep -c '^[a-z]' $(TOP_DIR)/case_cycles.txt) cases in $(TOP_DIR)/case_cycles.txt, $$(wc -l < $(TOP_BUILD)/cycles-new.txt) from logs"

# ---------------------------------------------------------------------------
# Equal cycle counts of secret-scalar programs
# ---------------------------------------------------------------------------

CONST_SLICES  ?= 8
CONST_JOBS    ?= 200
CONST_RUN      = TOP_JOBS=$(CONST_SLICES) bash $(TOP_DIR)/run_const.sh $(TOP_BIN) $(TOP_OBJ)

# test-const runs the cheap pairs at 200 jobs and the rest at CONST_CI_SHORT jobs.
CONST_CI_FULL  := const_sect163k1_keygen const_sect163k1_sign const_sect163k1_pmul \
                  const_sect163k1_ecdh const_sect163k1_ecdh_cofactor
CONST_CI_SHORT ?= 2

TOP_TESTS += test-const

.PHONY: test-const test-const-full

test-const:
	+@$(TOP_LOCKED_BUILD)
	@$(CONST_RUN) $(CONST_JOBS) $(CONST_SLICES) $(CONST_CI_FULL)
	@$(CONST_RUN) $(CONST_CI_SHORT) $(CONST_CI_SHORT) \
	  $$($(TOP_BIN) +list=const | grep -vx $(addprefix -e ,$(CONST_CI_FULL)))

# CI runs one pair of each program class: the five binary-curve programs on
# sect163k1 at CONST_JOBS, then the five prime-curve programs on secp128r2
# and X25519 at CONST_CI_SHORT jobs in as many processes. The other curves
# run the same programs, and test-const and test-const-full run their pairs.
CONST_CI_PAIRS := const_secp128r2_keygen const_secp128r2_sign const_secp128r2_pmul \
                  const_secp128r2_ecdh const_secp128r2_ecdh_cofactor const_curve25519_x25519

.PHONY: test-const-ci

test-const-ci:
	+@$(TOP_LOCKED_BUILD)
	@status=0; \
	  $(CONST_RUN) $(CONST_JOBS) $(CONST_SLICES) $(CONST_CI_FULL) || status=1; \
	  $(CONST_RUN) $(CONST_CI_SHORT) $(CONST_CI_SHORT) $(CONST_CI_PAIRS) || status=1; \
	  exit $$status

# every pair at 200 jobs, outside CI; CONST_CASES names a subset
CONST_CASES   ?=
test-const-full:
	+@$(TOP_LOCKED_BUILD)
	@$(CONST_RUN) $(CONST_JOBS) $(CONST_SLICES) \
	  $(if $(CONST_CASES),$(CONST_CASES),$$($(TOP_BIN) +list=const))

# ---------------------------------------------------------------------------
# Long-integer programs (interface specification, section 12)
# ---------------------------------------------------------------------------

# test-top-long-int runs every long-int case but those of LONG_INT_SLOW, then
# the two constant-count pairs at LONG_INT_CONST_JOBS jobs in as many
# processes. A name in LONG_INT_SLOW that the list does not hold fails the
# run. test-top-long-int-full runs every case and the same pairs, outside CI,
# and test-const-long-int runs the pairs at CONST_JOBS (200) in CONST_SLICES.
# The coverage runs set LONG_INT_PAIRS=0 and run the cases alone.
LONG_INT_SLOW       := modexp_2048 modexp_3072 modexp_4096 modexp_4096_exp_full modexp_pub_3072 modexp_pub_4096
LONG_INT_CONST_JOBS ?= 2
LONG_INT_PAIRS      ?= 1

TOP_TESTS += test-top-long-int

.PHONY: test-top-long-int test-top-long-int-ci test-top-long-int-full test-const-long-int

LONG_INT_RUN = status=0; \
	TOP_ONLY="$(LONG_INT_ONLY)" TOP_SKIP="$(LONG_INT_SKIP)" TOP_JOBS=$(TOP_JOBS) \
	  bash $(TOP_DIR)/run_top.sh $(TOP_BIN) long-int $(TOP_KNOWN) $(TOP_OBJ) || status=1; \
	$(if $(filter 1,$(LONG_INT_PAIRS)),$(CONST_RUN) $(LONG_INT_CONST_JOBS) $(LONG_INT_CONST_JOBS) \
	  $$($(TOP_BIN) +list=long-int-const) || status=1;) \
	exit $$status

test-top-long-int: LONG_INT_SKIP = $(LONG_INT_SLOW)
test-top-long-int:
	+@$(TOP_LOCKED_BUILD)
	@$(LONG_INT_RUN)

# CI runs each long-integer case at most once. The coverage runs take the
# shorter ones, and test-top-long-int-ci those that the coverage runs leave
# out (COV_LONG_INT_SKIP in coverage.mk) but the longest, and the two pairs.
LONG_INT_CI_OUT := $(LONG_INT_SLOW) modexp_corner_values

test-top-long-int-ci: LONG_INT_ONLY = $(filter-out $(LONG_INT_CI_OUT),$(COV_LONG_INT_SKIP))
test-top-long-int-ci:
	@test -n "$(LONG_INT_ONLY)" || { echo "top: no long-integer case for CI"; echo "top: 0 passed, 1 failed"; exit 1; }
	+@$(TOP_LOCKED_BUILD)
	@$(LONG_INT_RUN)

test-top-long-int-full: LONG_INT_SKIP =
test-top-long-int-full:
	+@$(TOP_LOCKED_BUILD)
	@$(LONG_INT_RUN)

test-const-long-int:
	+@$(TOP_LOCKED_BUILD)
	@$(CONST_RUN) $(CONST_JOBS) $(CONST_SLICES) $$($(TOP_BIN) +list=long-int-const)

# the four P-521 pairs at 200 jobs, outside CI (2 hours and 21 minutes on 8 cores)
CONST_P521    := const_secp521r1_sign const_secp521r1_ecdh const_secp521r1_pmul const_secp521r1_keygen

.PHONY: test-const-p521

test-const-p521:
	+@$(TOP_LOCKED_BUILD)
	@$(CONST_RUN) $(CONST_JOBS) $(CONST_SLICES) $(CONST_P521)

# ---------------------------------------------------------------------------
# Key objects: RSA and FFDH at their longer lengths
# ---------------------------------------------------------------------------

# test-top-long-key runs the long-key list (RSA from 2,048 bits up, FFDH at
# 3,072 and 4,096 bits), whose cases take up to about 25 M cycles each. The
# short RSA and FFDH cases are in the default list. test-const-keys runs the
# equal-count sets of RSA-2048 CRT, RSA-2048 private and FFDH-2048 at
# CONST_JOBS keys and inputs each, outside CI. A set that the testbench lacks
# fails the run.
CONST_KEYS := const_rsa_crt_2048 const_rsa_priv_2048 const_ffdh_2048

TOP_TESTS += test-top-long-key

.PHONY: test-top-long-key test-const-keys

test-top-long-key:
	+@$(TOP_LOCKED_BUILD)
	@TOP_JOBS=$(TOP_JOBS) bash $(TOP_DIR)/run_top.sh $(TOP_BIN) long-key $(TOP_KNOWN) $(TOP_OBJ)

test-const-keys:
	+@$(TOP_LOCKED_BUILD)
	@$(CONST_RUN) $(CONST_JOBS) $(CONST_SLICES) $(CONST_KEYS)

# ---------------------------------------------------------------------------
# Simulation speed
# ---------------------------------------------------------------------------

# One job of the MODEXP pair, as test-const-long-int runs 400 of them, outside
# CI. The figure is user and system CPU time, which a loaded machine inflates
# less than wall time.
TOP_SPEED_CASE := const_modexp_2048
TOP_SPEED_LOG  := $(TOP_BUILD)/speed.log

.PHONY: top-speed

top-speed:
	+@$(TOP_LOCKED_BUILD)
	@bash -c 'TIMEFORMAT="%3U %3S"; { time $(TOP_BIN) +test=$(TOP_SPEED_CASE) +jobs=1 \
	  +verilator+rand+reset+2 +verilator+seed+7 > $(TOP_SPEED_LOG) 2>&1; } 2> $(TOP_SPEED_LOG).time' \
	  || { tail -3 $(TOP_SPEED_LOG); echo "top-speed: $(TOP_SPEED_CASE) failed"; exit 1; }
	@cycles=$$(sed -n 's/^PASS $(TOP_SPEED_CASE) (\([0-9]*\) cycles.*/\1/p' $(TOP_SPEED_LOG)); \
	  read user system < $(TOP_SPEED_LOG).time; \
	  test -n "$$cycles" -a -n "$$system" || { echo "top-speed: no PASS line or time in $(TOP_SPEED_LOG)"; exit 1; }; \
	  awk -v c=$$cycles -v u=$$user -v s=$$system 'BEGIN { printf "top-speed: $(TOP_SPEED_CASE) +jobs=1, %d cycles in %.1f CPU seconds, %.0f cycles per second\n", c, u + s, c / (u + s) }'
