# Recovery and removal are left out until the reset nets are buffered, which repair_design does
# after placement. From the clock tree on every asynchronous pin is timed from rst_n.
# The timer refuses an empty list, so a unit without asynchronous pins skips this.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
  if {[llength [find_timing_paths -to $async_pins -path_delay max]] == 0} {
    error "reset pins are still not timed"
  }
}
