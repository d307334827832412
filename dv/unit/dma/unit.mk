# =============================================================================
# unit.mk : lzp_dma unit test
# =============================================================================

DMA_BUILD := $(BUILD)/dma/$(SIMULATOR)
DMA_SEED  ?= 1
DMA_RTL   := rtl/lzp_pkg.sv rtl/lzp_dma_pkg.sv rtl/lzp_dma_read.sv rtl/lzp_dma_write.sv rtl/lzp_dma_bn.sv rtl/lzp_dma.sv dv/unit/dma/lzp_dma_tb.sv
DMA_TB    := dv/unit/dma/tb_dma.cpp

.PHONY: test-dma

$(DMA_BUILD)/Vlzp_dma_tb: $(DMA_RTL) $(DMA_TB) dv/unit/dma/axi_memory.h dv/common/lzp_harness.h
	@mkdir -p $(DMA_BUILD)
	$(SIM) $(SIM_FLAGS) --top-module lzp_dma_tb --Mdir $(DMA_BUILD) \
	  -CFLAGS "-I$(CURDIR)/dv/unit/dma -I$(CURDIR)/dv/common" $(DMA_RTL) $(CURDIR)/$(DMA_TB)

test-dma: $(DMA_BUILD)/Vlzp_dma_tb
	$(DMA_BUILD)/Vlzp_dma_tb +verilator+rand+reset+2 +verilator+seed+$(DMA_SEED) +seed=$(DMA_SEED)

UNIT_TESTS += test-dma
