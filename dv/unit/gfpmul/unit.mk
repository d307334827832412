# =============================================================================
# unit.mk : unit test of the Montgomery multiplier
# =============================================================================

GFPMUL_BUILD := $(BUILD)/gfpmul/$(SIMULATOR)
GFPMUL_RTL   := rtl/lzp_pkg.sv \
                rtl/lzp_gfpmul_array.sv \
                rtl/lzp_gfpmul_mul64.sv \
                rtl/lzp_gfpmul_mullo.sv \
                rtl/lzp_gfpmul_final.sv \
                rtl/lzp_gfpmul_long_pkg.sv \
                rtl/lzp_gfpmul_long_context.sv \
                rtl/lzp_gfpmul_long_lanes.sv \
                rtl/lzp_gfpmul_long_acc.sv \
                rtl/lzp_gfpmul_long_digit.sv \
                rtl/lzp_gfpmul_long_final.sv \
                rtl/lzp_gfpmul_long.sv \
                rtl/lzp_gfpmul.sv \
                dv/unit/gfpmul/tb_gfpmul.sv
GFPMUL_CPP   := dv/unit/gfpmul/tb_gfpmul.cpp
GFPMUL_SEED  := 7

.PHONY: test-gfpmul
UNIT_TESTS += test-gfpmul

test-gfpmul:
	@mkdir -p $(GFPMUL_BUILD)
	$(SIM) $(SIM_FLAGS) --top-module tb_gfpmul -Mdir $(GFPMUL_BUILD) -o Vtb_gfpmul -CFLAGS "-I$(CURDIR)/dv/common" \
		$(GFPMUL_RTL) $(abspath $(GFPMUL_CPP)) -LDFLAGS "-lcrypto"
	$(GFPMUL_BUILD)/Vtb_gfpmul +verilator+rand+reset+2 +verilator+seed+$(GFPMUL_SEED)

# long mode, against GMP
GFPMUL_LONG_BUILD := $(BUILD)/gfpmul_long/$(SIMULATOR)
GFPMUL_LONG_RTL   := $(filter-out dv/unit/gfpmul/tb_gfpmul.sv,$(GFPMUL_RTL)) \
                     dv/unit/gfpmul/tb_gfpmul_long.sv
GFPMUL_LONG_CPP   := dv/unit/gfpmul/tb_gfpmul_long.cpp

.PHONY: test-gfpmul-long
UNIT_TESTS += test-gfpmul-long

test-gfpmul-long:
	@mkdir -p $(GFPMUL_LONG_BUILD)
	$(SIM) $(SIM_FLAGS) --top-module tb_gfpmul_long -Mdir $(GFPMUL_LONG_BUILD) -o Vtb_gfpmul_long \
		-CFLAGS "-I$(CURDIR)/dv/common" $(GFPMUL_LONG_RTL) $(abspath $(GFPMUL_LONG_CPP)) \
		-LDFLAGS "-lgmpxx -lgmp"
	$(GFPMUL_LONG_BUILD)/Vtb_gfpmul_long +verilator+rand+reset+2 +verilator+seed+$(GFPMUL_SEED)
