[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -D BF_REDUCED --top bf_mem_pool_formal bf_pkg.sv bf_ram_sp.sv bf_fifo.sv bf_mem_pool.sv bf_mem_pool_formal.sv
prep -top bf_mem_pool_formal

[files]
../rtl/bf_pkg.sv
../rtl/bf_ram_sp.sv
../rtl/bf_fifo.sv
../rtl/bf_mem_pool.sv
bf_mem_pool_formal.sv
