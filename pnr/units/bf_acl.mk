export PLACE_DENSITY = 0.60

# The stage is laid out with 4 tuples (make pnr), whose 64 RAM macros of 64 x 256 take about
# 121,000 um2 with their halos, so the die is set by them rather than by a utilization.
export DIE_AREA = 0 0 480 480
export CORE_AREA = 2 2 478 478

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
