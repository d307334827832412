# =============================================================================
# tools.mk : commands of the team's tools
# =============================================================================

# simulation: Poppy by default, Verilator for coverage and as a second check
SIMULATOR      ?= poppy
SIM_poppy      := poppy verilate
SIM_verilator  := verilator
SIM            := $(SIM_$(SIMULATOR))
SIM_FLAGS      := --cc --exe --build -j 4 --assert --x-assign unique --x-initial unique \
                  -Wno-fatal -Wno-lint -Wno-style -O2 -CFLAGS "-O2 -std=c++17" --quiet-exit

# lint
VERILATOR_LINT := verilator --lint-only -Wall
SLANG          := slang --quiet
VERIBLE_FORMAT := verible-verilog-format

# synthesis, elaboration checks and equivalence
GATESYN        := gatesyn
GATESYN_LINT   := gatesyn lint --rules chip --no-latches --portable
LAYPNR         := laypnr
EQCHECK        := eqcheck

# ASAP7 slow corner for synthesis
FLOW_HOME      ?= /opt/orfs/flow
ASAP7_LIB      := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIBS       := $(ASAP7_LIB)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(ASAP7_LIB)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(ASAP7_LIB)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                  $(ASAP7_LIB)/fakeregfile_32x46.lib \
                  $(ASAP7_LIB)/fakeram7_256x256.lib \
                  $(ASAP7_LIB)/fakeram7_64x256.lib
SYN_DONT_USE   := '*x1p*_ASAP7*' '*xp*_ASAP7*' 'SDF*' 'ICG*'
SYN_ARGS        = $(addprefix --lib ,$(SYN_LIBS)) $(addprefix --dont-use ,$(SYN_DONT_USE)) \
                  --sdc syn/lzp.sdc --same-polarity --threads 8

# Timing of a synthesis log. FLOW-042 says the clock was out of reach, and
# the last FLOW-040 line must meet the clock, with no negative slack. A missing
# or unparsed result line fails as well.
SYN_MET := the clock of [0-9]+ ps is met with [0-9]+(\.[0-9]+)? ps to spare
syn_timing = @grep -E '\[FLOW-04[026]\]' $(1); \
  if grep -q '\[FLOW-042\]' $(1); then echo "$(2): clock out of reach (FLOW-042)"; exit 1; fi; \
  grep '\[FLOW-040\]' $(1) | tail -n 1 | grep -qE '$(SYN_MET)' \
    || { echo "$(2): no FLOW-040 line that meets the clock"; exit 1; }

# ---------------------------------------------------------------------------
# Targets that call the tools
# ---------------------------------------------------------------------------

# synthesis of one module: make synth-unit UNIT=lzp_alu
synth-unit:
	@mkdir -p $(BUILD)/synth
	$(GATESYN) --top $(UNIT) $(SYN_ARGS) -D SYNTHESIS -o $(BUILD)/synth/$(UNIT).v \
	  --stat $(BUILD)/synth/$(UNIT).stat $(RTL_FILES) > $(BUILD)/synth/$(UNIT).log 2>&1 \
	  || { tail -20 $(BUILD)/synth/$(UNIT).log; exit 1; }
	$(call syn_timing,$(BUILD)/synth/$(UNIT).log,synth-unit)

# whole design, timed at the slow corner
synth: UNIT = lzp_top
synth: synth-unit

# elaboration check with the chip rules: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(GATESYN_LINT) --top lzp_top $(addprefix --ours ,$(wildcard syn/macros/*.sv)) --empty-blackboxes \
	  $(RTL_FILES) > $(BUILD)/elab/lint.log 2>&1 || { cat $(BUILD)/elab/lint.log; exit 1; }
	$(GATESYN_LINT) --top lzp_bn $(addprefix --ours ,$(wildcard syn/macros/*.sv)) --empty-blackboxes \
	  $(RTL_FILES) > $(BUILD)/elab/lint_bn.log 2>&1 || { cat $(BUILD)/elab/lint_bn.log; exit 1; }
	@echo "elab: passed"

.PHONY: synth-unit synth elab
