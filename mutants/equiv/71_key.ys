# path
read_slang -D BF_REDUCED --top bf_build_tree_path rtl/bf_pkg.sv rtl/bf_build_tree_pkg.sv rtl/bf_build_tree_path.sv rtl/bf_build_tree_slot.sv rtl/bf_build_tree_sep.sv rtl/bf_build_tree_tri.sv rtl/bf_build_tree_split.sv 71_key.sv
hierarchy -top bf_build_tree_path
proc
chformal -lower
flatten
memory -nomap
memory_map
cd bf_build_tree_path
connect -set rst_n 1'b1
cd
opt_dff -nodffe -nosdff
opt_clean
expose -evert-dff bf_build_tree_path/t:*
opt_clean
setundef -undriven -zero
setundef -zero
select -assert-none t:$dff t:$dffe t:$adff t:$adffe t:$sdff t:$sdffe t:$sdffce t:$aldff t:$aldffe t:$dffsr t:$dffsre t:$mem_v2 t:$dlatch t:$adlatch
rename bf_build_tree_path gold
design -stash unit
design -copy-from unit -as gold gold
design -copy-from unit -as gate gold
cd gate
rename seq_path_key gate_key
cd gold
add -input gate_key 65
cd gate
add -input seq_path_key 65
cd
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

# logic outside the key's cone is merged between the copies
opt_expr
opt_merge
opt_clean
sat -verify -prove-asserts -set-assumes miter
design -reset

# slot
read_slang -D BF_REDUCED --top bf_build_tree_slot rtl/bf_pkg.sv rtl/bf_build_tree_pkg.sv rtl/bf_build_tree_path.sv rtl/bf_build_tree_slot.sv rtl/bf_build_tree_sep.sv rtl/bf_build_tree_tri.sv rtl/bf_build_tree_split.sv 71_key.sv
hierarchy -top bf_build_tree_slot
proc
chformal -lower
flatten
memory -nomap
memory_map
cd bf_build_tree_slot
connect -set rst_n 1'b1
cd
opt_dff -nodffe -nosdff
opt_clean
expose -evert-dff bf_build_tree_slot/t:*
opt_clean
setundef -undriven -zero
setundef -zero
select -assert-none t:$dff t:$dffe t:$adff t:$adffe t:$sdff t:$sdffe t:$sdffce t:$aldff t:$aldffe t:$dffsr t:$dffsre t:$mem_v2 t:$dlatch t:$adlatch
rename bf_build_tree_slot gold
design -stash unit
design -copy-from unit -as gold gold
design -copy-from unit -as gate gold
cd gate
rename seq_slot_key gate_key
cd gold
add -input gate_key 65
cd gate
add -input seq_slot_key 65
cd
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

# logic outside the key's cone is merged between the copies
opt_expr
opt_merge
opt_clean
sat -verify -prove-asserts -set-assumes miter
design -reset

# sep
read_slang -D BF_REDUCED --top bf_build_tree_sep rtl/bf_pkg.sv rtl/bf_build_tree_pkg.sv rtl/bf_build_tree_path.sv rtl/bf_build_tree_slot.sv rtl/bf_build_tree_sep.sv rtl/bf_build_tree_tri.sv rtl/bf_build_tree_split.sv 71_key.sv
hierarchy -top bf_build_tree_sep
proc
chformal -lower
flatten
memory -nomap
memory_map
cd bf_build_tree_sep
connect -set rst_n 1'b1
cd
opt_dff -nodffe -nosdff
opt_clean
expose -evert-dff bf_build_tree_sep/t:*
opt_clean
setundef -undriven -zero
setundef -zero
select -assert-none t:$dff t:$dffe t:$adff t:$adffe t:$sdff t:$sdffe t:$sdffce t:$aldff t:$aldffe t:$dffsr t:$dffsre t:$mem_v2 t:$dlatch t:$adlatch
rename bf_build_tree_sep gold
design -stash unit
design -copy-from unit -as gold gold
design -copy-from unit -as gate gold
cd gate
rename seq_sep_key gate_key
cd gold
add -input gate_key 65
cd gate
add -input seq_sep_key 65
cd
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

# logic outside the key's cone is merged between the copies
opt_expr
opt_merge
opt_clean
sat -verify -prove-asserts -set-assumes miter
design -reset

# split
read_slang -D BF_REDUCED --top bf_build_tree_split rtl/bf_pkg.sv rtl/bf_build_tree_pkg.sv rtl/bf_build_tree_path.sv rtl/bf_build_tree_slot.sv rtl/bf_build_tree_sep.sv rtl/bf_build_tree_tri.sv rtl/bf_build_tree_split.sv 71_key.sv
hierarchy -top bf_build_tree_split
proc
chformal -lower
flatten
memory -nomap
memory_map
cd bf_build_tree_split
connect -set rst_n 1'b1
cd
opt_dff -nodffe -nosdff
opt_clean
expose -evert-dff bf_build_tree_split/t:*
opt_clean
setundef -undriven -zero
setundef -zero
select -assert-none t:$dff t:$dffe t:$adff t:$adffe t:$sdff t:$sdffe t:$sdffce t:$aldff t:$aldffe t:$dffsr t:$dffsre t:$mem_v2 t:$dlatch t:$adlatch
rename bf_build_tree_split gold
design -stash unit
design -copy-from unit -as gold gold
design -copy-from unit -as gate gold
cd gate
rename seq_split_key gate_key
cd gold
add -input gate_key 65
cd gate
add -input seq_split_key 65
cd
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

# logic outside the key's cone is merged between the copies
opt_expr
opt_merge
opt_clean
sat -verify -prove-asserts -set-assumes miter
design -reset

# path with the walk started, which must fail
read_slang -D BF_REDUCED -D KEY_STARTED --top bf_build_tree_path rtl/bf_pkg.sv rtl/bf_build_tree_pkg.sv rtl/bf_build_tree_path.sv rtl/bf_build_tree_slot.sv rtl/bf_build_tree_sep.sv rtl/bf_build_tree_tri.sv rtl/bf_build_tree_split.sv 71_key.sv
hierarchy -top bf_build_tree_path
proc
chformal -lower
flatten
memory -nomap
memory_map
cd bf_build_tree_path
connect -set rst_n 1'b1
cd
opt_dff -nodffe -nosdff
opt_clean
expose -evert-dff bf_build_tree_path/t:*
opt_clean
setundef -undriven -zero
setundef -zero
select -assert-none t:$dff t:$dffe t:$adff t:$adffe t:$sdff t:$sdffe t:$sdffce t:$aldff t:$aldffe t:$dffsr t:$dffsre t:$mem_v2 t:$dlatch t:$adlatch
rename bf_build_tree_path gold
design -stash unit
design -copy-from unit -as gold gold
design -copy-from unit -as gate gold
cd gate
rename seq_path_key gate_key
cd gold
add -input gate_key 65
cd gate
add -input seq_path_key 65
cd
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter

# logic outside the key's cone is merged between the copies
opt_expr
opt_merge
opt_clean
sat -falsify -prove-asserts -set-assumes miter
