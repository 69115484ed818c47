export PLACE_DENSITY = 0.60

# Two full nodes in and the merged node out give the part 5,437 ports, which take pins on M4 to M7
# at a die about the size that its cells need. It holds no register, so it has no clock tree to
# repair after.
export DIE_AREA = 0 0 120 120
export CORE_AREA = 2 2 118 118
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
