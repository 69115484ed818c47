export PLACE_DENSITY = 0.60

# The six node words from the pool give the unit 16,578 ports, so the die is set by the pin
# positions that the perimeter must hold, not by the cells.
export DIE_AREA = 0 0 420 420
export CORE_AREA = 2 2 418 418
