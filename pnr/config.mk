# one config for every unit, chosen by UNIT, with the synthesized netlist in NETLIST
export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_NETLIST_FILES = $(NETLIST)
export VERILOG_FILES = $(NETLIST)
export SDC_FILE = $(LAYOUT_DIR)/bf_layout.sdc

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros
RAM_MACROS = fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39
export ADDITIONAL_LEFS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan defaults, each unit sets its utilization or its die
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# hooks
export PRE_CTS_TCL = $(LAYOUT_DIR)/reset_timing.tcl
export POST_DETAIL_ROUTE_TCL = $(LAYOUT_DIR)/route_hold.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/unit_report.tcl

# The route step clears HOLD_SLACK_MARGIN, so the hold repair on the routed design reads it under
# a name of its own.
export ROUTE_HOLD_MARGIN = $(HOLD_SLACK_MARGIN)

include $(LAYOUT_DIR)/units/$(UNIT).mk
