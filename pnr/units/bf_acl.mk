export PLACE_DENSITY = 0.60

# The 256 RAM macros of the tuple banks (64 x 256) take about 480,000 um2 with their halos, so the
# die is set by them rather than by a utilization.
export DIE_AREA = 0 0 950 950
export CORE_AREA = 2 2 948 948

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10
