# timing on extracted parasitics, as in the final report
define_process_corner -ext_model_index 0 X

proc route_hold_extract {} {
  set spef [file join $::env(OBJECTS_DIR) 5_2_route_hold.spef]
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $spef
  set failed [catch {read_spef $spef} message]
  file delete $spef
  if {$failed} {
    error $message
  }
}

proc route_hold_worst {stage} {
  set worst {}
  foreach corner $::env(CORNERS) {
    set slack [worst_slack -min -corner $corner]
    if {$slack > 1e20} {
      puts "route hold $stage: $corner hold slack none"
      continue
    }
    puts [format "route hold %s: %s hold slack %.1f ps" $stage $corner $slack]
    lappend worst $slack
  }
  if {[llength $worst] == 0} {
    return 0
  }
  return [tcl::mathfunc::min {*}$worst]
}

proc route_hold_pins {net} {
  set pins [lmap bterm [$net getBTerms] {$bterm getName}]
  foreach iterm [$net getITerms] {
    set inst [$iterm getInst]
    lappend pins [list [$inst getName] [[$inst getMaster] getName] [[$iterm getMTerm] getName] \
      [$inst getLocation] [$inst getOrient]]
  }
  return [lsort $pins]
}

proc route_hold_signal_nets {} {
  lmap net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} continue
    set net
  }
}

proc route_hold_env {name default} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  return $default
}

set_propagated_clock [all_clocks]
route_hold_extract
set margin [route_hold_env ROUTE_HOLD_MARGIN 0]

# The route step does not apply the platform's list of cells to leave out, which the repairs of
# the earlier steps do.
if {[route_hold_env DONT_USE_CELLS ""] ne ""} {
  set_dont_use $::env(DONT_USE_CELLS)
}

# Only a routed design that misses hold is repaired, so a unit that meets hold keeps the layout of
# the steps before. Each round aims at the margin, and a round can still end under zero where new
# wires run longer than the repair estimated, so up to three rounds are run.
set round 0
while {[route_hold_worst "round $round"] < 0 && $round < 3} {
  incr round
  set routed {}
  foreach net [route_hold_signal_nets] {
    dict set routed [$net getName] [route_hold_pins $net]
  }

  global_route -start_incremental
  repair_timing -hold -hold_margin $margin -max_buffer_percent 100 -verbose
  detailed_placement
  check_placement -verbose
  global_route -end_incremental

  # The router keeps the wires that it finds, so nets whose pins changed or moved lose theirs first.
  set changed 0
  set cleared 0
  foreach net [route_hold_signal_nets] {
    set name [$net getName]
    if {[dict exists $routed $name] && [dict get $routed $name] eq [route_hold_pins $net]} {
      continue
    }
    incr changed
    set wire [$net getWire]
    if {$wire ne "NULL"} {
      odb::dbWire_destroy $wire
      incr cleared
    }
  }
  puts "route hold round $round: $changed nets changed, $cleared wires cleared for the router"
  if {$changed == 0} {
    puts "route hold round $round: the repair changed nothing"
    break
  }

  # the route step's own arguments, its violation report among them
  detailed_route {*}$::all_args
  if {![design_is_routed -verbose]} {
    error "nets left unrouted after the hold repair"
  }
  route_hold_extract
}

# antennas of the new wires, as the route step repairs its own
if {$round > 0 && ![route_hold_env SKIP_ANTENNA_REPAIR_POST_DRT 0]
    && [route_hold_env MAX_REPAIR_ANTENNAS_ITER_DRT ""] ne ""} {
  set antenna_rounds 0
  while {[check_antennas] && $antenna_rounds < $::env(MAX_REPAIR_ANTENNAS_ITER_DRT)} {
    repair_antennas
    detailed_route {*}$::all_args
    incr antenna_rounds
  }
  route_hold_extract
  route_hold_worst "after antennas"
}
