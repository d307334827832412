# =============================================================================
# pnr.mk : synthesis, layout and equivalence of each unit
# =============================================================================

LAYPNR_EXE     := $(shell command -v $(LAYPNR))
PNR_CORES      ?= 4
PNR_BUILD       = $(abspath $(BUILD))/pnr
PNR_COMMA      := ,
PNR_EMPTY      :=
PNR_SPACE      := $(PNR_EMPTY) $(PNR_EMPTY)

# synthesis of one unit, with the stages that guide the equivalence checker
pnr-synth-%:
	@mkdir -p $(PNR_BUILD)/$*/syn $(PNR_BUILD)/$*/eq/in
	rm -rf $(PNR_BUILD)/$*/eq/in/stages
	$(GATESYN) --top $(call pnr_top,$*) $(SYN_ARGS) --threads $(PNR_CORES) -D SYNTHESIS \
	  --stages $(PNR_BUILD)/$*/eq/in/stages -o $(PNR_BUILD)/$*/syn/netlist.v \
	  --stat $(PNR_BUILD)/$*/syn/netlist.stat $(PNR_RTL_FILES) > $(PNR_BUILD)/$*/syn/synth.log 2>&1 \
	  || { tail -20 $(PNR_BUILD)/$*/syn/synth.log; exit 1; }
	$(call syn_timing,$(PNR_BUILD)/$*/syn/synth.log,pnr-synth-$*)

# Layout of one unit under OpenROAD-flow-scripts, from the netlist above. The
# flow's own steps run one at a time, because its rules write the constraints
# of a step beside its database and break when make runs them in parallel.
PNR_RESULTS = $(PNR_BUILD)/$*/flow/results/asap7/$*/base
pnr-flow-%: pnr-synth-%
	rm -rf $(PNR_BUILD)/$*/flow
	rm -f $(addprefix $(PNR_BUILD)/$*/eq/,exit seconds run.log eq.log report.json x_dont_care)
	@mkdir -p $(PNR_RESULTS)
	cp $(PNR_BUILD)/$*/syn/netlist.v $(PNR_RESULTS)/1_2_yosys.v
	cp pnr/lzp_pnr.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	cd $(PNR_BUILD)/$*/flow && /usr/bin/time -f '%e' -o $(PNR_BUILD)/$*/flow/seconds \
	  $(MAKE) -j1 -f $(FLOW_HOME)/Makefile FLOW_HOME=$(FLOW_HOME) WORK_HOME=$(PNR_BUILD)/$*/flow \
	  DESIGN_CONFIG=$(CURDIR)/pnr/config.mk PROJECT_HOME=$(CURDIR) \
	  PNR_UNIT=$* PNR_TOP=$(call pnr_top,$*) PNR_NETLIST=$(PNR_BUILD)/$*/syn/netlist.v \
	  OPENROAD_EXE=$(LAYPNR_EXE) NUM_CORES=$(PNR_CORES) \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc \
	  $(PNR_RESULTS)/6_final.v $(PNR_RESULTS)/6_final.sdc $(addprefix $(PNR_RESULTS)/,$(PNR_GOALS_$*)) \
	  > $(PNR_BUILD)/$*/flow/flow.log 2>&1 \
	  || { tail -30 $(PNR_BUILD)/$*/flow/flow.log; exit 1; }

# Routed netlist against the RTL; only exit 0 passes. Where the reference
# holds an x (a read past the end of a vector, say), the netlist may take any
# value there, as synthesis did, so the job gets golden_x: dont_care and
# the report reads the marker file x_dont_care. The results of an earlier
# proof are removed first, and again by a new layout, so that the report
# never reads the pass of another netlist.
pnr-eq-%:
	@mkdir -p $(PNR_BUILD)/$*/eq/in
	rm -f $(addprefix $(PNR_BUILD)/$*/eq/,exit seconds run.log eq.log report.json x_dont_care)
	$(GATESYN) ref --top $(call pnr_top,$*) $(addprefix --lib ,$(SYN_LIBS)) -D SYNTHESIS \
	  -o $(PNR_BUILD)/$*/eq/in/ref.v --findings $(PNR_BUILD)/$*/eq/in/findings.txt \
	  $(PNR_RTL_FILES) > $(PNR_BUILD)/$*/eq/ref.log 2>&1 \
	  || { tail -20 $(PNR_BUILD)/$*/eq/ref.log; exit 1; }
	cp $(PNR_BUILD)/$*/flow/results/asap7/$*/base/6_final.v $(PNR_BUILD)/$*/eq/in/net.v
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(call pnr_top,$*)'"; \
	  echo "verilog_design2_top: '$(call pnr_top,$*)'"; \
	  echo "liberty_files: [$(subst $(PNR_SPACE),$(PNR_COMMA)$(PNR_SPACE),$(strip $(foreach l,$(SYN_LIBS),'$(l)')))]"; \
	  echo "mode: replace"; \
	  if grep -qE '^(x|undriven|full_case|parallel_case) ' $(PNR_BUILD)/$*/eq/in/findings.txt; \
	  then echo "golden_x: dont_care"; touch $(PNR_BUILD)/$*/eq/x_dont_care; \
	  else echo "golden_x: free"; rm -f $(PNR_BUILD)/$*/eq/x_dont_care; fi; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eq.log'"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "budget_wall_s: $(or $(PNR_EQ_BUDGET_$*),1800)"; } > $(PNR_BUILD)/$*/eq/job.yaml
	cd $(PNR_BUILD)/$*/eq && /usr/bin/time -f '%e' -o seconds $(EQCHECK) --config job.yaml \
	  > run.log 2>&1; rc=$$?; echo $$rc > $(PNR_BUILD)/$*/eq/exit; tail -5 $(PNR_BUILD)/$*/eq/run.log; \
	  exit $$rc

pnr-unit-%: pnr-flow-%
	$(MAKE) pnr-eq-$*
