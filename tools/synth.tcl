# gatesyn tools/synth.tcl TOP LIST OUT [DEFINE or PARAMETER=VALUE..]
lassign $argv top list out
set defines {}
set parameters {}
foreach word [lrange $argv 3 end] {
  if {[string first = $word] > 0} {
    lappend parameters $word
  } else {
    lappend defines $word
  }
}
file mkdir $out

# file list
# A file of the list that is not there stops the run, so that no unit is built from a partial list.
# Modules that the list lacks still come from rtl/ by name.
proc read_list {name} {
  global defines
  set files {}
  set handle [open $name]
  set words [regsub -all -line {//.*$|#.*$} [read $handle] ""]
  close $handle
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f"} {
      incr i
      lappend files {*}[read_list [lindex $words $i]]
    } elseif {[string match +define+* $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } elseif {[file exists $word]} {
      lappend files $word
    } else {
      error "synth: $word of $name is not there"
    }
  }
  return $files
}
set files [read_list $list]

# threads
# One thread unless SYNTH_THREADS asks for more, because the machine is shared.
if {[info exists env(SYNTH_THREADS)]} {
  set_thread_count $env(SYNTH_THREADS)
}

# slow corner, RVT, then the RAM macros as black boxes with their timing
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO INVBUF OA SEQ SIMPLE} {
  read_liberty [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_2*.lib*]
}
read_liberty [lsort [glob $lib_dir/fakeram7_*.lib]]

set options [list -top $top -library_dir rtl]
foreach name [lsort -unique $defines] {
  lappend options -define $name
}
foreach setting $parameters {
  lappend options -parameter $setting
}
read_rtl {*}$options {*}$files

# Copies of a register that drive separate groups of macros carry keep in the RTL, which stops
# the tool from joining equal registers. The script must never pass -ignore_keeps, or the copies
# would merge back into one register that reaches every macro of a bank.
set_design_rules -same_polarity
if {[info exists env(BF_SYNTH_SDC)]} {
  read_sdc $env(BF_SYNTH_SDC)
} else {
  read_sdc syn/bf.sdc
}

# the layout flow keeps the stages as hints for the equivalence check
if {[info exists env(BF_SYNTH_STAGES)]} {
  synthesize -stages $env(BF_SYNTH_STAGES)
} else {
  synthesize
}

# reports
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 20 > $out/paths.txt
set failing_limit 100000
report_checks -path_count $failing_limit -slack_max 0 -format end > $out/failing.txt
# A unit without a failing endpoint gets an empty list, which the fan-out report reads.
set handle [open $out/failing.txt]
set failing_text [string trim [read $handle]]
close $handle
if {$failing_text eq "no path is found"} {
  close [open $out/failing.txt w]
} elseif {![regexp -line {^Endpoint } $failing_text]} {
  error "list of failing endpoints not understood: [string range $failing_text 0 80]"
}
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
write_netlist $out/$top.v

# summary
# The estimate of the layout decides. Netlist timing has ideal clocks and unbuffered nets.
proc slurp {name} {
  set handle [open $name]
  set text [read $handle]
  close $handle
  return $text
}
regexp -line {^cells (\d+)} [slurp $out/results.txt] -> cells
regexp -line {^registers (\d+)} [slurp $out/results.txt] -> registers
regexp -line {^area (\S+)} [slurp $out/results.txt] -> area
set estimate_slack 1e30
set estimate_path none
set netlist_start none
set netlist_end none
foreach {-> from to slack} [regexp -all -inline -line {^Path from (\S+) to (\S+): .* slack (\S+)$} [slurp $out/estimate.txt]] {
  if {$slack < $estimate_slack} {
    set estimate_slack $slack
    set estimate_path "$from -> $to"
  }
}
regexp -line {^Endpoint (\S+), slack} [slurp $out/paths.txt] -> netlist_end
regexp -line {^Startpoint (\S+),} [slurp $out/paths.txt] -> netlist_start

set handle [open $out/summary.txt w]
puts $handle "top                 $top"
puts $handle "defines             [lsort -unique $defines]"
if {[llength $parameters] > 0} {
  puts $handle "parameters          $parameters"
}
puts $handle "period              [get_property [get_clocks clk] period] ps"
puts $handle "estimate slack      [format %.1f $estimate_slack] ps"
puts $handle "estimate path       $estimate_path"
puts $handle "netlist slack       [format %.1f [worst_slack -max]] ps"
puts $handle "netlist tns         [format %.1f [total_negative_slack -max]] ps"
puts $handle "netlist path        $netlist_start -> $netlist_end"
set failing [llength [regexp -all -inline -line {^Endpoint } [slurp $out/failing.txt]]]
if {$failing >= $failing_limit} {
  set failing "$failing or more, the limit of the report"
}
puts $handle "failing endpoints   $failing"
puts $handle "cells               $cells"
puts $handle "registers           $registers"
puts $handle "macros              [llength [get_cells -filter is_macro==true *]]"
puts $handle "area                $area um2"
close $handle
puts [slurp $out/summary.txt]
