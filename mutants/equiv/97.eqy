[gold]
read_slang -D BF_REDUCED --top bf_build_tree_merge rtl/bf_pkg.sv rtl/bf_build_tree_pkg.sv rtl/bf_build_tree_merge.sv
prep -top bf_build_tree_merge
opt_clean

[gate]
read_slang -D BF_REDUCED --top bf_build_tree_merge rtl/bf_pkg.sv rtl/bf_build_tree_pkg.sv mutant/rtl/bf_build_tree_merge.sv
prep -top bf_build_tree_merge
opt_clean

[strategy pdr]
use sby
engine abc pdr
