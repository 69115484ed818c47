rtl/bf_pkg.sv
dv/tb/bf_tb_cover.sv
rtl/bf_fifo.sv
rtl/bf_ram_sp.sv
rtl/bf_build_tree_pkg.sv
rtl/bf_build_tree_wq_level.sv
rtl/bf_build_tree_wq.sv
rtl/bf_build_tree_path.sv
rtl/bf_build_tree_slot.sv
rtl/bf_build_tree_tri.sv
rtl/bf_build_tree_split.sv
rtl/bf_build_tree_shift_select.sv
rtl/bf_build_tree_shift_rotate.sv
rtl/bf_build_tree_shift.sv
rtl/bf_build_tree_merge.sv
rtl/bf_build_tree_sep.sv
rtl/bf_build_tree_join.sv
rtl/bf_build_tree_fresh.sv
rtl/bf_build_tree_seq.sv
rtl/bf_build_tree_glue.sv
rtl/bf_build_tree.sv
rtl/bf_build_tree_chk.sv
rtl/bf_build_tree_fresh_chk.sv
rtl/bf_build_tree_path_chk.sv
rtl/bf_build_tree_shift_chk.sv
rtl/bf_build_tree_slot_chk.sv
rtl/bf_build_tree_wq_chk.sv
