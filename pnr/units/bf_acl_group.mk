export PLACE_DENSITY = 0.60

# The four groups of the stage are one module without parameters, because the stage decodes the
# slot's tuple and bank for every group, so this layout stands for all four.
# The write code that the group drives to each of its eight banks, the rows that its tuples read
# in the slot, the builder's rows and codes and the masked keys of its tuples give it 43,403 ports
# and 30,636 cells, so the die is set by the pins that its edge must hold on M4 to M7, as for the
# path cache.
export DIE_AREA = 0 0 660 660
export CORE_AREA = 2 2 658 658
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
