# =============================================================================
# gate.mk : gate-level simulation of the synthesized top
# =============================================================================

GATE_BUILD    := $(BUILD)/gate
GATE_NETLIST  := $(BUILD)/synth/lzp_top.v
GATE_CELLS    := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
GATE_MACROS   := $(addprefix dv/gate/,fakeregfile_32x46.sv fakeram7_256x256.sv fakeram7_64x256.sv)
GATE_TEST     ?= ecdh_sect163k1_plain

$(GATE_NETLIST): $(RTL_FILES) $(MACROS) syn/lzp.sdc
	$(MAKE) synth

# from unknown state through reset, four-state, without cell delays
gate-reset: $(GATE_NETLIST)
	@mkdir -p $(GATE_BUILD)
	cd $(GATE_BUILD) && /usr/bin/time -f '%e s %M KB' -o reset.time \
	  poppy sim $(abspath rtl/lzp_pkg.sv) $(abspath $(GATE_NETLIST)) $(GATE_CELLS) \
	  $(abspath $(GATE_MACROS)) $(abspath dv/gate/lzp_gate_reset_tb.sv) \
	  --top lzp_gate_reset_tb -nospecify --seed 1 > reset.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/reset.log; exit 1; }
	@grep '^PASS gate_reset' $(GATE_BUILD)/reset.log \
	  || { tail -20 $(GATE_BUILD)/reset.log; exit 1; }

# one top-level case on the netlist, through the top-level harness
GATE_BIN := $(GATE_BUILD)/obj/lzp_gate_tb

$(GATE_BIN): $(GATE_NETLIST) $(GATE_MACROS) $(TOP_SOURCES) $(TOP_HEADERS) dv/top/lzp_tb_top.sv
	@mkdir -p $(GATE_BUILD)
	/usr/bin/time -f '%e s %M KB' -o $(GATE_BUILD)/build.time \
	  $(SIM) $(SIM_FLAGS) -Wno-PINNOTFOUND --top-module lzp_tb_top -Mdir $(GATE_BUILD)/obj -o lzp_gate_tb \
	  $(TOP_CFLAGS) \
	  rtl/lzp_pkg.sv $(GATE_NETLIST) $(GATE_CELLS) $(GATE_MACROS) dv/top/lzp_tb_top.sv \
	  $(TOP_SOURCES) > $(GATE_BUILD)/build.log 2>&1 \
	  || { tail -30 $(GATE_BUILD)/build.log; exit 1; }

gate-top: $(GATE_BIN)
	cd $(GATE_BUILD) && /usr/bin/time -f '%e s %M KB' -o top.time \
	  $(abspath $(GATE_BIN)) +test=$(GATE_TEST) +verilator+rand+reset+2 +verilator+seed+7 \
	  > top.log 2>&1 || { tail -20 $(GATE_BUILD)/top.log; exit 1; }
	@grep -E '^PASS ' $(GATE_BUILD)/top.log || { tail -20 $(GATE_BUILD)/top.log; exit 1; }

gate: gate-reset gate-top

.PHONY: gate gate-reset gate-top
