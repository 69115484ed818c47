[tasks]
guarantee
equivalence miter
reach miter

[options]
guarantee: mode prove
equivalence: mode prove
reach: mode cover
guarantee: depth 2
equivalence: depth 2
reach: depth 8

[engines]
smtbmc bitwuzla

[script]
guarantee: read_slang -D BF_REDUCED --top bf_build --blackboxed-module bf_sort --blackboxed-module bf_build_replay --blackboxed-module bf_build_host --blackboxed-module bf_build_acl bf_pkg.sv bf_build_tree_pkg.sv bf_acl_pkg.sv fakeram7_64x256.sv fakeram7_256x256.sv fakeram7_128x64.sv fakeram7_256x32.sv fakeram7_2048x39.sv bf_ram_sp.sv bf_fifo.sv bf_sort_array.sv bf_sort.sv bf_build_parse.sv bf_build_replay.sv bf_build_cuckoo.sv bf_build_acl_rows.sv bf_build_acl.sv bf_build_host_log.sv bf_build_host.sv bf_build.sv 26_discard.sv
guarantee: prep -top bf_build
guarantee: cutpoint -blackbox
miter: read_slang -D BF_REDUCED --top bf_build_parse_miter_config bf_pkg.sv bf_build_parse.sv 26_miter.sv -v mutant=mutant_bf_build_parse.sv
miter: prep -top bf_build_parse_miter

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
mutant_bf_build_parse.sv mutant/rtl/bf_build_parse.sv
26_discard.sv
26_miter.sv
