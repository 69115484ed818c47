export PLACE_DENSITY = 0.60

# The path nodes and the sibling from the shift give the part 21,116 ports, so the die is set by
# the pins that its edge must hold on M4 to M7.
export DIE_AREA = 0 0 380 380
export CORE_AREA = 2 2 378 378
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
