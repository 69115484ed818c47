rtl/bf_pkg.sv
rtl/bf_secded_enc.sv
rtl/bf_secded_dec.sv
rtl/bf_ram_sp.sv
rtl/bf_mem_array_pkg.sv
rtl/bf_mem_array.sv
rtl/bf_fifo.sv
rtl/bf_fifo_chk.sv
rtl/bf_nh.sv
rtl/bf_nh_chk.sv
