[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D BF_REDUCED -D HOLD_ASSUME --top bf_build_tree_join bf_pkg.sv bf_build_tree_pkg.sv bf_build_tree_merge.sv bf_build_tree_join.sv 72_hold.sv
prep -top bf_build_tree_join
flatten
async2sync
chformal -lower
opt_clean
rename bf_build_tree_join gold
design -stash gold
read_slang -D BF_REDUCED -D HOLD_ASSUME --top bf_build_tree_join bf_pkg.sv bf_build_tree_pkg.sv bf_build_tree_merge.sv mutant/bf_build_tree_join.sv 72_hold.sv
prep -top bf_build_tree_join
flatten
async2sync
chformal -lower
opt_clean
rename bf_build_tree_join gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate

# signals equal in every state where the sources hold are cut out
equiv_make -blacklist 72.blacklist gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -set-assumes
equiv_remove
opt_clean

# the rest are checked from reset
techmap -map 72_assert.v t:$equiv
setundef -init -zero
opt_clean

[files]
rtl/bf_pkg.sv
rtl/bf_build_tree_pkg.sv
rtl/bf_build_tree_merge.sv
rtl/bf_build_tree_join.sv
mutant/bf_build_tree_join.sv mutant/rtl/bf_build_tree_join.sv
72_hold.sv
72_assert.v
72.blacklist
