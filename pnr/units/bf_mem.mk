export PLACE_DENSITY = 0.60

# The node words to the tree and from the builder give the unit 16,930 ports, which set the die as
# they do for bf_tree, with room beside them for the banks' RAM macros.
export DIE_AREA = 0 0 460 460
export CORE_AREA = 2 2 458 458

# With 2 um halos the banks' macros were packed against the die edges, and global routing left
# 9,578 tracks of overflow between them and the pins, most at the right edge. A 6 um side halo
# gives 12 um channels beside the macros' pin edges and a 4 um top and bottom halo gives 8 um
# passages between stacked macros, in the room that the 460 um die has to spare.
export MACRO_PLACE_HALO = 6 4

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
