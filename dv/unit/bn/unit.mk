# =============================================================================
# unit.mk : long-integer unit test
# =============================================================================

BN_BUILD := $(BUILD)/bn
BN_RTL   := rtl/lzp_pkg.sv rtl/lzp_ram_tiles.sv rtl/lzp_ram_1rw.sv rtl/lzp_bn_groups.sv \
            rtl/lzp_bn_key.sv rtl/lzp_bn_hazard.sv rtl/lzp_bn_mem.sv \
            rtl/lzp_bn_exec.sv rtl/lzp_bn_feed.sv rtl/lzp_bn.sv dv/unit/bn/bn_tb_top.sv

.PHONY: test-bn
UNIT_TESTS += test-bn

test-bn:
	rm -rf $(BN_BUILD)
	$(SIM) $(SIM_FLAGS) --top-module bn_tb_top -Mdir $(BN_BUILD) -CFLAGS "-I$(CURDIR)/dv/common" \
	  $(BN_RTL) dv/unit/bn/bn_tb.cpp -o bn_tb -LDFLAGS "-lgmp -lcrypto"
	$(BN_BUILD)/bn_tb +verilator+rand+reset+2 +verilator+seed+17
