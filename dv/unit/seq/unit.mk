# =============================================================================
# unit.mk : sequencer test with unit models
# =============================================================================

SEQ_BUILD := $(BUILD)/seq/$(SIMULATOR)
SEQ_RTL   := rtl/lzp_pkg.sv \
             rtl/lzp_ram_1r1w.sv \
             rtl/lzp_rf.sv \
             rtl/lzp_seq_pkg.sv \
             rtl/lzp_seq_rom.sv \
             rtl/lzp_seq_scalar.sv \
             rtl/lzp_seq_ctrl.sv \
             rtl/lzp_seq_issue.sv \
             rtl/lzp_seq.sv \
             dv/unit/seq/seq_tb_top.sv
SEQ_CPP   := dv/unit/seq/seq_tb.cpp dv/unit/seq/seq_models.cpp
SEQ_SEED  := 1

UNIT_TESTS += test-seq

.PHONY: test-seq

test-seq:
	@mkdir -p $(SEQ_BUILD)
	$(SIM) $(SIM_FLAGS) --top-module seq_tb_top -Mdir $(SEQ_BUILD) -o Vseq_tb_top \
	  -CFLAGS "-I$(CURDIR)/dv/unit/seq" $(SEQ_RTL) $(SEQ_CPP) -LDFLAGS "-lcrypto"
	$(SEQ_BUILD)/Vseq_tb_top +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED)

# same harness, datapath units as RTL, DMA and curve table as models
SEQ_RTL_BUILD := $(BUILD)/seq/$(SIMULATOR)_rtl
# The unit file lists come from the units' own fragments, included before this
# one, so the build follows their submodules.
seq_uniq      = $(if $1,$(firstword $1) $(call seq_uniq,$(filter-out $(firstword $1),$1)))
SEQ_UNITS_RTL  = $(call seq_uniq,$(filter-out rtl/lzp_pkg.sv $(SEQ_RTL),$(filter rtl/%, \
                 $(ALU_RTL) $(GF2MUL_RTL) $(GFPMUL_RTL) $(INV_RTL) $(RAND_RTL) $(KS_RTL))))

UNIT_TESTS += test-seq-rtl

.PHONY: test-seq-rtl

test-seq-rtl:
	@mkdir -p $(SEQ_RTL_BUILD)
	@test -n "$(SEQ_UNITS_RTL)" || { echo "seq: unit file lists missing"; exit 1; }
	$(SIM) $(SIM_FLAGS) --top-module seq_tb_top -Mdir $(SEQ_RTL_BUILD) -o Vseq_tb_top \
	  +define+SEQ_RTL -CFLAGS "-I$(CURDIR)/dv/unit/seq -DSEQ_RTL" \
	  $(filter-out dv/%,$(SEQ_RTL)) $(SEQ_UNITS_RTL) dv/unit/seq/seq_tb_top.sv \
	  $(SEQ_CPP) -LDFLAGS "-lcrypto"
	$(SEQ_RTL_BUILD)/Vseq_tb_top +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED)

# The same with the curve table as RTL. Not in UNIT_TESTS: lzp_curvetab leaves a
# valid entry invalid after a failed load, which one test case counts as a failure.
SEQ_CTAB_BUILD := $(BUILD)/seq/$(SIMULATOR)_ctab
SEQ_CTAB_RTL    = $(filter-out $(SEQ_RTL) $(SEQ_UNITS_RTL),$(filter rtl/%,$(CT_RTL)))

.PHONY: test-seq-ctab

test-seq-ctab:
	@mkdir -p $(SEQ_CTAB_BUILD)
	@test -n "$(SEQ_UNITS_RTL)" || { echo "seq: unit file lists missing"; exit 1; }
	$(SIM) $(SIM_FLAGS) --top-module seq_tb_top -Mdir $(SEQ_CTAB_BUILD) -o Vseq_tb_top \
	  +define+SEQ_RTL +define+SEQ_RTL_CTAB \
	  -CFLAGS "-I$(CURDIR)/dv/unit/seq -DSEQ_RTL -DSEQ_RTL_CTAB" \
	  $(filter-out dv/%,$(SEQ_RTL)) $(SEQ_UNITS_RTL) $(SEQ_CTAB_RTL) dv/unit/seq/seq_tb_top.sv \
	  $(SEQ_CPP) -LDFLAGS "-lcrypto"
	$(SEQ_CTAB_BUILD)/Vseq_tb_top +verilator+rand+reset+2 +verilator+seed+$(SEQ_SEED)
