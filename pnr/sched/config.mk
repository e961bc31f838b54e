export DESIGN_NAME = msw_sched
export DESIGN_NICKNAME = sched
export VERILOG_TOP_PARAMS = NUM_CORES 4 PES_PER_CORE 16
export PLATFORM = asap7

export SYNTH_NETLIST_FILES = $(WORK_HOME)/synth/netlist.v
export SDC_FILE = $(dir $(DESIGN_CONFIG))../constraint.sdc

# slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# macros of the unit, with their views
export UNIT_MACROS =
export ADDITIONAL_LEFS = $(foreach macro,$(UNIT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UNIT_MACROS),$(LIB_DIR)/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# the ports of the summary relay and run messages need the perimeter of a 40% die
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.65

export HOLD_SLACK_MARGIN = 10

export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))../time_reset.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))../signoff.tcl
