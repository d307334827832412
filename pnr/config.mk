# =============================================================================
# config.mk : layout settings shared by every unit
# =============================================================================

# PNR_UNIT, PNR_TOP, PNR_NETLIST and PROJECT_HOME come from the make call.

# design
export PLATFORM            = asap7
export DESIGN_NICKNAME     = $(PNR_UNIT)
export DESIGN_NAME         = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PROJECT_HOME)/pnr/lzp_pnr.sdc
export SYN_SDC_FILE        = $(PROJECT_HOME)/syn/lzp.sdc

# RAM macros
LZP_MACROS                 = fakeregfile_32x46 fakeram7_256x256 fakeram7_64x256
export ADDITIONAL_LEFS     = $(foreach m,$(LZP_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(LZP_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION    = 45
export CORE_ASPECT_RATIO   = 1
export CORE_MARGIN         = 2
export PLACE_DENSITY       = 0.60

# The sequencer has 9,902 port pins, more than the edge of a die sized by its
# cells can hold, so its die is sized for the pins and they take every track.
ifeq ($(PNR_UNIT),seq)
export CORE_UTILIZATION    = 18
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
endif

# The random unit's long-integer port gave it 3,034 port pins, more than
# every second track of its die's edge holds, so its pins take every track.
ifeq ($(PNR_UNIT),rand)
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
endif

# The whole block carries the operand buses between the register file and
# the datapath units. At 45 % and a density of 0.60 its global route was
# left short of tracks, so the top gets a larger die and a sparser placement.
ifeq ($(PNR_UNIT),top)
export CORE_UTILIZATION    = 30
export PLACE_DENSITY       = 0.45
endif

# repair
export HOLD_SLACK_MARGIN   = 10
export SETUP_SLACK_MARGIN  = 0
export TNS_END_PERCENT     = 100

# On the flat clock tree of the top a RAM macro's clock pin can lead its
# capture registers by over 200 ps, and the routed wires took 12.5 ps from
# the margin that repair had left there. The top is repaired to 30 ps.
ifeq ($(PNR_UNIT),top)
export HOLD_SLACK_MARGIN   = 30
endif

# The long-integer unit is repaired to 20 ps. At 10 ps the routed wires took
# 10.7 ps of hold at BC from the path of lm_rsp_i into the feed's result
# register, which repair had met with the global route's estimate.
ifeq ($(PNR_UNIT),bn)
export HOLD_SLACK_MARGIN   = 20
endif

# No static IR drop analysis, which the pass criteria do not include
export PWR_NETS_VOLTAGES   =
export GND_NETS_VOLTAGES   =

# per-corner figures for the report
export POST_FINAL_REPORT_TCL = $(PROJECT_HOME)/pnr/signoff.tcl
