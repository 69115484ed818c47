export PLACE_DENSITY = 0.60

# The node words to the tree and from the builder give the unit 16,930 ports, which set the die as
# they do for bf_tree, with room beside them for the banks' RAM macros.
export DIE_AREA = 0 0 460 460
export CORE_AREA = 2 2 458 458

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
