export PLACE_DENSITY = 0.60

# Six cache writes, three parent writes and two node pushes in, and one of each out, give the glue
# 26,756 ports, so the die is set by the pins that its edge must hold on M4 to M7. A 400 um die has
# 29,040 places two tracks apart. The selects of the cache writes fan out across the whole die, so
# it is kept no larger than the pins need. It holds no register, so it has no clock tree to repair
# after.
export DIE_AREA = 0 0 400 400
export CORE_AREA = 2 2 398 398
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
