read_slang -D BF_REDUCED --top bf_build_cuckoo -G KEY_W=12 -G DATA_W=3 -G BUCKETS=6 -G BOUND=4 rtl/bf_pkg.sv rtl/bf_build_cuckoo.sv
prep -top bf_build_cuckoo
async2sync
rename bf_build_cuckoo gold
design -stash gold
read_slang -D BF_REDUCED --top bf_build_cuckoo -G KEY_W=12 -G DATA_W=3 -G BUCKETS=6 -G BOUND=4 rtl/bf_pkg.sv mutant/rtl/bf_build_cuckoo.sv
prep -top bf_build_cuckoo
async2sync
rename bf_build_cuckoo gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist 58.blacklist gold gate equiv
hierarchy -top equiv

# first three cycles out of reset
equiv_miter -assert base equiv
sat -verify -seq 3 -set-init-zero -set-at 1 rst_n 0 -prove-asserts base

# no divergence after three equal cycles
equiv_induct -seq 3 equiv
equiv_status -assert equiv
