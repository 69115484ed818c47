export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# Hold is repaired to 10 ps, because the routed wires move a few picoseconds at BC from what the
# repair saw.
export HOLD_SLACK_MARGIN = 10
