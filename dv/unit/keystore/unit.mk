# =============================================================================
# unit.mk : keystore unit test
# =============================================================================

KS_BUILD := $(BUILD)/keystore
# split the generated model so the C++ compile runs in parallel
KS_SPLIT := --output-split 3000 --output-split-cfuncs 300
KS_RTL   := rtl/lzp_pkg.sv rtl/lzp_ram_1rw.sv rtl/lzp_keystore_load.sv rtl/lzp_keystore_span.sv rtl/lzp_keystore.sv \
            dv/unit/keystore/ks_tb_top.sv
# isolation checker, the simulation form of the key-isolation proof
KS_RTL   += formal/keystore_sva.sv

.PHONY: test-keystore
UNIT_TESTS += test-keystore

test-keystore:
	rm -rf $(KS_BUILD)
	$(SIM) $(SIM_FLAGS) $(KS_SPLIT) --top-module ks_tb_top -Mdir $(KS_BUILD) -CFLAGS "-I$(CURDIR)/dv/common" \
	  $(KS_RTL) dv/unit/keystore/ks_tb.cpp -o ks_tb
	$(KS_BUILD)/ks_tb +verilator+rand+reset+2 +verilator+seed+12
