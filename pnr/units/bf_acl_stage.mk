export PLACE_DENSITY = 0.60

# The rows that the slot read, one per group and way, the builder's rows, and the codes and
# lookups to the groups give the stage's top 30,593 ports and 83,925 cells, so the die is set by
# the pins that its edge must hold on M4 to M7, as for the path cache. On a 1,060 um die, with the
# rows of all 32 banks at its ports and the bank choice in the stage, the choice missed setup by
# 915.5 ps at WC, most of it in the select's buffers around the die.
export DIE_AREA = 0 0 470 470
export CORE_AREA = 2 2 468 468
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
