read_slang -D BF_REDUCED --top bf_build_tree_shift_rotate rtl/bf_pkg.sv rtl/bf_build_tree_pkg.sv rtl/bf_build_tree_shift_rotate.sv
prep -top bf_build_tree_shift_rotate
select -set cone w:shift_donor w:shift_receiver %u w:shift_moved_key %u %ci*:-$dff:-$adff:-$aldff
select -assert-none @cone t:$dff t:$adff %u t:$aldff %u %i
submod -name rotation @cone
hierarchy -top rotation
techmap
opt_clean
write_blif 75_gold.blif

design -reset
read_slang -D BF_REDUCED --top bf_build_tree_shift_rotate rtl/bf_pkg.sv rtl/bf_build_tree_pkg.sv mutant/rtl/bf_build_tree_shift_rotate.sv
prep -top bf_build_tree_shift_rotate
select -set cone w:shift_donor w:shift_receiver %u w:shift_moved_key %u %ci*:-$dff:-$adff:-$aldff
select -assert-none @cone t:$dff t:$adff %u t:$aldff %u %i
submod -name rotation @cone
hierarchy -top rotation
techmap
opt_clean
write_blif 75_gate.blif

# the same ports in the same order, then the rotation block compared for every input
!grep -E "^[.](inputs|outputs)" 75_gold.blif > 75_gold.ports
!grep -E "^[.](inputs|outputs)" 75_gate.blif > 75_gate.ports
!cmp 75_gold.ports 75_gate.ports
!yosys-abc -c "cec 75_gold.blif 75_gate.blif" > 75_cec.log
!grep "^Networks are equivalent" 75_cec.log
