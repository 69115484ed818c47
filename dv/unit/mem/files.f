rtl/bf_pkg.sv
rtl/bf_ram_sp.sv
rtl/bf_mem_array_pkg.sv
rtl/bf_mem_array.sv
rtl/bf_fifo.sv
rtl/bf_fifo_chk.sv
rtl/bf_secded_enc.sv
rtl/bf_secded_dec.sv
rtl/bf_mem_pool.sv
rtl/bf_mem.sv
rtl/bf_mem_chk.sv
rtl/bf_mem_pool_chk.sv
