[gold]
read_slang -D BF_REDUCED --top bf_host --blackboxed-module bf_host_table --blackboxed-module bf_host_hash --blackboxed-module bf_host_errors rtl/bf_pkg.sv rtl/macro/fakeram7_64x256.sv rtl/macro/fakeram7_256x256.sv rtl/macro/fakeram7_128x64.sv rtl/macro/fakeram7_256x32.sv rtl/macro/fakeram7_2048x39.sv rtl/bf_ram_sp.sv rtl/bf_mem_array_pkg.sv rtl/bf_mem_array.sv rtl/bf_secded_enc.sv rtl/bf_secded_dec.sv rtl/bf_row_scrub.sv rtl/bf_host_hash.sv rtl/bf_host_table.sv rtl/bf_host_errors.sv rtl/bf_host.sv
prep -top bf_host
opt_clean

[gate]
read_slang -D BF_REDUCED --top bf_host --blackboxed-module bf_host_table --blackboxed-module bf_host_hash --blackboxed-module bf_host_errors rtl/bf_pkg.sv rtl/macro/fakeram7_64x256.sv rtl/macro/fakeram7_256x256.sv rtl/macro/fakeram7_128x64.sv rtl/macro/fakeram7_256x32.sv rtl/macro/fakeram7_2048x39.sv rtl/bf_ram_sp.sv rtl/bf_mem_array_pkg.sv rtl/bf_mem_array.sv rtl/bf_secded_enc.sv rtl/bf_secded_dec.sv rtl/bf_row_scrub.sv rtl/bf_host_hash.sv rtl/bf_host_table.sv rtl/bf_host_errors.sv mutant/rtl/bf_host.sv
prep -top bf_host
opt_clean

[strategy pdr]
use sby
engine abc pdr
