`verilator_config

// Coverage is measured on the RTL of the block. Every exclusion below gives its reason.

// the testbench, its card wrapper and the model are not part of the block
coverage_off -file "*dv/*"

// bound checker modules hold assertions and their bookkeeping, which are verification code
coverage_off -file "*rtl/*_chk.sv"

// simulation views of the PDK's RAM macros, which stand for hard macros and are not taped out as logic
coverage_off -file "*rtl/macro/*"
