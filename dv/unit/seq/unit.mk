# =============================================================================
# unit.mk : sequencer test with unit models
# =============================================================================

SEQ_BUILD := $(BUILD)/seq/$(SIMULATOR)
SEQ_RTL   := rtl/lzp_pkg.sv \
             rtl/lzp_ram_1r1w.sv \
             rtl/lzp_rf.sv \
             rtl/lzp_seq_pkg.sv \
             rtl/lzp_seq_rom_pkg.sv \
             rtl/lzp_seq_rom_curve.sv \
             rtl/lzp_seq_rom_shared.sv \
             rtl/lzp_seq_rom_binary.sv \
             rtl/lzp_seq_rom_prime.sv \
             rtl/lzp_seq_rom_sign.sv \
             rtl/lzp_seq_rom_verify.sv \
             rtl/lzp_seq_rom_mont.sv \
             rtl/lzp_seq_rom_long.sv \
             rtl/lzp_seq_rom.sv \
             rtl/lzp_seq_scalar.sv \
             rtl/lzp_seq_ctrl.sv \
             rtl/lzp_seq_length.sv \
             rtl/lzp_seq_issue.sv \
             rtl/lzp_seq.sv \
             dv/unit/seq/seq_tb_top.sv
SEQ_CPP   := dv/unit/seq/seq_tb.cpp dv/unit/seq/seq_models.cpp
SEQ_SEED  := 1
# SEQ_ARGS=+verify runs the curve loads and the VERIFY cases only, in every part
SEQ_ARGS  ?=

SEQ_BIN   := $(SEQ_BUILD)/Vseq_tb_top

# The cases run as parts, one process each, so that they run side by side
# under make -j. Every part run alone loads the curves it uses. The parts are
# listed longest first, as measured in make coverage and make test-seq-long,
# and the long parts are the P-384 and P-521 cases of the model build.
SEQ_PARTS      := p256-edges secp128r2-edges prime-loads p256-edges-slots p256-edges-draws \
                  p256-ops secp128r2-verify verify-283 secp128r2-ops p256-verify \
                  p256-verify-special secp128r2-draws binary-ops x25519 p256-sign verify-163 \
                  binary-keys binary-rules jitter admission
SEQ_LONG_PARTS := p521-edges p521-edges-slots p521-edges-draws p521-sign long-loads
SEQ_HEADERS    := $(wildcard dv/unit/seq/*.h dv/common/*.h)

# Each test builds and then runs its parts from one recipe, whose sub-make
# takes the parts' slots from the job server. With the parts as prerequisites
# of the test, make would start every later target of its call before the
# parts whose build had just ended. The build is locked, because test-seq and
# test-seq-long share it.
seq_run_parts = mkdir -p $(dir $1) && flock $1.lock $(MAKE) --no-print-directory $2 && \
  $(MAKE) --no-print-directory -o $2 $3

# A part of the testbench that the list leaves out would never run.
seq_parts_check = parts="$$($1 +list_parts $2 | LC_ALL=C sort | xargs)"; \
  test "$$parts" = "$(sort $3)" || { echo "seq: the testbench has the parts $$parts, unit.mk lists $(sort $3)"; exit 1; }

# ---------------------------------------------------------------------------
# Model build
# ---------------------------------------------------------------------------

SEQ_RUNS       := $(addprefix test-seq.,$(SEQ_PARTS))
SEQ_LONG_RUNS  := $(addprefix test-seq-long.,$(SEQ_LONG_PARTS))

UNIT_TESTS += test-seq

.PHONY: test-seq test-seq.build $(SEQ_RUNS)

$(SEQ_BIN): $(SEQ_RTL) $(SEQ_CPP) $(SEQ_HEADERS) dv/unit/seq/unit.mk
	@mkdir -p $(SEQ_BUILD)
	$(SIM) $(SIM_FLAGS) --top-module seq_tb_top -Mdir $(SEQ_BUILD) -o Vseq_tb_top \
	  -CFLAGS "-I$(CURDIR)/dv/common -I$(CURDIR)/dv/unit/seq" $(SEQ_RTL) $(SEQ_CPP) -LDFLAGS "-lcrypto"

test-seq.build: $(SEQ_BIN)
	@$(call seq_parts_check,$(SEQ_BIN),,$(SEQ_PARTS))
	@$(call seq_parts_check,$(SEQ_BIN),+long_fields,$(SEQ_LONG_PARTS))

$(SEQ_RUNS): test-seq.%: test-seq.build
	$(SEQ_BIN) +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED) +part=$* $(SEQ_ARGS)

test-seq:
	+@$(call seq_run_parts,$(SEQ_BUILD),test-seq.build,$(SEQ_RUNS))

# The P-384 and P-521 cases of the model build run apart from test-seq, which
# every planted bug of the sequencer runs, because they take most of its time.
# They run from the same build.
UNIT_TESTS += test-seq-long

.PHONY: test-seq-long $(SEQ_LONG_RUNS)

$(SEQ_LONG_RUNS): test-seq-long.%: test-seq.build
	$(SEQ_BIN) +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED) +long_fields +part=$*

test-seq-long:
	+@$(call seq_run_parts,$(SEQ_BUILD),test-seq.build,$(SEQ_LONG_RUNS))

# ---------------------------------------------------------------------------
# Datapath units as RTL, DMA and curve table as models
# ---------------------------------------------------------------------------

SEQ_RTL_BUILD := $(BUILD)/seq/$(SIMULATOR)_rtl
SEQ_RTL_BIN   := $(SEQ_RTL_BUILD)/Vseq_tb_top
SEQ_RTL_RUNS  := $(addprefix test-seq-rtl.,$(SEQ_PARTS))
# The unit file lists come from the units' own fragments, included before this
# one, so the build follows their submodules.
seq_uniq      = $(if $1,$(firstword $1) $(call seq_uniq,$(filter-out $(firstword $1),$1)))
SEQ_UNITS_RTL  = $(call seq_uniq,$(filter-out rtl/lzp_pkg.sv $(SEQ_RTL),$(filter rtl/%, \
                 $(ALU_RTL) $(GF2MUL_RTL) $(GFPMUL_RTL) $(INV_RTL) $(RAND_RTL) $(KS_RTL))))

UNIT_TESTS += test-seq-rtl

.PHONY: test-seq-rtl test-seq-rtl.build $(SEQ_RTL_RUNS)

$(SEQ_RTL_BIN): $(SEQ_RTL) $(SEQ_UNITS_RTL) $(SEQ_CPP) $(SEQ_HEADERS) dv/unit/seq/unit.mk
	@mkdir -p $(SEQ_RTL_BUILD)
	@test -n "$(SEQ_UNITS_RTL)" || { echo "seq: unit file lists missing"; exit 1; }
	$(SIM) $(SIM_FLAGS) --top-module seq_tb_top -Mdir $(SEQ_RTL_BUILD) -o Vseq_tb_top \
	  +define+SEQ_RTL -CFLAGS "-I$(CURDIR)/dv/common -I$(CURDIR)/dv/unit/seq -DSEQ_RTL" \
	  $(filter-out dv/%,$(SEQ_RTL)) $(SEQ_UNITS_RTL) dv/unit/seq/seq_tb_top.sv \
	  $(SEQ_CPP) -LDFLAGS "-lcrypto"

test-seq-rtl.build: $(SEQ_RTL_BIN)
	@$(call seq_parts_check,$(SEQ_RTL_BIN),,$(SEQ_PARTS))

$(SEQ_RTL_RUNS): test-seq-rtl.%: test-seq-rtl.build
	$(SEQ_RTL_BIN) +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED) +part=$* $(SEQ_ARGS)

# SEQ_ARGS=+verify_curves measures VERIFY on the long fields, in one process
ifeq ($(filter +verify_curves,$(SEQ_ARGS)),)
test-seq-rtl:
	+@$(call seq_run_parts,$(SEQ_RTL_BUILD),test-seq-rtl.build,$(SEQ_RTL_RUNS))
else
test-seq-rtl: test-seq-rtl.build
	$(SEQ_RTL_BIN) +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED) $(SEQ_ARGS)
endif

# The same with the curve table as RTL. It runs every case of test-seq-rtl a
# second time, so it is left out of UNIT_TESTS to keep the test target short.
SEQ_CTAB_BUILD := $(BUILD)/seq/$(SIMULATOR)_ctab
SEQ_CTAB_RTL    = $(filter-out $(SEQ_RTL) $(SEQ_UNITS_RTL),$(filter rtl/%,$(CT_RTL)))

.PHONY: test-seq-ctab

test-seq-ctab:
	@mkdir -p $(SEQ_CTAB_BUILD)
	@test -n "$(SEQ_UNITS_RTL)" || { echo "seq: unit file lists missing"; exit 1; }
	$(SIM) $(SIM_FLAGS) --top-module seq_tb_top -Mdir $(SEQ_CTAB_BUILD) -o Vseq_tb_top \
	  +define+SEQ_RTL +define+SEQ_RTL_CTAB \
	  -CFLAGS "-I$(CURDIR)/dv/common -I$(CURDIR)/dv/unit/seq -DSEQ_RTL -DSEQ_RTL_CTAB" \
	  $(filter-out dv/%,$(SEQ_RTL)) $(SEQ_UNITS_RTL) $(SEQ_CTAB_RTL) dv/unit/seq/seq_tb_top.sv \
	  $(SEQ_CPP) -LDFLAGS "-lcrypto"
	$(SEQ_CTAB_BUILD)/Vseq_tb_top +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED) $(SEQ_ARGS)

# ---------------------------------------------------------------------------
# Long-integer programs with the long-integer unit and multiplier as RTL
# ---------------------------------------------------------------------------

# Transfers and the entropy word are modelled at the bnmem transfer port, so
# the cycle counts printed hold for that model's fixed memory timing.
# SEQ_MODEXP_ARGS=+large=1 runs MODEXP 2,048 with PRIME and the 4,096-bit jobs
# in place of the other cases.
SEQ_MODEXP_BUILD := $(BUILD)/seq/$(SIMULATOR)_modexp
SEQ_MODEXP_BIN   := $(SEQ_MODEXP_BUILD)/Vmodexp_tb_top
SEQ_MODEXP_RTL    = $(filter-out dv/%,$(SEQ_RTL)) \
                    $(filter-out rtl/lzp_pkg.sv dv/%,$(BN_RTL)) \
                    $(filter-out rtl/lzp_pkg.sv dv/%,$(GFPMUL_RTL)) \
                    dv/unit/seq/modexp_tb_top.sv
SEQ_MODEXP_ARGS  ?=

.PHONY: test-seq-modexp
UNIT_TESTS += test-seq-modexp

$(SEQ_MODEXP_BIN): $(SEQ_MODEXP_RTL) dv/unit/seq/modexp_tb.cpp $(SEQ_HEADERS) dv/unit/seq/unit.mk
	@mkdir -p $(SEQ_MODEXP_BUILD)
	$(SIM) $(SIM_FLAGS) --top-module modexp_tb_top -Mdir $(SEQ_MODEXP_BUILD) -o Vmodexp_tb_top \
	  -CFLAGS "-I$(CURDIR)/dv/common" $(SEQ_MODEXP_RTL) $(abspath dv/unit/seq/modexp_tb.cpp) \
	  -LDFLAGS "-lgmpxx -lgmp"

test-seq-modexp: $(SEQ_MODEXP_BIN)
	$(SEQ_MODEXP_BIN) +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED) $(SEQ_MODEXP_ARGS)
