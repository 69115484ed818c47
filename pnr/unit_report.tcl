# worst slack per corner and nets left without wires, read by pnr/check.py
set report [open $::env(REPORTS_DIR)/6_unit_checks.rpt w]

foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set paths [find_timing_paths -path_delay $min_max -corner $corner -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $report "slack $corner $check none"
      continue
    }
    set worst 1e30
    foreach path $paths {
      set worst [expr {min($worst, [get_property $path slack])}]
    }
    puts $report [format "slack %s %s %.1f" $corner $check $worst]
  }
}

# recovery and removal at the asynchronous pins, which the worst slack above may hide
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {recovery max removal min} {
    if {[llength $async_pins] == 0} {
      puts $report "reset $corner $check none"
      continue
    }
    set paths [find_timing_paths -to $async_pins -path_delay $min_max -corner $corner]
    if {[llength $paths] == 0} {
      error "no $check paths at $corner to the asynchronous pins"
    }
    puts $report [format "reset %s %s %.1f" $corner $check [get_property [lindex $paths 0] slack]]
  }
}

set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts $report "open_nets $open_nets"
puts $report "instances [llength [[ord::get_db_block] getInsts]]"
close $report
