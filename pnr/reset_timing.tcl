# Recovery and removal are left out until the reset nets are buffered, which repair_design does
# after placement. From the clock tree on every asynchronous pin is timed from rst_n.
unset_path_exceptions -to [all_registers -async_pins]

set reset_paths [find_timing_paths -to [all_registers -async_pins] -path_delay max]
if {[llength [all_registers -async_pins]] > 0 && [llength $reset_paths] == 0} {
  error "reset pins are still not timed"
}
