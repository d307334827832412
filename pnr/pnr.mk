# =============================================================================
# pnr.mk : units of the layout, their tops and the report
# =============================================================================

PNR_UNITS      := rf keystore curvetab bn host dma seq alu rand inv gfpmul gf2mul
PNR_RTL_FILES   = $(RTL_FILES)

pnr_top = $(if $(PNR_TOP_$(1)),$(PNR_TOP_$(1)),lzp_$(1))

# The whole block is laid out flat, with its RAM macros placed, and taken
# on to the merged GDS. Its proof gets a longer budget than a unit's.
PNR_GOALS_top     := 6_final.gds
PNR_EQ_BUDGET_top := 5400

# every unit, then the figures of all of them
pnr: $(addprefix pnr-unit-,$(PNR_UNITS))
	$(MAKE) pnr-report

pnr-report:
	python3 pnr/report.py $(BUILD)/pnr $(PNR_UNITS)

# the whole block, beside the units
pnr-top: pnr-unit-top
	$(MAKE) pnr-report-top

pnr-report-top:
	python3 pnr/report.py --gds $(BUILD)/pnr top

.PHONY: pnr pnr-report pnr-top pnr-report-top
