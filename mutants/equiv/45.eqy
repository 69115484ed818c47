[gold]
read_slang -D BF_REDUCED -Wno-range-oob -Wno-index-oob --top bf_acl_tuple --blackboxed-module bf_ram_sp rtl/bf_pkg.sv rtl/macro/fakeram7_64x256.sv rtl/macro/fakeram7_256x256.sv rtl/macro/fakeram7_128x64.sv rtl/macro/fakeram7_256x32.sv rtl/macro/fakeram7_2048x39.sv rtl/bf_secded_dec.sv rtl/bf_ram_sp.sv rtl/bf_acl_tuple.sv
prep -top bf_acl_tuple
opt_clean

[gate]
read_slang -D BF_REDUCED -Wno-range-oob -Wno-index-oob --top bf_acl_tuple --blackboxed-module bf_ram_sp rtl/bf_pkg.sv rtl/macro/fakeram7_64x256.sv rtl/macro/fakeram7_256x256.sv rtl/macro/fakeram7_128x64.sv rtl/macro/fakeram7_256x32.sv rtl/macro/fakeram7_2048x39.sv rtl/bf_secded_dec.sv rtl/bf_ram_sp.sv mutant/rtl/bf_acl_tuple.sv
prep -top bf_acl_tuple
opt_clean

[collect bf_acl_tuple]
group *

[strategy pdr]
use sby
engine abc pdr
