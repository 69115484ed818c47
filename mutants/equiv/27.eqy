[gold]
read_slang -D BF_REDUCED --top bf_build_replay --blackboxed-module bf_fifo rtl/bf_pkg.sv rtl/macro/fakeram7_64x256.sv rtl/macro/fakeram7_256x256.sv rtl/macro/fakeram7_128x64.sv rtl/macro/fakeram7_256x32.sv rtl/macro/fakeram7_2048x39.sv rtl/bf_ram_sp.sv rtl/bf_fifo.sv rtl/bf_build_replay.sv
prep -top bf_build_replay
opt_clean

[gate]
read_slang -D BF_REDUCED --top bf_build_replay --blackboxed-module bf_fifo rtl/bf_pkg.sv rtl/macro/fakeram7_64x256.sv rtl/macro/fakeram7_256x256.sv rtl/macro/fakeram7_128x64.sv rtl/macro/fakeram7_256x32.sv rtl/macro/fakeram7_2048x39.sv rtl/bf_ram_sp.sv rtl/bf_fifo.sv mutant/rtl/bf_build_replay.sv
prep -top bf_build_replay
opt_clean

[collect bf_build_replay]
group write
group word_q
group probe
group table_q
group access

[strategy pdr]
use sby
engine abc pdr
