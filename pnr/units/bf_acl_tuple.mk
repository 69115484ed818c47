export PLACE_DENSITY = 0.60

# One tuple holds the 16 RAM macros of 64 x 256 of its two banks. Every macro has its 521 signal
# pins on its left edge, and the macro placer sets macros along the die edge, some with their
# pins facing it. The tuple's 7,461 ports all run to the macros or from their decoders. On a
# 260 um die with 6 um side halos global routing ended with 14,785 tracks of overflow at the pins
# beside the macros. On a 360 um die the router left 39 violations with 6 um side halos and 8 with
# 12 um, all at the pin edge of a macro that faced the die edge. A 20 um side halo keeps 22 um
# between such a macro's pins and the edge, and a 4 um top and bottom halo 8 um between stacked
# macros. The die grows to 400 um to hold the macros with these halos.
export MACRO_PLACE_HALO = 20 4
export DIE_AREA = 0 0 400 400
export CORE_AREA = 2 2 398 398

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
