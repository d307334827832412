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

TOP_TESTS += test-top test-top-long

.PHONY: test-top test-top-long top-build

top-build: $(TOP_BIN)

$(TOP_BIN): $(TOP_RTL) $(TOP_SOURCES) $(TOP_HEADERS) $(TOP_DIR)/top.mk
	@mkdir -p $(TOP_BUILD)
	$(SIM) $(SIM_FLAGS) --top-module lzp_tb_top -Mdir $(TOP_OBJ) -o lzp_top_tb \
	  -CFLAGS "-I$(CURDIR)/$(TOP_DIR) -I$(CURDIR)/$(TOP_DIR)/tb -I$(CURDIR)/sw" -LDFLAGS "-lcrypto" \
	  $(TOP_RTL) $(TOP_SOURCES)

test-top: $(TOP_BIN)
	@TOP_JOBS=$(TOP_JOBS) bash $(TOP_DIR)/run_top.sh $(TOP_BIN) default $(TOP_KNOWN) $(TOP_OBJ)

test-top-long: $(TOP_BIN)
	@TOP_JOBS=$(TOP_JOBS) bash $(TOP_DIR)/run_top.sh $(TOP_BIN) long $(TOP_KNOWN) $(TOP_OBJ)
