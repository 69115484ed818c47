`verilator_config

// Coverage is measured on the RTL of the block. Every exclusion below gives its reason.

// the testbench, its card wrapper and the model are not part of the block
coverage_off -file "*dv/*"

// the wrapper that Verilator writes for the card library, which belongs to the testbench
coverage_off -file "*/obj/bf_tb_card.sv"

// the std package of Verilator, which the semaphores and processes of the testbench bring in
coverage_off -file "*verilated_std.sv"

// bound checker modules hold assertions and their bookkeeping, which are verification code
coverage_off -file "*rtl/*_chk.sv"

// simulation views of the PDK's RAM macros, which stand for hard macros and are not taped out as logic
coverage_off -file "*rtl/macro/*"

// constant functions that run only while a parameter or localparam is elaborated
coverage_off -file "*rtl/bf_crc32.sv" -lines 14-32
coverage_off -file "*rtl/bf_secded_dec.sv" -lines 13-22

// defaults of state machines, whose state registers hold only their named states from reset on
coverage_off -file "*rtl/bf_mem.sv" -lines 569
coverage_off -file "*rtl/bf_build_tree_seq.sv" -lines 470
coverage_off -file "*rtl/bf_build_tree_join.sv" -lines 261
coverage_off -file "*rtl/bf_build_tree_path.sv" -lines 442
coverage_off -file "*rtl/bf_build_tree_path.sv" -lines 549
coverage_off -file "*rtl/bf_build_tree_path.sv" -lines 771
coverage_off -file "*rtl/bf_build_tree_sep.sv" -lines 289
coverage_off -file "*rtl/bf_build_tree_shift.sv" -lines 440
coverage_off -file "*rtl/bf_build_tree_slot.sv" -lines 252
coverage_off -file "*rtl/bf_build_tree_split.sv" -lines 425
coverage_off -file "*rtl/bf_tpc_coord.sv" -lines 341
coverage_off -file "*rtl/bf_build_tree_fresh.sv" -lines 121
coverage_off -file "*rtl/bf_build_host_log.sv" -lines 110

// Bound guards that the loop bounds always meet. A merge reaches its right node's places only
// past the left count, and a two-into-three split's part is below WIDE_KEYS, because it takes
// 171/512 of at most 2 * WIDE_KEYS - 1 shared keys, so these indices stay inside the arrays.
coverage_off -file "*rtl/bf_build_tree_merge.sv" -lines 32
coverage_off -file "*rtl/bf_build_tree_tri.sv" -lines 90
coverage_off -file "*rtl/bf_build_tree_tri.sv" -lines 96-97
coverage_off -file "*rtl/bf_build_tree_tri.sv" -lines 102
