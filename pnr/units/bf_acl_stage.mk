export PLACE_DENSITY = 0.60

# The decoded rows of all 32 banks, for the scrubber's and the builder's bank choice, and the
# codes and lookups to the groups give the stage's top 70,577 ports and only 145,938 cells, so
# the die is set by the pins that its edge must hold on M4 to M7, as for the path cache.
export DIE_AREA = 0 0 1060 1060
export CORE_AREA = 2 2 1058 1058
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
