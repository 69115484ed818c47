export PLACE_DENSITY = 0.60

# The node words of every level for the write queues and the registered views of the other parts
# give the path cache 48,118 ports, so the die is set by the pins that its edge must hold on M4 to
# M7, as for bf_tree. A 660 um edge holds 48,000.
export DIE_AREA = 0 0 700 700
export CORE_AREA = 2 2 698 698
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Hold is repaired to 20 ps, because the routed wires of this unit move the hold slack at BC by 16
# to 21 ps from what the repair saw.
export HOLD_SLACK_MARGIN = 20

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
