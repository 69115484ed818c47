# times in ps, the unit of the ASAP7 libraries
set period 1739

create_clock -name clk -period $period [get_ports clk]

# Port budgets are measured from the clock at the neighbouring registers, which share the clock
# tree, so they go on a virtual clock of the same period and take no credit for its latency.
create_clock -name clk_io -period $period

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# inputs
# Every input is launched by a register of the neighbouring block, whose output logic and the
# wire take up to 30% of the cycle. The earliest change is a register's clock to output.
set_input_delay -clock clk_io -max [expr {0.30 * $period}] $data_inputs
set_input_delay -clock clk_io -min 20 $data_inputs

# outputs
# The receiving block keeps 30% of the cycle for its input logic and setup, and its registers
# need no hold time past the clock edge.
set_output_delay -clock clk_io -max [expr {0.30 * $period}] [all_outputs]
set_output_delay -clock clk_io -min 0 [all_outputs]

# reset
# rst_n is asserted asynchronously, so it carries the same delays but is never timed.
set_input_delay -clock clk_io -max [expr {0.30 * $period}] [get_ports rst_n]
set_input_delay -clock clk_io -min 20 [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# The synchronized reset reaches every register unbuffered in synthesis, so recovery and removal
# are left out here. The layout times them with its own constraints once its reset nets are buffered.
if {![info exists ::env(BF_RESETS_BUFFERED)]} {
  set_false_path -to [all_registers -async_pins]
}
