export PLACE_DENSITY = 0.60

# The op, the pass key, the leaf view and the cache write give the sequencer 4,351 ports, which take
# pins on M4 to M7 at a die about the size that its cells need.
export DIE_AREA = 0 0 100 100
export CORE_AREA = 2 2 98 98
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
