`verilator_config

// Coverage is measured on the RTL of the block. Every exclusion below gives its reason.

// the testbench, its card wrapper and the model are not part of the block
coverage_off -file "*dv/*"

// bound checker modules hold assertions and their bookkeeping, which are verification code
coverage_off -file "*rtl/*_chk.sv"

// simulation views of the PDK's RAM macros, which stand for hard macros and are not taped out as logic
coverage_off -file "*rtl/macro/*"

// constant functions that run only while a parameter or localparam is elaborated
coverage_off -file "*rtl/bf_crc32.sv" -lines 14-32
coverage_off -file "*rtl/bf_secded_dec.sv" -lines 13-22

// default of a three-state machine, whose fourth encoding is never entered from reset
coverage_off -file "*rtl/bf_mem.sv" -lines 506
