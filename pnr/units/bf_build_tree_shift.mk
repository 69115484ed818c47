export PLACE_DENSITY = 0.60

# The part's 18,476 ports set the die through the pins that its edge holds on M4 to M7. Pins one
# track apart left one router short between neighbouring pins at the die edge in two layouts, so
# they stand two tracks apart, which gives 21,756 places on a 300 um die. The pin placer puts each
# pin beside the cells it drives or is driven by, after a trial placement, so the pins are not
# grouped by hand.
export DIE_AREA = 0 0 300 300
export CORE_AREA = 2 2 298 298
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 2 -min_distance_in_tracks

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10

# Repair after the clock tree runs in the hook, once the ports are timed against each corner's
# own tree, and without the flow's limit on hold buffers.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(LAYOUT_DIR)/cts_repair.tcl
