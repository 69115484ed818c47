# times in ps, the unit of the ASAP7 libraries
set period 1739

create_clock -name clk -period $period [get_ports clk]

# Port budgets are measured from the clock at the neighbouring registers, which share the clock
# tree, so they go on a virtual clock of the same period.
create_clock -name clk_io -period $period

# port budgets
# A unit's port leaves 30% of the cycle to the logic beyond it, as in synthesis. An input that the
# whole block drives straight from a register (the unit's list BF_REGISTERED_INPUTS, and rst_n from
# the reset synchronizer) leaves only 10%, the clock to output and the wire across the block.
set far_share 0.30
set registered_share 0.10

set data_inputs {}
foreach port [all_inputs] {
  if {[get_name $port] ni {clk rst_n}} {
    lappend data_inputs $port
  }
}
set registered_inputs [get_ports rst_n]
if {[info exists ::env(BF_REGISTERED_INPUTS)]} {
  foreach pattern $::env(BF_REGISTERED_INPUTS) {
    lappend registered_inputs {*}[get_ports $pattern]
  }
}

# inputs
set_input_delay -clock clk_io -max [expr {$far_share * $period}] $data_inputs
set_input_delay -clock clk_io -min 20 $data_inputs
set_input_delay -clock clk_io -max [expr {$registered_share * $period}] $registered_inputs
set_input_delay -clock clk_io -min 20 $registered_inputs

# outputs
# The receiving register needs no hold time past the clock edge.
set_output_delay -clock clk_io -max [expr {$far_share * $period}] [all_outputs]
set_output_delay -clock clk_io -min 0 [all_outputs]

# Recovery and removal are left out until the reset nets are buffered after placement, so the
# early steps time the data pins only. pnr/reset_timing.tcl takes this back before the clock tree.
set_false_path -to [all_registers -async_pins]
