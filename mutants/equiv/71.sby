[tasks]
guarantee
quiet
equivalence miter
reach miter
unassumed miter

[options]
guarantee: mode prove
quiet: mode prove
quiet: depth 2
equivalence: mode prove
equivalence: depth 2
reach: mode cover
reach: depth 4
unassumed: mode prove
unassumed: depth 12
unassumed: expect fail

[engines]
guarantee: abc pdr
quiet: smtbmc bitwuzla
miter: smtbmc bitwuzla

[script]
guarantee: read_slang -D BF_REDUCED -D FIRST_OP_BUILD --top bf_build --blackboxed-module bf_build_replay --blackboxed-module bf_build_host --blackboxed-module bf_build_acl bf_pkg.sv bf_build_tree_pkg.sv bf_acl_pkg.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_2048x39.sv bf_ram_sp.sv bf_fifo.sv bf_sort_array.sv bf_sort.sv bf_build_parse.sv bf_build_replay.sv bf_build_cuckoo.sv bf_build_acl_rows.sv bf_build_acl.sv bf_build_host_log.sv bf_build_host.sv bf_build.sv 71_first_op.sv
guarantee: prep -top bf_build
quiet: read_slang -D BF_REDUCED -D FIRST_OP_ASSUME --top bf_build_tree --blackboxed-module bf_build_tree_wq --blackboxed-module bf_build_tree_fresh --blackboxed-module bf_build_tree_tri --blackboxed-module bf_build_tree_merge bf_pkg.sv bf_build_tree_pkg.sv bf_ram_sp.sv bf_fifo.sv bf_build_tree_wq_level.sv bf_build_tree_wq.sv bf_build_tree_path.sv bf_build_tree_slot.sv bf_build_tree_tri.sv bf_build_tree_split.sv bf_build_tree_shift_select.sv bf_build_tree_shift_rotate.sv bf_build_tree_shift.sv bf_build_tree_merge.sv bf_build_tree_sep.sv bf_build_tree_join.sv bf_build_tree_fresh.sv bf_build_tree_seq.sv bf_build_tree_glue.sv bf_build_tree.sv 71_first_op.sv 71_quiet.sv
quiet: prep -top bf_build_tree
equivalence: read_slang -D BF_REDUCED -D FIRST_OP_ASSUME --top bf_build_tree_miter_config --blackboxed-module bf_build_tree_path --blackboxed-module bf_build_tree_slot --blackboxed-module bf_build_tree_sep --blackboxed-module bf_build_tree_split --blackboxed-module bf_build_tree_shift --blackboxed-module bf_build_tree_join --blackboxed-module bf_build_tree_wq --blackboxed-module bf_build_tree_fresh --blackboxed-module bf_fifo bf_pkg.sv bf_build_tree_pkg.sv bf_ram_sp.sv bf_fifo.sv bf_build_tree_wq_level.sv bf_build_tree_wq.sv bf_build_tree_path.sv bf_build_tree_slot.sv bf_build_tree_tri.sv bf_build_tree_split.sv bf_build_tree_shift_select.sv bf_build_tree_shift_rotate.sv bf_build_tree_shift.sv bf_build_tree_merge.sv bf_build_tree_sep.sv bf_build_tree_join.sv bf_build_tree_fresh.sv bf_build_tree_seq.sv bf_build_tree_glue.sv bf_build_tree.sv 71_first_op.sv 71_miter.sv -v mutant=mutant_bf_build_tree_seq.sv
reach: read_slang -D BF_REDUCED -D FIRST_OP_ASSUME --top bf_build_tree_miter_config --blackboxed-module bf_build_tree_path --blackboxed-module bf_build_tree_slot --blackboxed-module bf_build_tree_sep --blackboxed-module bf_build_tree_split --blackboxed-module bf_build_tree_shift --blackboxed-module bf_build_tree_join --blackboxed-module bf_build_tree_wq --blackboxed-module bf_build_tree_fresh --blackboxed-module bf_fifo bf_pkg.sv bf_build_tree_pkg.sv bf_ram_sp.sv bf_fifo.sv bf_build_tree_wq_level.sv bf_build_tree_wq.sv bf_build_tree_path.sv bf_build_tree_slot.sv bf_build_tree_tri.sv bf_build_tree_split.sv bf_build_tree_shift_select.sv bf_build_tree_shift_rotate.sv bf_build_tree_shift.sv bf_build_tree_merge.sv bf_build_tree_sep.sv bf_build_tree_join.sv bf_build_tree_fresh.sv bf_build_tree_seq.sv bf_build_tree_glue.sv bf_build_tree.sv 71_first_op.sv 71_miter.sv -v mutant=mutant_bf_build_tree_seq.sv
unassumed: read_slang -D BF_REDUCED -D FIRST_OP_FREE --top bf_build_tree_miter_config --blackboxed-module bf_build_tree_path --blackboxed-module bf_build_tree_slot --blackboxed-module bf_build_tree_sep --blackboxed-module bf_build_tree_split --blackboxed-module bf_build_tree_shift --blackboxed-module bf_build_tree_join --blackboxed-module bf_build_tree_wq --blackboxed-module bf_build_tree_fresh --blackboxed-module bf_fifo bf_pkg.sv bf_build_tree_pkg.sv bf_ram_sp.sv bf_fifo.sv bf_build_tree_wq_level.sv bf_build_tree_wq.sv bf_build_tree_path.sv bf_build_tree_slot.sv bf_build_tree_tri.sv bf_build_tree_split.sv bf_build_tree_shift_select.sv bf_build_tree_shift_rotate.sv bf_build_tree_shift.sv bf_build_tree_merge.sv bf_build_tree_sep.sv bf_build_tree_join.sv bf_build_tree_fresh.sv bf_build_tree_seq.sv bf_build_tree_glue.sv bf_build_tree.sv 71_first_op.sv 71_miter.sv -v mutant=mutant_bf_build_tree_seq.sv
miter: prep -top bf_build_tree_miter
cutpoint -blackbox

# Undefined constants are left free for the AIG of abc pdr. Memories and shifts are mapped first,
# because their mapping adds undefined bits of its own.
guarantee: memory_map
guarantee: techmap
guarantee: setundef -undriven -anyseq
guarantee: setundef -anyseq

[files]
rtl/bf_pkg.sv
rtl/bf_build_tree_pkg.sv
rtl/bf_acl_pkg.sv
rtl/macro/fakeram7_64x256.sv
rtl/macro/fakeram7_256x256.sv
rtl/macro/fakeram7_128x64.sv
rtl/macro/fakeram7_256x32.sv
rtl/macro/fakeram7_2048x39.sv
rtl/bf_ram_sp.sv
rtl/bf_fifo.sv
rtl/bf_sort_array.sv
rtl/bf_sort.sv
rtl/bf_build_parse.sv
rtl/bf_build_replay.sv
rtl/bf_build_cuckoo.sv
rtl/bf_build_acl_rows.sv
rtl/bf_build_acl.sv
rtl/bf_build_host_log.sv
rtl/bf_build_host.sv
rtl/bf_build.sv
rtl/bf_build_tree_wq_level.sv
rtl/bf_build_tree_wq.sv
rtl/bf_build_tree_path.sv
rtl/bf_build_tree_slot.sv
rtl/bf_build_tree_tri.sv
rtl/bf_build_tree_split.sv
rtl/bf_build_tree_shift_select.sv rtl/bf_build_tree_shift_rotate.sv rtl/bf_build_tree_shift.sv
rtl/bf_build_tree_merge.sv
rtl/bf_build_tree_sep.sv
rtl/bf_build_tree_join.sv
rtl/bf_build_tree_fresh.sv
rtl/bf_build_tree_seq.sv
rtl/bf_build_tree_glue.sv
rtl/bf_build_tree.sv
mutant_bf_build_tree_seq.sv mutant/rtl/bf_build_tree_seq.sv
71_first_op.sv
71_quiet.sv
71_miter.sv
