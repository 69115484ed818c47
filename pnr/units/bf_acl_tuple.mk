export PLACE_DENSITY = 0.60

# One tuple holds the 16 RAM macros of 64 x 256 of its two banks. Every macro has its 521 signal
# pins on its left edge, and the macro placer found about 1,289 wires too many between the macros
# of 8 tuples packed with 2 um halos. A 6 um side halo leaves a 12 um routing channel between
# macro columns. The 260 um die gives the tuple the room per tuple of the 500 um die that passed
# with four tuples.
export MACRO_PLACE_HALO = 6 2
export DIE_AREA = 0 0 260 260
export CORE_AREA = 2 2 258 258

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
