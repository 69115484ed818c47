export PLACE_DENSITY = 0.60

# A few gates take a die of the smallest size that holds a pair of the platform's M5 and M6 power
# stripes, which stand 5.4 um apart. It holds no register, so it has no clock tree to repair after.
export DIE_AREA = 0 0 20 20
export CORE_AREA = 2 2 18 18
