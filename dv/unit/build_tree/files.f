rtl/bf_pkg.sv
rtl/bf_build_tree_pkg.sv
rtl/bf_build_wq.sv
rtl/bf_build_shift.sv
rtl/bf_build_join.sv
rtl/bf_build_tri.sv
rtl/bf_build_tree.sv
rtl/bf_build_tree_chk.sv
