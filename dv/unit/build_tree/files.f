rtl/bf_pkg.sv
rtl/bf_build_tree_pkg.sv
rtl/bf_build_tree_wq_level.sv
rtl/bf_build_tree_rotate.sv
rtl/bf_build_tree_merge.sv
rtl/bf_build_tree_tri.sv
rtl/bf_build_tree.sv
rtl/bf_build_tree_chk.sv
