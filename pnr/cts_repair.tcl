# ports against the clock tree, corner by corner
# The port clock has one latency for every corner, the soonest arrival at BC and the latest at WC,
# so at WC a port's hold check saw its data launched by the BC tree. From here on the port delays
# count from the clock pins of the soonest and latest registers of each corner, which the
# timer reads at that corner alone.
set arrivals {}
foreach pin [all_registers -clock [get_clocks clk] -clock_pins] {
  set wc [get_property $pin arrival_max_rise]
  set bc [get_property $pin arrival_min_rise]
  if {[string is double -strict $wc] && [string is double -strict $bc]} {
    lappend arrivals [list $pin $wc $bc]
  }
}
if {[llength $arrivals] == 0} {
  error "no register clock pins to time the ports from"
}
set by_wc [lsort -real -index 1 $arrivals]
set by_bc [lsort -real -index 2 $arrivals]
set soonest [lsort -unique [list [lindex $by_wc 0 0] [lindex $by_bc 0 0]]]
set latest [lsort -unique [list [lindex $by_wc end 0] [lindex $by_bc end 0]]]
foreach {name order} {soonest 0 latest end} {
  set wc [lindex $by_wc $order]
  set bc [lindex $by_bc $order]
  puts [format "port clock: %s register %s at %.1f ps at WC, %s at %.1f ps at BC" $name \
    [get_full_name [lindex $wc 0]] [lindex $wc 1] [get_full_name [lindex $bc 0]] [lindex $bc 2]]
}

# read the port delays back from the constraints, grouped by value
set constraints [file join $::env(RESULTS_DIR) 4_port_delays.sdc]
write_sdc $constraints
set handle [open $constraints]
set delays {}
foreach line [split [read $handle] \n] {
  if {[regexp {^set_(input|output)_delay (\S+) -clock \[get_clocks \{clk_io\}\] (?:-(min|max) )?-add_delay \[get_ports \{(.*)\}\]$} \
         $line -> direction value min_max port]} {
    foreach bound [expr {$min_max eq "" ? {min max} : $min_max}] {
      dict lappend delays [list $direction $bound $value] $port
    }
  } elseif {[regexp {^set_(input|output)_delay} $line]} {
    error "port delay not read: $line"
  }
}
close $handle

unset_input_delay -clock [get_clocks clk_io] [all_inputs]
unset_output_delay -clock [get_clocks clk_io] [all_outputs]

# Hold at inputs and setup at outputs take the soonest register, the other checks the latest.
dict for {key ports} $delays {
  lassign $key direction min_max value
  if {($direction eq "input") == ($min_max eq "min")} {
    set references $soonest
  } else {
    set references $latest
  }
  foreach reference $references {
    set_${direction}_delay $value -clock [get_clocks clk] -reference_pin $reference \
      -$min_max -add_delay [get_ports $ports]
  }
}

# repair
# The flow's hold repair stops once its buffers reach a fifth of the instances, which the port
# bits of these units can pass, so it runs here without that limit.
repair_timing_helper -max_buffer_percent 100
detailed_placement
check_placement -verbose
