rtl/bf_pkg.sv
rtl/bf_mem_array_pkg.sv
rtl/bf_tree_level.sv
rtl/bf_tree.sv
rtl/bf_tree_chk.sv
