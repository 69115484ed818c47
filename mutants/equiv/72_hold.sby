[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D BF_REDUCED --top bf_build_tree --blackboxed-module bf_build_tree_path --blackboxed-module bf_build_tree_slot --blackboxed-module bf_build_tree_sep --blackboxed-module bf_build_tree_wq --blackboxed-module bf_build_tree_fresh --blackboxed-module bf_fifo --blackboxed-module bf_build_tree_tri --blackboxed-module bf_build_tree_merge bf_pkg.sv bf_build_tree_pkg.sv bf_ram_sp.sv bf_fifo.sv bf_build_tree_wq_level.sv bf_build_tree_wq.sv bf_build_tree_path.sv bf_build_tree_slot.sv bf_build_tree_tri.sv bf_build_tree_split.sv bf_build_tree_shift_select.sv bf_build_tree_shift_rotate.sv bf_build_tree_shift.sv bf_build_tree_merge.sv bf_build_tree_sep.sv bf_build_tree_join.sv bf_build_tree_fresh.sv bf_build_tree_seq.sv bf_build_tree_glue.sv bf_build_tree.sv 72_hold.sv
prep -top bf_build_tree
cutpoint -blackbox
flatten
opt_clean

[files]
rtl/bf_pkg.sv
rtl/bf_build_tree_pkg.sv
rtl/bf_ram_sp.sv
rtl/bf_fifo.sv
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
72_hold.sv
