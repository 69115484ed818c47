export PLACE_DENSITY = 0.60

# The node words, probe returns and table rows give the unit 42,870 ports, more than the edge of
# any die its cells would need can hold on M4 and M5, so pins also go on M6 and M7.
export DIE_AREA = 0 0 680 680
export CORE_AREA = 2 2 678 678
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
