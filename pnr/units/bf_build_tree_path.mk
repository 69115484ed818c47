export PLACE_DENSITY = 0.60

# The node words of every level for the write queues and the registered views of the other parts
# give the path cache 48,118 ports, which a die sized by its cells cannot hold on its edge. The
# ports stand on a grid of pins over the core instead (pnr/core_pins.tcl), because on a 700 um
# die that the pins set, the selects and enables of the cached words ran across the die.
export DIE_AREA = 0 0 320 320
export CORE_AREA = 2 2 318 318
export IO_CONSTRAINTS = $(LAYOUT_DIR)/core_pins.tcl

# Hold is repaired to 20 ps. On the 700 um die that the edge pins set, the routed wires moved the
# hold slack at BC by 16 to 21 ps from what the repair saw, and on this die they left it 1 ps
# above the margin.
export HOLD_SLACK_MARGIN = 20

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
