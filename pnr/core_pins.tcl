# ports over the core
# A unit whose port bits would fill the die's edge has its ports on a grid of M7 pins over the
# core instead, so that the die is sized by its cells. The grid starts on an M7 track, its pitch is
# the widest whole number of tracks that leaves a fifth of the places free, and each pin is long
# enough for the layer's least area.
set track_offset 0.016
set track_pitch 0.064
set ports [get_ports *]
lassign $::env(CORE_AREA) core_llx core_lly core_urx core_ury
set start_x [expr {$track_offset + ceil(($core_llx - $track_offset) / $track_pitch) * $track_pitch}]
set start_y [expr {$track_offset + ceil(($core_lly - $track_offset) / $track_pitch) * $track_pitch}]
set places [expr {[llength $ports] / 0.8}]
set area [expr {($core_urx - $start_x) * ($core_ury - $start_y)}]
set pitch [expr {floor(sqrt($area / $places) / $track_pitch) * $track_pitch}]

define_pin_shape_pattern -layer M7 -x_step $pitch -y_step $pitch \
  -region [list $start_x $start_y $core_urx $core_ury] -size {0.032 0.128}
set_io_pin_constraint -region up:* -pin_names $ports
